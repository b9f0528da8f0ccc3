// ============================================================================
// miter_sched_regs.sv : original and mutated amb_sched_regs side by side
// ============================================================================

module miter_sched_regs
  import amb_pkg::PWR_UNITS_W;
  import amb_sched_pkg::*;
#(
  parameter int unsigned TILES = 2
) (
  input logic                                        clk_i,
  input logic                                        rst_ni,
  input logic                                        psel_i,
  input logic                                        penable_i,
  input logic                                        pwrite_i,
  input logic        [SCHED_AW-1:0]                  paddr_i,
  input logic        [SCHED_DW-1:0]                  pwdata_i,
  input logic        [         3:0]                  pstrb_i,
  input logic        [BUDGET_W-1:0]                  budget_i,
  input logic        [BUDGET_W-1:0]                  limit_i,
  input logic        [BUDGET_W-1:0]                  charged_sum_i,
  input logic        [BUDGET_W-1:0]                  granted_sum_i,
  input logic        [   TILES-1:0]                  grant_i,
  input tile_flags_t [   TILES-1:0]                  flags_i,
  input logic        [   TILES-1:0][PWR_UNITS_W-1:0] cost_i,
  input logic        [   TILES-1:0][     WAIT_W-1:0] wait_i,
  input over_event_t                                 over_event_i,
  input logic                                        withdraw_i
);

  logic                pready [2];
  logic [SCHED_DW-1:0] prdata [2];
  logic                pslverr [2];
  logic [BUDGET_W-1:0] cap [2];
  logic [  WAIT_W-1:0] age [2];
  logic [  HOLD_W-1:0] hold [2];
  logic                irq [2];

  amb_sched_regs #(
    .TILES(TILES)
  ) u_original (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .paddr_i      (paddr_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .pready_o     (pready[0]),
    .prdata_o     (prdata[0]),
    .pslverr_o    (pslverr[0]),
    .budget_i     (budget_i),
    .limit_i      (limit_i),
    .charged_sum_i(charged_sum_i),
    .granted_sum_i(granted_sum_i),
    .grant_i      (grant_i),
    .flags_i      (flags_i),
    .cost_i       (cost_i),
    .wait_i       (wait_i),
    .over_event_i (over_event_i),
    .withdraw_i   (withdraw_i),
    .cap_o        (cap[0]),
    .age_o        (age[0]),
    .hold_o       (hold[0]),
    .irq_o        (irq[0])
  );

  amb_sched_regs_mutant #(
    .TILES(TILES)
  ) u_mutant (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .paddr_i      (paddr_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .pready_o     (pready[1]),
    .prdata_o     (prdata[1]),
    .pslverr_o    (pslverr[1]),
    .budget_i     (budget_i),
    .limit_i      (limit_i),
    .charged_sum_i(charged_sum_i),
    .granted_sum_i(granted_sum_i),
    .grant_i      (grant_i),
    .flags_i      (flags_i),
    .cost_i       (cost_i),
    .wait_i       (wait_i),
    .over_event_i (over_event_i),
    .withdraw_i   (withdraw_i),
    .cap_o        (cap[1]),
    .age_o        (age[1]),
    .hold_o       (hold[1]),
    .irq_o        (irq[1])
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
      assert (pready[0] == pready[1]);
      assert (prdata[0] == prdata[1]);
      assert (pslverr[0] == pslverr[1]);
      assert (cap[0] == cap[1]);
      assert (age[0] == age[1]);
      assert (hold[0] == hold[1]);
      assert (irq[0] == irq[1]);
    end
  end

endmodule
