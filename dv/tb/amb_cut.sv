// ============================================================================
// amb_cut.sv : scan-chain model of the circuit under test
// ============================================================================

module amb_cut
  import amb_cut_pkg::*;
#(
    parameter  int unsigned           CHAINS            = 256,
    parameter  int unsigned           GROUPS            = 8,
    parameter  amb_pkg::group_first_t GROUP_FIRST_CHAIN = amb_pkg::even_group_first(CHAINS, GROUPS),
    parameter  int unsigned           LANES             = DEFAULT_LANES,
    parameter  int unsigned           SEED              = 1,
    localparam int unsigned           FLOPS             = flop_count(LANES)
) (
    input  logic              clk_i,
    input  logic              scan_en_i,
    input  logic [CHAINS-1:0] scan_in_i,
    output logic [CHAINS-1:0] scan_out_o,
    input  logic [CHAINS-1:0] chain_shift_en_i,
    input  logic [GROUPS-1:0] capture_en_i,
    output logic [CHAINS-1:0] x_out_o,
    output logic [ FLOPS-1:0] state_o,
    output logic [ FLOPS-1:0] x_flag_o
);

  localparam int unsigned FUNCTIONAL = functional_count(LANES);

  // ==========================================================================
  // Parameter checks
  // ==========================================================================

  if (CHAINS < 8 || CHAINS > amb_pkg::MAX_CHAINS) begin : gen_chains_check
    $error("amb_cut: CHAINS %0d out of range", CHAINS);
  end
  if (GROUPS < 1 || GROUPS > amb_pkg::MAX_GROUPS) begin : gen_groups_check
    $error("amb_cut: GROUPS %0d out of range", GROUPS);
  end
  if (!amb_pkg::group_first_ok(GROUP_FIRST_CHAIN, CHAINS, GROUPS)) begin : gen_first_check
    $error("amb_cut: GROUP_FIRST_CHAIN is not ascending from chain 0");
  end
  if (FLOPS < CHAINS) begin : gen_size_check
    $error("amb_cut: %0d lanes leave a chain without a cell", LANES);
  end

  // ==========================================================================
  // Stitching tables
  // ==========================================================================

  // prev_of is -1 for cell 0, which loads from scan_in
  int unsigned             chain_of   [ FLOPS];
  int                      prev_of    [ FLOPS];
  int unsigned             last_of    [CHAINS];
  int unsigned             chain_group[CHAINS];

  // The power-up fill and force_state write these flops besides the clock edge
  /* verilator lint_off MULTIDRIVEN */
  logic        [FLOPS-1:0] flop_q;
  logic        [FLOPS-1:0] x_q;
  /* verilator lint_on MULTIDRIVEN */
  logic        [FLOPS-1:0] next;
  ram_word_t               random_q;

  // Power-up state is random and flagged unknown
  initial begin
    int unsigned seed;
    int unsigned flop;
    int          prev;

    for (int unsigned c = 0; c < CHAINS; c++) begin
      chain_group[c] = amb_pkg::group_of(c, GROUP_FIRST_CHAIN, GROUPS);
      prev = -1;
      for (int unsigned i = 0; i < chain_length(CHAINS, LANES, c); i++) begin
        flop           = chain_cell_flop(CHAINS, LANES, c, i);
        chain_of[flop] = c;
        prev_of[flop]  = prev;
        prev           = int'(flop);
      end
      last_of[c] = flop;
    end

    seed = SEED;
    void'($value$plusargs("amb_cut_seed=%d", seed));
    random_q = xorshift(seed ^ 32'h9E37_79B9);
    if (random_q == '0) random_q = 32'h1;
    for (int unsigned f = 0; f < FLOPS; f += RAM_W) begin
      random_q = xorshift(random_q);
      for (int unsigned b = 0; b < RAM_W && f + b < FLOPS; b++) flop_q[f+b] = random_q[b];
    end
    x_q = '1;

    if ($bits(next) != u_logic.FLOPS) $fatal(1, "amb_cut: amb_cut_logic holds a different layout");
  end

  // ==========================================================================
  // Next state
  // ==========================================================================

  amb_cut_logic #(
      .LANES(LANES)
  ) u_logic (
      .state_i   (flop_q),
      .ram_data_i(random_q),
      .next_o    (next)
  );

  // ==========================================================================
  // Flops
  // ==========================================================================

  // A plain always block, because the power-up fill and force_state write the
  // same flops. X flags follow amb_cut_ref::capture_flag.
  always @(posedge clk_i) begin : edge_update
    logic [FLOPS-1:0] flop_d;
    logic [FLOPS-1:0] x_d;
    logic             functional_x;

    if (|chain_shift_en_i || |capture_en_i) begin
      functional_x = |x_q[FUNCTIONAL-1:0];
      flop_d = flop_q;
      x_d = x_q;
      for (int unsigned f = 0; f < FLOPS; f++) begin
        if (chain_shift_en_i[chain_of[f]] || capture_en_i[chain_group[chain_of[f]]]) begin
          if (scan_en_i && prev_of[f] < 0) begin
            flop_d[f] = scan_in_i[chain_of[f]];
            x_d[f]    = 1'b0;
          end else if (scan_en_i) begin
            flop_d[f] = flop_q[prev_of[f]];
            x_d[f]    = x_q[prev_of[f]];
          end else if (f < FUNCTIONAL) begin
            flop_d[f] = next[f];
            x_d[f]    = functional_x;
          end else if (f < FUNCTIONAL + RAM_W) begin
            flop_d[f] = next[f];
            x_d[f]    = 1'b1;
          end else begin
            flop_d[f] = next[f];
            x_d[f]    = x_q[f-RAM_W];
          end
        end
      end
      flop_q <= flop_d;
      x_q    <= x_d;
    end
    random_q <= xorshift(random_q);
  end

  // Takes effect in the current time step
  task automatic force_state(input logic [FLOPS-1:0] value, input logic [FLOPS-1:0] x_flag);
    flop_q <= value;
    x_q    <= x_flag;
  endtask

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      scan_out_o[c] = flop_q[last_of[c]];
      x_out_o[c]    = x_q[last_of[c]];
    end
  end

  assign state_o  = flop_q;
  assign x_flag_o = x_q;

endmodule
