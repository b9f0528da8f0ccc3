// ============================================================================
// tb_amb_status.sv : results, error log and interrupts against a model
// ============================================================================

module tb_amb_status;
  import amb_pkg::*;

  parameter int unsigned INTERVALS = 40;
  parameter int unsigned SEED = 1;
  parameter int unsigned CYCLES = 40000;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                 rst_n;
  logic                 start_accepted;
  source_e              start_source;
  logic                 busy;
  logic                 halted;
  logic                 paused;
  seq_state_e           state;
  logic [PATTERN_W-1:0] pattern;
  logic [  INDEX_W-1:0] interval;
  logic                 stall;
  logic                 refused;
  logic                 refused_sm;
  err_report_t          err_report;
  err_report_t          port_err;
  result_post_t         result_post;
  sig_report_t          sig_report;
  logic                 bisect_run;
  logic                 bisect_post;
  logic                 clear;
  logic [     IRQS-1:0] irq_clear;
  logic [     IRQS-1:0] irq_enable;
  status_t              status;
  logic                 sm_busy;
  logic                 sm_done;
  logic                 sm_pass;
  logic                 sm_fail;
  logic                 sm_error;
  logic [  INDEX_W-1:0] sm_fail_interval;
  logic [ SOURCE_W-1:0] sm_source;
  logic                 sm_refused;
  logic                 irq;

  amb_status #(
    .INTERVALS(INTERVALS)
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .start_accepted_i  (start_accepted),
    .start_source_i    (start_source),
    .busy_i            (busy),
    .halted_i          (halted),
    .paused_i          (paused),
    .state_i           (state),
    .pattern_i         (pattern),
    .interval_i        (interval),
    .stall_i           (stall),
    .refused_i         (refused),
    .refused_sm_i      (refused_sm),
    .err_report_i      (err_report),
    .port_err_i        (port_err),
    .result_post_i     (result_post),
    .sig_report_i      (sig_report),
    .bisect_run_i      (bisect_run),
    .bisect_post_i     (bisect_post),
    .clear_i           (clear),
    .irq_clear_i       (irq_clear),
    .irq_enable_i      (irq_enable),
    .status_o          (status),
    .sm_busy_o         (sm_busy),
    .sm_done_o         (sm_done),
    .sm_pass_o         (sm_pass),
    .sm_fail_o         (sm_fail),
    .sm_error_o        (sm_error),
    .sm_fail_interval_o(sm_fail_interval),
    .sm_source_o       (sm_source),
    .sm_refused_o      (sm_refused),
    .irq_o             (irq)
  );

  `include "amb_unit_rand.svh"

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Posted result and logs as the interface specification defines them
  typedef struct {
    result_e             result;
    bit                  done;
    bit                  error;
    source_e             source;
    bit                  fail_valid;
    int unsigned         fail_interval;
    int unsigned         post_interval;
    bit [INTERVALS-1:0]  fail_map;
    int unsigned         stalls;
    bit [IRQS-1:0]       irq_status;
    int unsigned         err_count;
    bit                  err_overflow;
    bit [ERR_DEPTH-1:0][31:0] err_log;
    bit                  busy;
    bit                  refused_sm;
    bit                  irq;
  } model_t;

  model_t model;
  int     errors;
  int     checks;
  int     cycle;

  function automatic model_t model_reset();
    model_t m;
    m.result        = RESULT_NONE;
    m.done          = 1'b0;
    m.error         = 1'b0;
    m.source        = SRC_NONE;
    m.fail_valid    = 1'b0;
    m.fail_interval = 0;
    m.post_interval = 0;
    m.fail_map      = '0;
    m.stalls        = 0;
    m.irq_status    = '0;
    m.err_count     = 0;
    m.err_overflow  = 1'b0;
    m.err_log       = '0;
    m.busy          = 1'b0;
    m.refused_sm    = 1'b0;
    m.irq           = 1'b0;
    return m;
  endfunction

  // One clock edge. In one cycle the clear acts first, then the start.
  function automatic model_t model_step(model_t m);
    model_t      n = m;
    bit [IRQS-1:0] set = '0;
    err_report_t entries[2] = '{err_report, port_err};

    n.busy       = busy && !bisect_run;
    n.refused_sm = refused_sm;
    n.irq        = |(m.irq_status & irq_enable);

    if (clear && !busy) begin
      n.result        = RESULT_NONE;
      n.done          = 1'b0;
      n.error         = 1'b0;
      n.fail_valid    = 1'b0;
      n.fail_interval = 0;
      n.post_interval = 0;
      n.fail_map      = '0;
      n.stalls        = 0;
      n.err_count     = 0;
      n.err_overflow  = 1'b0;
      n.err_log       = '0;
    end

    // A bisection run leaves the session results alone
    if (start_accepted && !bisect_run) begin
      n.result        = RESULT_NONE;
      n.done          = 1'b0;
      n.error         = 1'b0;
      n.source        = start_source;
      n.fail_valid    = 1'b0;
      n.fail_interval = 0;
      n.post_interval = 0;
      n.fail_map      = '0;
      n.stalls        = 0;
    end

    // STALLS saturates at 16 bits
    if (stall && !bisect_run && n.stalls < 'hFFFF) n.stalls++;

    if (sig_report.valid && sig_report.fail && !bisect_run) begin
      n.fail_map[sig_report.interval] = 1'b1;
      if (!n.fail_valid) begin
        n.fail_valid    = 1'b1;
        n.fail_interval = sig_report.interval;
      end
      set[IRQ_FAIL] = 1'b1;
    end

    // The first eight errors are kept, a ninth sets the overflow flag. A
    // port-side entry of the same cycle comes after the sequencer's.
    foreach (entries[r]) begin
      if (!entries[r].valid) continue;
      if (n.err_count < ERR_DEPTH) begin
        n.err_log[n.err_count][7:0]   = entries[r].code;
        n.err_log[n.err_count][10:8]  = entries[r].source;
        n.err_log[n.err_count][31:16] = entries[r].detail;
        n.err_count++;
      end else begin
        n.err_overflow = 1'b1;
      end
      set[IRQ_ERROR] = 1'b1;
    end

    // FAIL_INTERVAL moves in mid-session, sm_fail_interval_o only here
    if (result_post.valid && !bisect_run) begin
      n.result        = result_post.result;
      n.done          = 1'b1;
      n.error         = result_post.early;
      n.source        = result_post.source;
      n.post_interval = n.fail_interval;
      set[IRQ_DONE]   = 1'b1;
    end

    if (refused) set[IRQ_REFUSED] = 1'b1;
    if (bisect_post) set[IRQ_BISECT] = 1'b1;

    // A new event wins over a same-cycle clear of its bit
    n.irq_status = (m.irq_status & ~irq_clear) | set;
    return n;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic expect_equal(string what, longint unsigned seen, longint unsigned wanted);
    checks++;
    if (seen != wanted) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s is %0h, expected %0h", cycle, what, seen, wanted);
    end
  endtask

  task automatic check_outputs();
    expect_equal("STATUS.busy", 64'(status.busy), 64'(busy));
    expect_equal("STATUS.halted", 64'(status.halted), 64'(halted));
    expect_equal("STATUS.paused", 64'(status.paused), 64'(paused));
    expect_equal("STATUS.state", 64'(status.state), 64'(state));
    expect_equal("PROGRESS load", 64'(status.pattern), 64'(pattern));
    expect_equal("PROGRESS interval", 64'(status.interval), 64'(interval));
    expect_equal("STATUS.done", 64'(status.done), 64'(model.done));
    expect_equal("STATUS.result", 64'(status.result), 64'(model.result));
    expect_equal("STATUS.source", 64'(status.source), 64'(model.source));
    expect_equal("STATUS.error", 64'(status.error), 64'(model.error));
    expect_equal("FAIL_INTERVAL valid", 64'(status.fail_valid), 64'(model.fail_valid));
    expect_equal("FAIL_INTERVAL", 64'(status.fail_interval), 64'(model.fail_interval));
    expect_equal("FAIL_MAP", 64'(status.fail_map[INTERVALS-1:0] != model.fail_map), 0);
    if (MAX_INTERVALS > INTERVALS) begin
      expect_equal("FAIL_MAP above INTERVALS", 64'(|status.fail_map[MAX_INTERVALS-1:INTERVALS]), 0);
    end
    expect_equal("STALLS", 64'(status.stalls), 64'(model.stalls));
    expect_equal("IRQ_STATUS", 64'(status.irq_status), 64'(model.irq_status));
    expect_equal("ERR_STATUS entries", 64'(status.err_count), 64'(model.err_count));
    expect_equal("ERR_STATUS overflow", 64'(status.err_overflow), 64'(model.err_overflow));
    for (int e = 0; e < ERR_DEPTH; e++) begin
      expect_equal($sformatf("ERR_LOG%0d", e), 64'(status.err_log[e]), 64'(model.err_log[e]));
    end
    expect_equal("sm_busy_o", 64'(sm_busy), 64'(model.busy));
    expect_equal("sm_done_o", 64'(sm_done), 64'(model.done));
    expect_equal("sm_pass_o", 64'(sm_pass), 64'(model.result == RESULT_PASS));
    expect_equal("sm_fail_o", 64'(sm_fail), 64'(model.result == RESULT_FAIL));
    expect_equal("sm_error_o", 64'(sm_error), 64'(model.error));
    expect_equal("sm_fail_interval_o", 64'(sm_fail_interval), 64'(model.post_interval));
    expect_equal("sm_source_o", 64'(sm_source), 64'(model.source));
    expect_equal("sm_refused_o", 64'(sm_refused), 64'(model.refused_sm));
    expect_equal("irq_o", 64'(irq), 64'(model.irq));
  endtask

  // ==========================================================================
  // Posted result hold
  // ==========================================================================

  // The six result outputs as the last posting, accepted start or clear while
  // idle left them. Kept apart from the model, and FAIL_INTERVAL is free to
  // move while they hold.
  typedef struct packed {
    logic                done;
    logic                pass;
    logic                fail;
    logic                error;
    logic [ INDEX_W-1:0] fail_interval;
    logic [SOURCE_W-1:0] source;
  } verdict_t;

  verdict_t verdict;
  bit       verdict_posted;
  int       posted_cycles;
  int       open_fail_cycles;

  task automatic verdict_reset();
    verdict        = '0;
    verdict_posted = 1'b0;
  endtask

  task automatic check_verdict();
    string held = verdict_posted ? "while posted" : "while cleared";
    expect_equal({"sm_done_o ", held}, 64'(sm_done), 64'(verdict.done));
    expect_equal({"sm_pass_o ", held}, 64'(sm_pass), 64'(verdict.pass));
    expect_equal({"sm_fail_o ", held}, 64'(sm_fail), 64'(verdict.fail));
    expect_equal({"sm_error_o ", held}, 64'(sm_error), 64'(verdict.error));
    expect_equal({"sm_fail_interval_o ", held}, 64'(sm_fail_interval), 64'(verdict.fail_interval));
    expect_equal({"sm_source_o ", held}, 64'(sm_source), 64'(verdict.source));
    if (verdict_posted) posted_cycles++;
    else if (status.fail_valid) open_fail_cycles++;
  endtask

  // Taken at the clock edge from that cycle's inputs and the model after it
  task automatic update_verdict();
    if (clear && !busy) begin
      verdict        = '{source: verdict.source, default: '0};
      verdict_posted = 1'b0;
    end
    if (start_accepted && !bisect_run) begin
      verdict        = '{source: start_source, default: '0};
      verdict_posted = 1'b0;
    end
    if (result_post.valid && !bisect_run) begin
      verdict.done          = 1'b1;
      verdict.pass          = result_post.result == RESULT_PASS;
      verdict.fail          = result_post.result == RESULT_FAIL;
      verdict.error         = result_post.early;
      verdict.fail_interval = INDEX_W'(model.fail_interval);
      verdict.source        = result_post.source;
      verdict_posted        = 1'b1;
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int clear_rate;
  int event_rate;
  bit run_level;
  bit run_arm;

  // Safety outputs of the previous cycle, which a run must not change
  logic [INDEX_W+SOURCE_W+4:0] sm_before;
  bit                          run_before;
  int                          run_cycles;
  int                          run_posts;

  task automatic check_run_keeps_outputs();
    logic [INDEX_W+SOURCE_W+4:0] sm_now;
    sm_now = {sm_busy, sm_done, sm_pass, sm_fail, sm_error, sm_fail_interval, sm_source};
    if (run_before && bisect_run) begin
      run_cycles++;
      expect_equal("safety outputs in a run", 64'(sm_now), 64'(sm_before));
    end
    sm_before  = sm_now;
    run_before = bisect_run;
  endtask

  task automatic drive_random();
    start_accepted = chance(event_rate / 2);
    start_source   = source_e'(rnd_between(1, 4));
    // A run starts from an idle cycle
    if (run_level) begin
      if (chance(2)) run_level = 1'b0;
    end else if (run_arm) begin
      run_level = 1'b1;
      run_arm   = 1'b0;
    end else if (chance(2)) begin
      run_arm = 1'b1;
    end
    busy           = run_level || (!run_arm && chance(60));
    halted         = chance(5);
    paused         = chance(5);
    state          = seq_state_e'(rnd(32));
    pattern        = PATTERN_W'(rnd64());
    interval       = INDEX_W'(rnd(INTERVALS));
    stall          = chance(30);
    refused        = chance(event_rate / 2);
    refused_sm     = refused && chance(50);
    bisect_run  = run_level;
    bisect_post = bisect_run && chance(event_rate / 2);

    sig_report.valid    = chance(event_rate);
    sig_report.fail     = chance(50);
    sig_report.interval = INDEX_W'(rnd(INTERVALS));

    err_report.valid  = chance(event_rate);
    err_report.code   = err_code_e'(rnd_between(1, 9));
    err_report.source = source_e'(rnd(5));
    err_report.detail = 16'(rnd64());

    // Port-side store read errors, sometimes in the sequencer's cycle
    port_err.valid  = chance(event_rate / 2) || (err_report.valid && chance(20));
    port_err.code   = ERR_STORE_PARITY;
    port_err.source = source_e'(rnd_between(2, 4));
    port_err.detail = {3'b000, 13'(rnd64())};

    result_post.valid  = chance(event_rate / 2);
    result_post.result = result_e'(rnd_between(1, 3));
    result_post.source = source_e'(rnd_between(1, 4));
    result_post.early  = chance(30);

    clear      = chance(clear_rate);
    irq_clear  = chance(20) ? IRQS'(rnd64()) : '0;
    if (chance(2)) irq_enable = IRQS'(rnd64());
  endtask

  task automatic drive_quiet();
    start_accepted     = 1'b0;
    stall              = 1'b0;
    refused            = 1'b0;
    refused_sm         = 1'b0;
    sig_report.valid   = 1'b0;
    err_report.valid   = 1'b0;
    port_err.valid     = 1'b0;
    result_post.valid  = 1'b0;
    bisect_post        = 1'b0;
    clear              = 1'b0;
    irq_clear          = '0;
  endtask

  // Sequencer and port-side log entries in one cycle
  int both_entries;
  int port_overflows;

  // Inputs change after each edge, outputs are compared before the next one
  task automatic step(bit quiet);
    if (quiet) drive_quiet();
    else drive_random();
    advance();
  endtask

  task automatic advance();
    @(negedge clk);
    check_outputs();
    check_run_keeps_outputs();
    check_verdict();
    if (bisect_post) run_posts++;
    if (err_report.valid && port_err.valid) begin
      both_entries++;
      if (model.err_count == ERR_DEPTH - 1) port_overflows++;
    end
    @(posedge clk);
    model = model_step(model);
    update_verdict();
    #1;
    cycle++;
  endtask

  // A session whose interval 1 fails. FAIL_INTERVAL moves at the compare,
  // the safety outputs only at the posting, together with sm_done_o.
  task automatic directed_late_post();
    int unsigned failing = (INTERVALS > 1) ? 1 : 0;
    drive_quiet();
    busy       = 1'b0;
    halted     = 1'b0;
    paused     = 1'b0;
    bisect_run = 1'b0;
    advance();

    start_accepted = 1'b1;
    start_source   = SRC_APB;
    advance();
    start_accepted = 1'b0;
    busy           = 1'b1;
    repeat (5) advance();

    sig_report.valid    = 1'b1;
    sig_report.fail     = 1'b1;
    sig_report.interval = INDEX_W'(failing);
    advance();
    sig_report.valid = 1'b0;
    for (int k = 0; k < 40; k++) begin
      if (k == 20) begin
        sig_report.valid    = 1'b1;
        sig_report.fail     = 1'b0;
        sig_report.interval = INDEX_W'(INTERVALS - 1);
      end
      advance();
      sig_report.valid = 1'b0;
      expect_equal("FAIL_INTERVAL in mid-session", 64'(status.fail_interval), 64'(failing));
      expect_equal("sm_fail_interval_o in mid-session", 64'(sm_fail_interval), 0);
      expect_equal("sm_done_o in mid-session", 64'(sm_done), 0);
    end

    result_post.valid  = 1'b1;
    result_post.result = RESULT_FAIL;
    result_post.source = SRC_APB;
    result_post.early  = 1'b0;
    advance();
    result_post.valid = 1'b0;
    expect_equal("sm_done_o after the posting", 64'(sm_done), 1);
    expect_equal("sm_fail_interval_o after the posting", 64'(sm_fail_interval), 64'(failing));
    advance();
    busy = 1'b0;
    repeat (10) advance();
    expect_equal("sm_fail_interval_o held", 64'(sm_fail_interval), 64'(failing));

    clear = 1'b1;
    advance();
    clear = 1'b0;
    expect_equal("sm_fail_interval_o after a clear while idle", 64'(sm_fail_interval), 0);
    expect_equal("sm_source_o after a clear while idle", 64'(sm_source), 64'(SRC_APB));
    advance();
  endtask

  task automatic reset_pulse(int cycles);
    #2 rst_n = 1'b0;
    model = model_reset();
    verdict_reset();
    run_before = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    check_outputs();
    rst_n = 1'b1;
    #1;
  endtask

  int resets;
  int overflows;
  int saturations;
  int client_entries;

  initial begin
    rnd_seed(64'h94D0_49BB_1331_11EB ^ 64'(SEED));
    irq_enable = '0;
    run_level  = 1'b0;
    run_arm    = 1'b0;
    bisect_run = 1'b0;
    run_before = 1'b0;
    drive_quiet();
    drive_random();
    rst_n = 1'b0;
    model = model_reset();
    verdict_reset();
    repeat (3) @(posedge clk);
    #1 check_outputs();
    rst_n = 1'b1;
    #1;
    directed_late_post();

    // Phases alternate busy traffic with long quiet or error-heavy stretches
    while (cycle < CYCLES) begin
      int phase;
      int length;
      phase  = rnd(4);
      length = rnd_between(50, 600);
      clear_rate = (phase == 0) ? 0 : 3;
      event_rate = (phase == 1) ? 60 : 12;
      for (int k = 0; k < length && cycle < CYCLES; k++) begin
        step(phase == 3 && chance(80));
        if (model.err_overflow) overflows++;
        if (model.err_count != 0 && model.err_log[model.err_count-1][10:8] == SRC_IJTAG) begin
          client_entries++;
        end
        if (model.stalls == 'hFFFF) saturations++;
      end

      // Reset in mid-traffic, then an event in the first cycle after it
      if (chance(20)) begin
        reset_pulse(rnd_between(1, 3));
        resets++;
      end
    end

    // Saturate STALLS with no start or clear in between
    drive_quiet();
    bisect_run = 1'b0;
    for (int k = 0; k < 'h10010; k++) begin
      stall = 1'b1;
      busy  = 1'b1;
      @(posedge clk);
      model = model_step(model);
      #1;
    end
    stall = 1'b0;
    @(negedge clk);
    check_outputs();
    if (model.stalls == 'hFFFF) saturations++;

    if (resets == 0 || overflows == 0 || saturations == 0 || client_entries == 0 ||
        run_cycles < 100 || run_posts == 0 || both_entries == 0 || port_overflows == 0 ||
        posted_cycles < 100 || open_fail_cycles < 100) begin
      errors++;
      $display({"ERROR coverage: %0d resets, %0d overflow cycles, %0d saturated cycles, ",
                "%0d client entries, %0d run cycles, %0d run posts, %0d two-entry cycles, ",
                "%0d port entries on the last free entry, %0d posted cycles, ",
                "%0d cycles with FAIL_INTERVAL set before a posting"}, resets, overflows,
               saturations, client_entries, run_cycles, run_posts, both_entries, port_overflows,
               posted_cycles, open_fail_cycles);
    end
    if (errors == 0) begin
      $display("PASS amb_status_i%0d (%0d checks, %0d resets)", INTERVALS, checks, resets);
      $finish;
    end else begin
      $display("FAIL amb_status_i%0d (%0d errors)", INTERVALS, errors);
      $fatal(1);
    end
  end

endmodule
