// ============================================================================
// miter_mem_macro.sv : store macro with one watched row
// ============================================================================

// Only the watched row keeps its word. Read data is free in every cycle but
// the one after a read of that row, so the miter compares an answer only
// where it holds the watched word. The watched row is free and the same in
// both copies, so every row is covered.
module fakeram7_256x34 (
  output logic [33:0] rd_out,
  input  logic [ 7:0] addr_in,
  input  logic        we_in,
  input  logic [33:0] wd_in,
  input  logic        clk,
  input  logic        ce_in
);

  // Left undriven on purpose, made free in each cycle by the proof script
  logic [33:0] free_word;

  // No initial value, never changes
  logic [ 7:0] watch_row_q;

  always_ff @(posedge clk) watch_row_q <= watch_row_q;

  // Watched word and answer
  logic [33:0] word_q;
  logic        answer_q;
  logic        hit;

  assign hit = ce_in && addr_in == watch_row_q;

  always_ff @(posedge clk) begin
    if (hit && we_in) word_q <= wd_in;
  end

  always_ff @(posedge clk) begin
    answer_q <= hit && !we_in;
    rd_out   <= (hit && !we_in) ? word_q : free_word;
  end

endmodule
