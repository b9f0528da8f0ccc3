// ============================================================================
// miter_occ.sv : original and mutated amb_occ side by side
// ============================================================================

module miter_occ
  import amb_pkg::*;
#(
  parameter int unsigned GROUPS = 3
) (
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,
  input logic scan_on_i,
  input logic occ_start_i,
  input logic abort_i
);

  logic              scan_en    [2];
  logic [GROUPS-1:0] capture_en [2];
  logic              occ_done   [2];

  amb_occ #(
    .GROUPS(GROUPS)
  ) u_original (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg_i       (cfg_i),
    .scan_on_i   (scan_on_i),
    .occ_start_i (occ_start_i),
    .abort_i     (abort_i),
    .scan_en_o   (scan_en[0]),
    .capture_en_o(capture_en[0]),
    .occ_done_o  (occ_done[0])
  );

  amb_occ_mutant #(
    .GROUPS(GROUPS)
  ) u_mutant (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg_i       (cfg_i),
    .scan_on_i   (scan_on_i),
    .occ_start_i (occ_start_i),
    .abort_i     (abort_i),
    .scan_en_o   (scan_en[1]),
    .capture_en_o(capture_en[1]),
    .occ_done_o  (occ_done[1])
  );

  // ==========================================================================
  // Equal outputs from the first reset on
  // ==========================================================================

  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  always_comb begin
    if (reset_seen) begin
      assert (scan_en[0] == scan_en[1]);
      assert (capture_en[0] == capture_en[1]);
      assert (occ_done[0] == occ_done[1]);
    end
  end

endmodule
