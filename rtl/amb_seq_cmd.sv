// ============================================================================
// amb_seq_cmd.sv : start, bisect and abort command decode
// ============================================================================

module amb_seq_cmd
  import amb_pkg::*;
(
  input logic clk_i,
  /* verilator lint_off SYNCASYNCNET */  // assertions also sample the reset in disable iff
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  /* verilator lint_off UNUSEDSIGNAL */  // clear acts elsewhere
  input cmd_t cmd_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic idle_i,
  input logic checking_i,

  // Decisions of this cycle
  output logic    accept_o,
  output logic    refuse_o,
  output source_e refuse_source_o,
  output logic    abort_o,
  output source_e abort_source_o,

  // Session or run in progress
  output logic    run_o,
  output source_e source_o,

  // Status pulses, one cycle after the command
  output logic shadow_load_o,
  output logic start_accepted_o,
  output logic refused_o,
  output logic refused_sm_o
);

  `include "amb_assert.svh"

  // ==========================================================================
  // Decode
  // ==========================================================================

  // A start wins over a bisect request of the same cycle. Two refusals in
  // one cycle are logged once, with the source of the start.
  logic    start_refused;
  logic    bisect_refused;
  logic    run_q;
  source_e source_q;
  logic    abort_held_q;
  source_e abort_held_source_q;
  logic    shadow_load_q;
  logic    start_accepted_q;
  logic    refused_q;
  logic    refused_sm_q;

  assign accept_o        = (cmd_i.start || cmd_i.bisect) && idle_i;
  assign start_refused   = cmd_i.start && !idle_i;
  assign bisect_refused  = cmd_i.bisect && (cmd_i.start || !idle_i);
  assign refuse_o        = start_refused || bisect_refused;
  assign refuse_source_o = start_refused ? cmd_i.start_source : cmd_i.bisect_source;

  // A start and an abort in one command abort the new session
  assign abort_o         = cmd_i.abort || (checking_i && abort_held_q);
  assign abort_source_o  = cmd_i.abort ? cmd_i.abort_source : abort_held_source_q;

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q               <= 1'b0;
      source_q            <= SRC_NONE;
      abort_held_q        <= 1'b0;
      abort_held_source_q <= SRC_NONE;
      shadow_load_q       <= 1'b0;
      start_accepted_q    <= 1'b0;
      refused_q           <= 1'b0;
      refused_sm_q        <= 1'b0;
    end else begin
      shadow_load_q    <= accept_o;
      start_accepted_q <= accept_o;
      refused_q        <= refuse_o;
      refused_sm_q     <= start_refused && (cmd_i.start_source == SRC_SM);

      if (accept_o) begin
        run_q               <= !cmd_i.start;
        source_q            <= cmd_i.start ? cmd_i.start_source : cmd_i.bisect_source;
        abort_held_q        <= cmd_i.abort;
        abort_held_source_q <= cmd_i.abort_source;
      end else if (!checking_i) begin
        abort_held_q <= 1'b0;
      end
    end
  end

  // Falls with busy, in the cycle the sequencer is back in idle
  assign run_o            = run_q && !idle_i;
  assign source_o         = source_q;
  assign shadow_load_o    = shadow_load_q;
  assign start_accepted_o = start_accepted_q;
  assign refused_o        = refused_q;
  assign refused_sm_o     = refused_sm_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AMB_ASSERT(cmd_one_decision, !(accept_o && start_refused))
  `AMB_ASSERT(cmd_start_wins, (accept_o && cmd_i.start) |=> !run_o)
  `AMB_ASSERT_KNOWN(cmd_decisions_known, {accept_o, refuse_o, abort_o, run_o})

  `AMB_COVER(cmd_bisect_accepted, accept_o && !cmd_i.start)
  `AMB_COVER(cmd_bisect_refused_by_start, accept_o && bisect_refused)
  `AMB_COVER(cmd_both_refused, start_refused && bisect_refused)

endmodule
