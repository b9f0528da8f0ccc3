// ============================================================================
// amb_occ_fv.sv : formal harness of the capture pulse generator
// ============================================================================

module amb_occ_fv
  import amb_pkg::*;
#(
  parameter int unsigned GROUPS = 2
) (
  input logic                  clk_i,
  input logic [  NIBBLE_W-1:0] settle_i,
  input logic [  NIBBLE_W-1:0] dead_i,
  input logic [  NIBBLE_W-1:0] gap_i,
  input logic                  double_pulse_i,
  input logic                  stagger_i,
  input logic [MAX_GROUPS-1:0] group_enable_i,
  input logic                  scan_on_i,
  input logic                  occ_start_i,
  input logic                  abort_i
);

  localparam int unsigned LOW_W = NIBBLE_W + 1;

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================

  logic init_q = 1'b1;
  logic rst_n;
  cfg_t cfg;
  cfg_t cfg_q;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  always_comb begin
    cfg              = '0;
    cfg.settle       = settle_i;
    cfg.dead         = dead_i;
    cfg.gap          = gap_i;
    cfg.double_pulse = double_pulse_i;
    cfg.stagger      = stagger_i;
    cfg.group_enable = group_enable_i;
  end

  // One configuration per trace that passes the start check (SETTLE >= 1, one
  // existing group enabled)
  always_ff @(posedge clk_i) cfg_q <= cfg;

  always_comb begin
    if (!init_q) assume (cfg == cfg_q);
    assume (settle_i != '0);
    assume (group_enable_i[GROUPS-1:0] != '0);
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic              scan_en;
  logic [GROUPS-1:0] capture_en;
  logic              occ_done;

  amb_occ #(
    .GROUPS(GROUPS)
  ) u_occ (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .cfg_i       (cfg),
    .scan_on_i   (scan_on_i),
    .occ_start_i (occ_start_i),
    .abort_i     (abort_i),
    .scan_en_o   (scan_en),
    .capture_en_o(capture_en),
    .occ_done_o  (occ_done)
  );

  // ==========================================================================
  // Observers
  // ==========================================================================

  // Cycles for which scan_en_o has been low before this one, saturating
  logic [LOW_W-1:0] low_q;
  logic             scan_on_q;
  logic             aborted_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      low_q     <= '0;
      scan_on_q <= 1'b0;
      aborted_q <= 1'b0;
    end else begin
      if (scan_en) low_q <= '0;
      else if (low_q != '1) low_q <= low_q + LOW_W'(1);

      // An abort holds until scan_on_i rises again
      scan_on_q <= scan_on_i;
      if (abort_i) aborted_q <= 1'b1;
      else if (scan_on_i && !scan_on_q) aborted_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef CHECK_CAPTURE_AFTER_SETTLE
  capture_after_settle :
  assert property (@(posedge clk_i)
      !(rst_n && capture_en != '0) || (!scan_en && low_q >= LOW_W'(settle_i)));
`endif

`ifdef CHECK_ABORT_QUIET
  abort_quiet :
  assert property (@(posedge clk_i) !(rst_n && aborted_q) || capture_en == '0);
`endif

endmodule
