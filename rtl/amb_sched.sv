// ============================================================================
// amb_sched.sv : power-budget scheduler across tiles
// ============================================================================

`include "amb_assert.svh"

module amb_sched
  import amb_pkg::PWR_UNITS_W;
  import amb_sched_pkg::*;
#(
    parameter int unsigned TILES       = 8,
    parameter int unsigned COST_LIMIT  = 255,
    parameter int unsigned SYNC_STAGES = 2
) (
    input logic clk_i,
    // Reset also gates the assertions, which Verilator takes for a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [SCHED_AW-1:0] paddr_i,
    input  logic [SCHED_DW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                pready_o,
    output logic [SCHED_DW-1:0] prdata_o,
    output logic                pslverr_o,

    // PMU
    input logic [BUDGET_W-1:0] budget_i,

    // Tiles, asynchronous to clk_i
    input  logic [TILES-1:0]                  tile_req_i,
    input  logic [TILES-1:0][PWR_UNITS_W-1:0] tile_units_i,
    input  logic [TILES-1:0]                  tile_active_i,
    output logic [TILES-1:0]                  tile_grant_o,

    output logic irq_o
);

  if (TILES < 2 || TILES > MAX_TILES) begin : g_bad_tiles
    $error("amb_sched needs 2 to 32 tiles");
  end
  if (COST_LIMIT < 1 || COST_LIMIT > 255) begin : g_bad_cost_limit
    $error("amb_sched needs COST_LIMIT of 1 to 255");
  end
  if (SYNC_STAGES < 2 || SYNC_STAGES > 3) begin : g_bad_sync_stages
    $error("amb_sched needs 2 or 3 synchronizer stages");
  end

  // ==========================================================================
  // Tile synchronizers
  // ==========================================================================

  // The cost is stable from before the request rises until the handshake
  // completes, so its bits may pass the synchronizer like the request
  logic [TILES-1:0]                  req_sync;
  logic [TILES-1:0]                  active_sync;
  logic [TILES-1:0][PWR_UNITS_W-1:0] units_sync;

  amb_sync #(
      .WIDTH (TILES),
      .STAGES(SYNC_STAGES)
  ) u_sync_req (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tile_req_i),
      .q_o   (req_sync)
  );

  amb_sync #(
      .WIDTH (TILES),
      .STAGES(SYNC_STAGES)
  ) u_sync_active (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tile_active_i),
      .q_o   (active_sync)
  );

  amb_sync #(
      .WIDTH (TILES * PWR_UNITS_W),
      .STAGES(SYNC_STAGES)
  ) u_sync_units (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tile_units_i),
      .q_o   (units_sync)
  );

  // ==========================================================================
  // Limit
  // ==========================================================================

  logic [BUDGET_W-1:0] budget_q;
  logic [BUDGET_W-1:0] limit_q;
  logic [BUDGET_W-1:0] cap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
      limit_q  <= '0;
    end else begin
      budget_q <= budget_i;
      limit_q  <= (budget_q < cap) ? budget_q : cap;
    end
  end

  // ==========================================================================
  // Decisions
  // ==========================================================================

  logic        [   TILES-1:0]                  grant;
  logic        [BUDGET_W-1:0]                  charged_sum;
  logic        [BUDGET_W-1:0]                  granted_sum;
  tile_flags_t [   TILES-1:0]                  flags;
  logic        [   TILES-1:0][PWR_UNITS_W-1:0] cost;
  logic        [   TILES-1:0][     WAIT_W-1:0] waited;
  over_event_t                                 over_event;
  logic                                        withdraw;
  logic        [  WAIT_W-1:0]                  age;
  logic        [  HOLD_W-1:0]                  hold;

  amb_sched_core #(
      .TILES      (TILES),
      .COST_LIMIT (COST_LIMIT),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_sync),
      .active_i     (active_sync),
      .units_i      (units_sync),
      .limit_i      (limit_q),
      .age_i        (age),
      .hold_i       (hold),
      .grant_o      (grant),
      .charged_sum_o(charged_sum),
      .granted_sum_o(granted_sum),
      .flags_o      (flags),
      .cost_o       (cost),
      .wait_o       (waited),
      .over_event_o (over_event),
      .withdraw_o   (withdraw)
  );

  assign tile_grant_o = grant;

  // ==========================================================================
  // Registers
  // ==========================================================================

  amb_sched_regs #(
      .TILES      (TILES),
      .COST_LIMIT (COST_LIMIT),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pready_o     (pready_o),
      .prdata_o     (prdata_o),
      .pslverr_o    (pslverr_o),
      .budget_i     (budget_q),
      .limit_i      (limit_q),
      .charged_sum_i(charged_sum),
      .granted_sum_i(granted_sum),
      .grant_i      (grant),
      .flags_i      (flags),
      .cost_i       (cost),
      .wait_i       (waited),
      .over_event_i (over_event),
      .withdraw_i   (withdraw),
      .cap_o        (cap),
      .age_o        (age),
      .hold_o       (hold),
      .irq_o        (irq_o)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Grants leave flops and follow the synchronized request
  `AMB_ASSERT(grant_rises_after_sync,
              (tile_grant_o & ~$past(tile_grant_o) & ~$past(req_sync)) == '0)
  `AMB_ASSERT(limit_is_lower, limit_q <= $past(cap) && limit_q <= $past(budget_q))
  `AMB_ASSERT_KNOWN(grant_known, tile_grant_o)
  `AMB_ASSERT_KNOWN(irq_known, irq_o)
  `AMB_COVER(limit_drop, limit_q < $past(limit_q))
  `AMB_COVER(all_granted, tile_grant_o == '1)

endmodule
