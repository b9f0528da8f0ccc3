// ============================================================================
// amb_power.sv : session cost and activity for the power scheduler
// ============================================================================

module amb_power
  import amb_pkg::*;
(
  input logic clk_i,
  /* verilator lint_off SYNCASYNCNET */  // assertions also sample the reset in disable iff
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Sequencer, shadow cost and power handshake, grant already synchronized
  input seq_state_e                   state_i,
  input logic       [PWR_UNITS_W-1:0] units_i,
  input logic                         pwr_req_i,
  input logic                         pwr_grant_i,
  /* verilator lint_off UNUSEDSIGNAL */  // only the tick and last flags are read here
  input tick_t                        tick_i,
  input load_ctl_t                    load_ctl_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                         abort_i,

  output logic [PWR_UNITS_W-1:0] pwr_units_o,
  output logic                   pwr_active_o
);

  `include "amb_assert.svh"

  // ==========================================================================
  // Session cost
  // ==========================================================================

  // The cost is taken only while the sequencer waits to raise the request and
  // the last power handshake is complete, so it is on the port at least one
  // cycle before pwr_req_o rises and holds until that handshake completes.
  logic                   units_load;
  logic [PWR_UNITS_W-1:0] units_q;

  assign units_load = (state_i inside {SEQ_HS_WAIT, SEQ_PWR_WAIT}) && !pwr_req_i && !pwr_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      units_q <= '0;
    end else if (units_load) begin
      units_q <= units_i;
    end
  end

  // ==========================================================================
  // Activity
  // ==========================================================================

  // The tick flop here lines up with the shift-enable flops of amb_hold, so
  // the level rises in the cycle of the first tick at the ports
  logic active_d;
  logic active_q;
  logic final_tick;
  logic ending_q;

  assign final_tick = tick_i.tick && tick_i.last && load_ctl_i.final_unload;

  always_comb begin
    active_d = active_q;
    if (abort_i || ending_q || (state_i == SEQ_PAUSE)) begin
      active_d = 1'b0;
    end else if (tick_i.tick) begin
      active_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      ending_q <= 1'b0;
    end else begin
      active_q <= active_d;
      ending_q <= final_tick;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign pwr_units_o  = units_q;
  assign pwr_active_o = active_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Open from the rise of the request until the grant is seen low after its fall
  logic handshake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handshake_q <= 1'b0;
    end else if (pwr_req_i) begin
      handshake_q <= 1'b1;
    end else if (!pwr_grant_i) begin
      handshake_q <= 1'b0;
    end
  end

  logic loop_state;

  assign loop_state = state_i inside {SEQ_LOAD, SEQ_CAPTURE, SEQ_BOUNDARY};

  `AMB_ASSERT(power_units_held_in_handshake, (pwr_req_i || handshake_q) |-> $stable(units_q))
  `AMB_ASSERT(power_active_needs_request, active_q |-> pwr_req_i)
  `AMB_ASSERT(power_active_rises_on_tick, $rose(active_q) |-> $past(tick_i.tick && pwr_req_i))
  `AMB_ASSERT(power_active_only_in_loop, !loop_state |-> !active_d)
  `AMB_ASSERT(power_active_low_after_abort, $past(abort_i) |-> !active_q)
  `AMB_ASSERT(power_active_low_in_pause, $past(state_i == SEQ_PAUSE) |-> !active_q)
  `AMB_ASSERT(power_tick_with_request, tick_i.tick |-> pwr_req_i)
  `AMB_ASSERT_KNOWN(power_outputs_known, {pwr_units_o, pwr_active_o})

  `AMB_COVER(power_units_loaded, units_load && (units_q != units_i))
  `AMB_COVER(power_pause_while_active, active_q && (state_i == SEQ_PAUSE))
  `AMB_COVER(power_resume, $past(state_i == SEQ_PAUSE) && tick_i.tick)
  `AMB_COVER(power_abort_while_active, active_q && abort_i)
  `AMB_COVER(power_final_tick, final_tick)

endmodule
