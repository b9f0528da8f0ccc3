// ============================================================================
// amb_bisect.sv : binary search for the first failing pattern
// ============================================================================

`include "amb_assert.svh"

module amb_bisect
  import amb_pkg::*;
#(
  parameter int unsigned MISR_W = 64
) (
  input logic clk_i,
  // Reset also gates the assertions, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Interval length I and failing interval k from the shadow
  input logic [PREFIX_W-1:0] length_i,
  input logic [ INDEX_W-1:0] interval_i,

  // Run events from the sequencer
  input logic          accept_i,
  input logic          search_i,
  input logic          replay_i,
  input logic          stop_i,
  input bisect_cause_e stop_cause_i,
  input logic          post_i,
  input logic          clear_i,

  // Signature of the replay and golden m
  /* verilator lint_off UNUSEDSIGNAL */  // bits at and above MISR_W are zero
  input replay_sig_t replay_sig_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic           [PREFIX_W-1:0] prefix_o,
  output logic                          verdict_o,
  output logic                          complete_o,
  output bisect_result_t                result_o,
  output logic                          post_o
);

  if (MISR_W < 16 || MISR_W > MAX_MISR_W) begin : g_bad_misr
    $error("MISR_W out of range");
  end

  // Bounds reach I + 1, one bit above m
  localparam int unsigned BOUND_W = PREFIX_W + 1;

  // ==========================================================================
  // Search bounds
  // ==========================================================================

  // Prefix lo is known to pass and hi to fail, and the first replay tries
  // m = I with hi at I + 1, so every verdict narrows the bounds. The search
  // ends when they are adjacent: hi is the answer, or no prefix up to I
  // fails when hi is still I + 1.
  logic                searching_q;
  logic                settled_q;
  logic                complete_q;
  logic                missing_q;
  logic [ BOUND_W-1:0] lo_q;
  logic [ BOUND_W-1:0] lo_d;
  logic [ BOUND_W-1:0] hi_q;
  logic [ BOUND_W-1:0] hi_d;
  logic [PREFIX_W-1:0] mid;
  logic [PREFIX_W-1:0] prefix_q;
  logic [  MISR_W-1:0] signature_q;
  logic                judge;
  logic                fail;
  logic                adjacent;

  assign judge = searching_q && replay_sig_i.valid && !stop_i;
  assign fail  = replay_sig_i.signature[MISR_W-1:0] != replay_sig_i.golden[MISR_W-1:0];

  always_comb begin
    lo_d = lo_q;
    hi_d = hi_q;
    if (judge && fail) begin
      hi_d = BOUND_W'(prefix_q);
    end else if (judge) begin
      lo_d = BOUND_W'(prefix_q);
    end
  end

  assign adjacent = (hi_d - lo_d) == BOUND_W'(1);
  assign mid      = PREFIX_W'((lo_d + hi_d) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      searching_q <= 1'b0;
      settled_q   <= 1'b0;
      complete_q  <= 1'b0;
      missing_q   <= 1'b0;
      lo_q        <= '0;
      hi_q        <= '0;
      prefix_q    <= '0;
      signature_q <= '0;
    end else begin
      if (accept_i) begin
        searching_q <= 1'b0;
        settled_q   <= 1'b0;
        complete_q  <= 1'b0;
        missing_q   <= 1'b0;
        signature_q <= '0;
      end else if (search_i) begin
        searching_q <= !stop_i;
        lo_q        <= '0;
        hi_q        <= BOUND_W'(length_i) + BOUND_W'(1);
        prefix_q    <= length_i;
      end else if (stop_i) begin
        searching_q <= 1'b0;
      end else if (judge) begin
        searching_q <= !adjacent;
        settled_q   <= 1'b1;
        complete_q  <= adjacent;
        missing_q   <= adjacent && (hi_d == BOUND_W'(length_i) + BOUND_W'(1));
        lo_q        <= lo_d;
        hi_q        <= hi_d;
        prefix_q    <= mid;
        if (fail) signature_q <= replay_sig_i.signature[MISR_W-1:0];
      end else if (replay_i) begin
        settled_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // First pattern of interval k
  // ==========================================================================

  // k*I by shift and add, one bit of k per cycle. It is read only at the
  // post, and every replay takes longer than the eight steps.
  logic [  INDEX_W-1:0] multiplier_q;
  logic [PATTERN_W-1:0] addend_q;
  logic [PATTERN_W-1:0] base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiplier_q <= '0;
      addend_q     <= '0;
      base_q       <= '0;
    end else if (search_i) begin
      multiplier_q <= interval_i;
      addend_q     <= PATTERN_W'(length_i);
      base_q       <= '0;
    end else if (multiplier_q != '0) begin
      multiplier_q <= multiplier_q >> 1;
      addend_q     <= addend_q << 1;
      if (multiplier_q[0]) base_q <= base_q + addend_q;
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  logic           stopped_q;
  bisect_cause_e  stop_cause_q;
  bisect_cause_e  cause;
  bisect_result_t result_q;
  logic           post_q;

  always_comb begin
    if (stopped_q) begin
      cause = stop_cause_q;
    end else if (stop_i) begin
      cause = stop_cause_i;
    end else if (missing_q) begin
      cause = BISECT_NOT_REPRODUCED;
    end else begin
      cause = BISECT_FOUND;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q    <= 1'b0;
      stop_cause_q <= BISECT_NONE;
      result_q     <= '0;
      post_q       <= 1'b0;
    end else begin
      post_q <= post_i && result_q.busy;

      // The first stop of a run gives its cause
      if (accept_i) begin
        stopped_q    <= 1'b0;
        stop_cause_q <= BISECT_NONE;
      end else if (stop_i && !stopped_q) begin
        stopped_q    <= 1'b1;
        stop_cause_q <= stop_cause_i;
      end

      if (accept_i) begin
        result_q      <= '0;
        result_q.busy <= 1'b1;
      end else if (post_i && result_q.busy) begin
        result_q.busy  <= 1'b0;
        result_q.done  <= 1'b1;
        result_q.cause <= cause;
        if (cause == BISECT_FOUND) begin
          result_q.pattern   <= base_q + PATTERN_W'(hi_q) - PATTERN_W'(1);
          result_q.signature <= MAX_MISR_W'(signature_q);
        end
      end else if (clear_i && !result_q.busy) begin
        result_q <= '0;
      end else if (replay_i && result_q.busy) begin
        result_q.replays <= result_q.replays + REPLAY_W'(1);
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign prefix_o   = prefix_q;
  assign verdict_o  = settled_q;
  assign complete_o = complete_q;
  assign result_o   = result_q;
  assign post_o     = post_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Replay limit 1 + ceil(log2 I), and the answers seen so far
  function automatic int unsigned replay_limit(logic [PREFIX_W-1:0] length);
    int unsigned bits = 0;
    for (int unsigned b = 0; b < PREFIX_W; b++) begin
      if (((length - PREFIX_W'(1)) >> b) != '0) bits = b + 1;
    end
    return bits + 1;
  endfunction

  int unsigned                 verdicts_q;
  logic        [  BOUND_W-1:0] width_q;
  logic        [  BOUND_W-1:0] least_fail_q;
  logic        [  BOUND_W-1:0] most_pass_q;
  logic        [PATTERN_W-1:0] answer;
  logic        [PATTERN_W-1:0] first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdicts_q   <= 0;
      least_fail_q <= '0;
      most_pass_q  <= '0;
    end else if (search_i) begin
      verdicts_q   <= 0;
      least_fail_q <= BOUND_W'(length_i) + BOUND_W'(1);
      most_pass_q  <= '0;
    end else if (judge) begin
      verdicts_q <= verdicts_q + 1;
      if (fail && BOUND_W'(prefix_q) < least_fail_q) least_fail_q <= BOUND_W'(prefix_q);
      if (!fail && BOUND_W'(prefix_q) > most_pass_q) most_pass_q <= BOUND_W'(prefix_q);
    end
  end

  assign width_q = hi_q - lo_q;
  assign first   = PATTERN_W'(interval_i) * PATTERN_W'(length_i);
  assign answer  = result_q.pattern;

  `AMB_ASSERT(bisect_replay_limit, searching_q |-> (verdicts_q < replay_limit(length_i)))
  `AMB_ASSERT(bisect_prefix_inside,
              searching_q |-> (lo_q < BOUND_W'(prefix_q) && BOUND_W'(prefix_q) < hi_q))
  `AMB_ASSERT(bisect_bounds_narrow, judge |=> (width_q < $past(width_q)))
  `AMB_ASSERT(
      bisect_answer_in_interval,
      (post_o && result_o.cause == BISECT_FOUND) |-> (answer >= first && answer < first + PATTERN_W'(length_i)))
  `AMB_ASSERT(
      bisect_answer_fails_before_passes,
      (post_o && result_o.cause == BISECT_FOUND) |-> (hi_q == least_fail_q && most_pass_q + BOUND_W'(1) == hi_q))
  `AMB_ASSERT(bisect_base_ready, judge |-> (multiplier_q == '0))
  `AMB_ASSERT(bisect_one_post, post_o |-> !$past(post_o))
  `AMB_ASSERT_KNOWN(bisect_result_known, {result_o, post_o, verdict_o, complete_o})

  `AMB_COVER(bisect_found, post_o && result_o.cause == BISECT_FOUND)
  `AMB_COVER(bisect_not_reproduced, post_o && result_o.cause == BISECT_NOT_REPRODUCED)
  `AMB_COVER(bisect_found_first, post_o && result_o.cause == BISECT_FOUND && hi_q == BOUND_W'(1))
  `AMB_COVER(bisect_found_last,
             post_o && result_o.cause == BISECT_FOUND && hi_q == BOUND_W'(length_i))
`endif

endmodule
