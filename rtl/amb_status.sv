// ============================================================================
// amb_status.sv : results, error log, interrupts and safety outputs
// ============================================================================

`include "amb_assert.svh"

module amb_status
  import amb_pkg::*;
#(
  parameter int unsigned INTERVALS = 64
) (
  input logic clk_i,
  // Reset also gates the assertions, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Sequencer
  input logic                         start_accepted_i,
  input source_e                      start_source_i,
  input logic                         busy_i,
  input logic                         halted_i,
  input logic                         paused_i,
  input seq_state_e                   state_i,
  input logic         [PATTERN_W-1:0] pattern_i,
  input logic         [  INDEX_W-1:0] interval_i,
  input logic                         stall_i,
  input logic                         refused_i,
  input logic                         refused_sm_i,
  input err_report_t                  err_report_i,
  input result_post_t                 result_post_i,
  input sig_report_t                  sig_report_i,

  // Store reads of the APB, TDR and 1687 client ports that fail their parity
  input err_report_t port_err_i,

  // Bisection run
  input logic bisect_run_i,
  input logic bisect_post_i,

  // Registers
  input  logic               clear_i,
  input  logic    [IRQS-1:0] irq_clear_i,
  input  logic    [IRQS-1:0] irq_enable_i,
  output status_t            status_o,

  // Safety manager
  output logic                sm_busy_o,
  output logic                sm_done_o,
  output logic                sm_pass_o,
  output logic                sm_fail_o,
  output logic                sm_error_o,
  output logic [ INDEX_W-1:0] sm_fail_interval_o,
  output logic [SOURCE_W-1:0] sm_source_o,
  output logic                sm_refused_o,
  output logic                irq_o
);

  if (INTERVALS < 1 || INTERVALS > MAX_INTERVALS) begin : g_bad_intervals
    $error("INTERVALS out of range");
  end

  localparam int unsigned COUNT_BITS = $clog2(ERR_DEPTH + 1);
  localparam int unsigned STALL_W = 16;

  // ==========================================================================
  // State
  // ==========================================================================

  result_e                                  result_q;
  result_e                                  result_d;
  logic                                     done_q;
  logic                                     done_d;
  logic                                     error_q;
  logic                                     error_d;
  source_e                                  source_q;
  source_e                                  source_d;
  logic                                     fail_valid_q;
  logic                                     fail_valid_d;
  logic        [   INDEX_W-1:0]             fail_interval_q;
  logic        [   INDEX_W-1:0]             fail_interval_d;
  logic        [   INDEX_W-1:0]             post_interval_q;
  logic        [   INDEX_W-1:0]             post_interval_d;
  logic        [ INTERVALS-1:0]             fail_map_q;
  logic        [ INTERVALS-1:0]             fail_map_d;
  logic        [   STALL_W-1:0]             stalls_q;
  logic        [   STALL_W-1:0]             stalls_d;
  logic        [      IRQS-1:0]             irq_status_q;
  logic        [      IRQS-1:0]             irq_status_d;
  logic        [      IRQS-1:0]             irq_set;
  logic        [COUNT_BITS-1:0]             err_count_q;
  logic        [COUNT_BITS-1:0]             err_count_d;
  logic                                     err_overflow_q;
  logic                                     err_overflow_d;
  logic        [ ERR_DEPTH-1:0][APB_DW-1:0] err_log_q;
  logic        [ ERR_DEPTH-1:0][APB_DW-1:0] err_log_d;

  logic                                     clear_idle;
  logic                                     session_start;
  logic                                     session_post;
  logic                                     session_stall;
  logic                                     session_fail;
  err_report_t                              reports         [2];

  // A bisection run keeps the results of the session before it
  assign clear_idle    = clear_i && !busy_i;
  assign session_start = start_accepted_i && !bisect_run_i;
  assign session_post  = result_post_i.valid && !bisect_run_i;
  assign session_stall = stall_i && !bisect_run_i;
  assign session_fail  = sig_report_i.valid && sig_report_i.fail && !bisect_run_i;

  // The sequencer's entry is stored ahead of a port entry of the same cycle
  assign reports[0]    = err_report_i;
  assign reports[1]    = port_err_i;

  // ==========================================================================
  // Next state
  // ==========================================================================

  // Within one cycle the clear acts first, then the start, then the reports
  always_comb begin
    result_d        = result_q;
    done_d          = done_q;
    error_d         = error_q;
    source_d        = source_q;
    fail_valid_d    = fail_valid_q;
    fail_interval_d = fail_interval_q;
    post_interval_d = post_interval_q;
    fail_map_d      = fail_map_q;
    stalls_d        = stalls_q;
    err_count_d     = err_count_q;
    err_overflow_d  = err_overflow_q;
    err_log_d       = err_log_q;
    irq_set         = '0;

    // Clear while idle
    if (clear_idle) begin
      result_d        = RESULT_NONE;
      done_d          = 1'b0;
      error_d         = 1'b0;
      fail_valid_d    = 1'b0;
      fail_interval_d = '0;
      post_interval_d = '0;
      fail_map_d      = '0;
      stalls_d        = '0;
      err_count_d     = '0;
      err_overflow_d  = 1'b0;
      err_log_d       = '0;
    end

    // Accepted start
    if (session_start) begin
      result_d        = RESULT_NONE;
      done_d          = 1'b0;
      error_d         = 1'b0;
      source_d        = start_source_i;
      fail_valid_d    = 1'b0;
      fail_interval_d = '0;
      post_interval_d = '0;
      fail_map_d      = '0;
      stalls_d        = '0;
    end

    // Stall count
    if (session_stall && stalls_d != '1) stalls_d = stalls_d + 1'b1;

    // Interval compare
    if (session_fail) begin
      for (int unsigned k = 0; k < INTERVALS; k++) begin
        if (sig_report_i.interval == INDEX_W'(k)) fail_map_d[k] = 1'b1;
      end
      if (!fail_valid_d) begin
        fail_valid_d    = 1'b1;
        fail_interval_d = sig_report_i.interval;
      end
      irq_set[IRQ_FAIL] = 1'b1;
    end

    // Error log
    for (int r = 0; r < 2; r++) begin
      if (reports[r].valid) begin
        if (32'(err_count_d) < ERR_DEPTH) begin
          for (int unsigned e = 0; e < ERR_DEPTH; e++) begin
            if (err_count_d == COUNT_BITS'(e)) begin
              err_log_d[e] = {reports[r].detail, 5'd0, reports[r].source, reports[r].code};
            end
          end
          err_count_d = err_count_d + 1'b1;
        end else begin
          err_overflow_d = 1'b1;
        end
        irq_set[IRQ_ERROR] = 1'b1;
      end
    end

    // Posted result. sm_fail_interval_o keeps its own copy, taken here,
    // because FAIL_INTERVAL is set in mid-session.
    if (session_post) begin
      result_d          = result_post_i.result;
      done_d            = 1'b1;
      error_d           = result_post_i.early;
      source_d          = result_post_i.source;
      post_interval_d   = fail_interval_d;
      irq_set[IRQ_DONE] = 1'b1;
    end

    if (refused_i) irq_set[IRQ_REFUSED] = 1'b1;
    if (bisect_post_i) irq_set[IRQ_BISECT] = 1'b1;

    // A new event wins over a same-cycle clear of its bit
    irq_status_d = (irq_status_q & ~irq_clear_i) | irq_set;
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic sm_busy_q;
  logic sm_pass_q;
  logic sm_fail_q;
  logic sm_refused_q;
  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q        <= RESULT_NONE;
      done_q          <= 1'b0;
      error_q         <= 1'b0;
      source_q        <= SRC_NONE;
      fail_valid_q    <= 1'b0;
      fail_interval_q <= '0;
      post_interval_q <= '0;
      fail_map_q      <= '0;
      stalls_q        <= '0;
      irq_status_q    <= '0;
      err_count_q     <= '0;
      err_overflow_q  <= 1'b0;
      err_log_q       <= '0;
      sm_busy_q       <= 1'b0;
      sm_pass_q       <= 1'b0;
      sm_fail_q       <= 1'b0;
      sm_refused_q    <= 1'b0;
      irq_q           <= 1'b0;
    end else begin
      result_q        <= result_d;
      done_q          <= done_d;
      error_q         <= error_d;
      source_q        <= source_d;
      fail_valid_q    <= fail_valid_d;
      fail_interval_q <= fail_interval_d;
      post_interval_q <= post_interval_d;
      fail_map_q      <= fail_map_d;
      stalls_q        <= stalls_d;
      irq_status_q    <= irq_status_d;
      err_count_q     <= err_count_d;
      err_overflow_q  <= err_overflow_d;
      err_log_q       <= err_log_d;
      sm_busy_q       <= busy_i && !bisect_run_i;
      sm_pass_q       <= result_d == RESULT_PASS;
      sm_fail_q       <= result_d == RESULT_FAIL;
      sm_refused_q    <= refused_sm_i;
      irq_q           <= |(irq_status_q & irq_enable_i);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign sm_busy_o          = sm_busy_q;
  assign sm_done_o          = done_q;
  assign sm_pass_o          = sm_pass_q;
  assign sm_fail_o          = sm_fail_q;
  assign sm_error_o         = error_q;
  assign sm_fail_interval_o = post_interval_q;
  assign sm_source_o        = source_q;
  assign sm_refused_o       = sm_refused_q;
  assign irq_o              = irq_q;

  always_comb begin
    status_o               = '0;
    status_o.busy          = busy_i;
    status_o.done          = done_q;
    status_o.result        = result_q;
    status_o.source        = source_q;
    status_o.halted        = halted_i;
    status_o.paused        = paused_i;
    status_o.error         = error_q;
    status_o.state         = state_i;
    status_o.fail_valid    = fail_valid_q;
    status_o.fail_interval = fail_interval_q;
    status_o.fail_map      = MAX_INTERVALS'(fail_map_q);
    status_o.pattern       = pattern_i;
    status_o.interval      = interval_i;
    status_o.stalls        = stalls_q;
    status_o.irq_status    = irq_status_q;
    status_o.err_count     = 4'(err_count_q);
    status_o.err_overflow  = err_overflow_q;
    status_o.err_log       = err_log_q;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `AMB_ASSERT(post_has_result, result_post_i.valid |-> result_post_i.result != RESULT_NONE)
  `AMB_ASSERT(done_means_result, done_q == (result_q != RESULT_NONE))
  `AMB_ASSERT(pass_fail_exclusive, !(sm_pass_o && sm_fail_o))
  `AMB_ASSERT(log_count_bound, 32'(err_count_q) <= ERR_DEPTH)
  `AMB_ASSERT(overflow_needs_full_log, err_overflow_q |-> 32'(err_count_q) == ERR_DEPTH)
  `AMB_ASSERT(fail_interval_in_map, fail_valid_q |-> status_o.fail_map[fail_interval_q])
  `AMB_ASSERT(post_interval_zero_until_done, !done_q |-> post_interval_q == '0)
  `AMB_ASSERT(report_interval_in_range,
              sig_report_i.valid |-> 32'(sig_report_i.interval) < INTERVALS)
  `AMB_ASSERT(refused_sm_is_refused, refused_sm_i |-> refused_i)
  `AMB_ASSERT(run_only_when_busy, bisect_run_i |-> busy_i)
  `AMB_ASSERT_KNOWN(irq_known, irq_o)
  `AMB_ASSERT_KNOWN(sm_outputs_known, {sm_busy_o, sm_done_o, sm_pass_o, sm_fail_o, sm_error_o,
                                       sm_fail_interval_o, sm_source_o, sm_refused_o})
  `AMB_ASSERT(port_entry_is_store_parity, port_err_i.valid |-> port_err_i.code == ERR_STORE_PARITY)
  `AMB_COVER(log_overflow, err_report_i.valid && 32'(err_count_q) == ERR_DEPTH)
  `AMB_COVER(port_entry, port_err_i.valid)
  `AMB_COVER(two_entries_one_cycle, err_report_i.valid && port_err_i.valid)
  `AMB_COVER(irq_set_and_clear, |(irq_set & irq_clear_i))
  `AMB_COVER(run_after_fail, bisect_run_i && sm_fail_o)
  `AMB_COVER(run_posts, bisect_post_i)

endmodule
