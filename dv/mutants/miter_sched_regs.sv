// ============================================================================
// miter_sched_regs.sv : original and mutated amb_sched_regs side by side
// ============================================================================

`include "miter.svh"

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

`define MITER_PARAMS \
    .TILES(TILES)

`define MITER_PORTS(COPY) \
    .clk_i        (clk_i), \
    .rst_ni       (rst_ni), \
    .psel_i       (psel_i), \
    .penable_i    (penable_i), \
    .pwrite_i     (pwrite_i), \
    .paddr_i      (paddr_i), \
    .pwdata_i     (pwdata_i), \
    .pstrb_i      (pstrb_i), \
    .pready_o     (pready[COPY]), \
    .prdata_o     (prdata[COPY]), \
    .pslverr_o    (pslverr[COPY]), \
    .budget_i     (budget_i), \
    .limit_i      (limit_i), \
    .charged_sum_i(charged_sum_i), \
    .granted_sum_i(granted_sum_i), \
    .grant_i      (grant_i), \
    .flags_i      (flags_i), \
    .cost_i       (cost_i), \
    .wait_i       (wait_i), \
    .over_event_i (over_event_i), \
    .withdraw_i   (withdraw_i), \
    .cap_o        (cap[COPY]), \
    .age_o        (age[COPY]), \
    .hold_o       (hold[COPY]), \
    .irq_o        (irq[COPY])

  `MITER_PAIR(amb_sched_regs)

  // ==========================================================================
  // Equal outputs from the first reset on
  // ==========================================================================

  `MITER_RESET_SEEN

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

`undef MITER_PARAMS
`undef MITER_PORTS
