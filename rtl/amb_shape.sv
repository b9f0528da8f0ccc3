// ============================================================================
// amb_shape.sv : low-toggle hold mux and scan-in register
// ============================================================================

`include "amb_assert.svh"

module amb_shape
  import amb_pkg::*;
#(
  parameter int unsigned  CHAINS            = 256,
  parameter int unsigned  GROUPS            = 8,
  parameter group_first_t GROUP_FIRST_CHAIN = even_group_first(CHAINS, GROUPS)
) (
  input  logic                   clk_i,
  /* verilator lint_off SYNCASYNCNET */  // assertions also sample the reset in disable iff
  input  logic                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_off UNUSEDSIGNAL */  // shared structs, only some fields used here
  input  cfg_t                   cfg_i,
  input  load_ctl_t              load_ctl_i,
  input  tick_t                  tick_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      [CHAINS-1:0] data_i,
  input  logic      [CHAINS-1:0] ctrl_i,
  output logic      [CHAINS-1:0] scan_in_o
);

  // ==========================================================================
  // Group decode
  // ==========================================================================

  // Bit i is set when ctrl[c+i] joins the AND, that is k > i
  localparam int unsigned EXTRA_TERMS = MAX_K - 1;

  logic [GROUPS-1:0]                bypass;
  logic [GROUPS-1:0][EXTRA_TERMS:1] needed;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      bypass[g] = cfg_i.plain || cfg_i.topup || (cfg_i.k[g] == '0);
      for (int unsigned i = 1; i <= EXTRA_TERMS; i++) begin
        needed[g][i] = (cfg_i.k[g] > K_W'(i));
      end
    end
  end

  // ==========================================================================
  // Gates
  // ==========================================================================

  logic [CHAINS-1:0] gate;

  for (genvar c = 0; c < CHAINS; c++) begin : g_gate
    localparam int unsigned GROUP = group_of(c, GROUP_FIRST_CHAIN, GROUPS);
    localparam int unsigned NEXT1 = (c + 1) % CHAINS;
    localparam int unsigned NEXT2 = (c + 2) % CHAINS;
    localparam int unsigned NEXT3 = (c + 3) % CHAINS;

    assign gate[c] = tick_i.force_gate || bypass[GROUP] ||
                     (ctrl_i[c] &&
                      (ctrl_i[NEXT1] || !needed[GROUP][1]) &&
                      (ctrl_i[NEXT2] || !needed[GROUP][2]) &&
                      (ctrl_i[NEXT3] || !needed[GROUP][3]));
  end

  // ==========================================================================
  // Scan-in register
  // ==========================================================================

  function automatic logic [CHAINS-1:0] odd_chains();
    logic [CHAINS-1:0] mask = '0;
    for (int unsigned c = 1; c < CHAINS; c += 2) mask[c] = 1'b1;
    return mask;
  endfunction

  localparam logic [CHAINS-1:0] ODD = odd_chains();

  logic              shift_tick;
  logic              restart_q;
  logic              accumulate;
  logic [CHAINS-1:0] scan_in_d;
  logic [CHAINS-1:0] scan_in_q;

  assign shift_tick = tick_i.tick && !tick_i.warmup;

  // Set from a top-up load start to its first shift tick, whose write
  // clears the running sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
    end else if (load_ctl_i.load_start && cfg_i.topup) begin
      restart_q <= 1'b1;
    end else if (shift_tick) begin
      restart_q <= 1'b0;
    end
  end

  // Odd chains of a top-up load add their data bit to their own bit
  assign accumulate = cfg_i.topup && !restart_q;
  assign scan_in_d  = ((gate & data_i) | (~gate & scan_in_q)) ^ (ODD & scan_in_q & {CHAINS{accumulate}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_in_q <= '0;
    end else if (shift_tick) begin
      scan_in_q <= scan_in_d;
    end
  end

  assign scan_in_o = scan_in_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `AMB_RESET_PULSE()

`ifndef SYNTHESIS
  logic forced_tick;
  logic topup_tick;

  assign forced_tick = shift_tick && !cfg_i.topup && (tick_i.force_gate || cfg_i.plain);
  assign topup_tick  = shift_tick && cfg_i.topup;

  // Running sum one tick on, for the check of the odd chains
  logic [CHAINS-1:0] odd_sum_q;

  always_ff @(posedge clk_i) begin
    odd_sum_q <= scan_in_q ^ data_i;
  end

  `AMB_ASSERT(forced_gate_takes_data, forced_tick |=> scan_in_o == $past(data_i))
  `AMB_ASSERT(topup_even_takes_data,
              topup_tick |=> reset_pulse || (scan_in_o & ~ODD) == ($past(data_i) & ~ODD))
  `AMB_ASSERT(topup_odd_accumulates,
              topup_tick && !restart_q |=> reset_pulse || (scan_in_o & ODD) == (odd_sum_q & ODD))
  `AMB_ASSERT(topup_first_tick_clears, topup_tick && restart_q |=> scan_in_o == $past(data_i))
  `AMB_ASSERT(topup_load_restarts, load_ctl_i.load_start && cfg_i.topup |=> restart_q)
  `AMB_COVER(topup_first_tick, topup_tick && restart_q && !tick_i.force_gate)
  `AMB_COVER(topup_odd_holds_sum, topup_tick && !restart_q && |(ODD & scan_in_q & data_i))
`endif

  `AMB_ASSERT(scan_in_stable, !shift_tick |=> $stable(scan_in_o))
  `AMB_ASSERT(load_apart_from_shift_tick, !(load_ctl_i.load_start && shift_tick))
  `AMB_ASSERT_KNOWN(scan_in_known, scan_in_o)

  for (genvar g = 0; g < GROUPS; g++) begin : g_check
    `AMB_ASSERT(k_in_range, shift_tick |-> cfg_i.k[g] <= K_W'(MAX_K))
    `AMB_COVER(k_max_tick, shift_tick && !bypass[g] && needed[g][EXTRA_TERMS])
  end

endmodule
