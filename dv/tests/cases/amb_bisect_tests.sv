// ============================================================================
// amb_bisect_tests.sv : top-level tests of bisection runs
// ============================================================================

// ============================================================================
// Failing sessions
// ============================================================================

// Key-on programming with dumps, over N intervals of I patterns
function automatic amb_session_cfg bisect_cfg(int unsigned intervals, int unsigned interval_length);
  amb_session_cfg session = keyon_cfg(intervals, interval_length, 0);
  session.dump_enable = 1;
  place_or_fail(session);
  return session;
endfunction

function automatic bisect_outcome_t passing_outcome();
  bisect_outcome_t outcome;
  outcome.cause     = BISECT_NOT_REPRODUCED;
  outcome.replays   = 1;
  outcome.pattern   = -1;
  outcome.signature = '0;
  return outcome;
endfunction

function automatic int unsigned search_bound(int unsigned length);
  int unsigned bits = 0;
  while ((1 << bits) < length) bits++;
  return 1 + bits;
endfunction

// The session runs with one response bit of pattern q inverted in the first
// tick of its unload, and fails in interval q/I. The table of that interval
// is written, and the run the model predicts from the session is returned.
task automatic fail_at_pattern(amb_session_cfg session, int unsigned pattern,
                               output bisect_outcome_t expected);
  int unsigned interval = pattern / session.interval_length;
  flip_load  = pattern + 1;
  flip_index = 0;
  prepare_session(session);
  run_prepared_measured(SRC_APB);
  if (run_model.fail_interval() != int'(interval)) begin
    tb_error($sformatf("session with pattern %0d flipped failed in interval %0d", pattern,
                       run_model.fail_interval()));
  end
  prepare_bisect(interval);
  expected = run_model.bisect_predict();
  if (expected.cause != BISECT_FOUND || expected.pattern != int'(pattern) ||
      expected.replays > int'(search_bound(session.interval_length))) begin
    tb_error($sformatf("model predicts cause %0d pattern %0d after %0d replays for a flip in pattern %0d",
                       expected.cause, expected.pattern, expected.replays, pattern));
  end
endtask

// Failing session and its run, then the same run on a passing CUT
task automatic bisect_pattern(amb_session_cfg session, int unsigned pattern, source_e source = SRC_APB);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  fail_at_pattern(session, pattern, expected);
  run_bisect(source, expected, seen);
  flip_load = -1;
endtask

// ============================================================================
// L7: run after a failing session
// ============================================================================

// Stuck-at on a CUT flop makes the session fail; the run finds the first
// failing pattern the model predicts from the session, and on the repaired
// CUT it ends not reproduced after one replay
task automatic test_bisect_found();
  amb_session_cfg  session = bisect_cfg(INTERVALS < 4 ? INTERVALS : 4, 6);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  int              interval;
  max_cycles = 4_000_000;
  prepare_session(session);
  force bench.cut.next[FAULT_FLOP] = 1'b1;
  run_prepared_measured(SRC_SM);
  interval = run_model.fail_interval();
  tb_note($sformatf("stuck-at 1 on the capture input of flop %0d, chain %0d: interval %0d fails",
                    FAULT_FLOP, FAULT_CHAIN, interval));
  if (interval < 0) begin
    tb_error("the stuck-at fault was not detected by the model");
    release bench.cut.next[FAULT_FLOP];
    return;
  end
  prepare_bisect(interval);
  expected = run_model.bisect_predict();
  if (expected.cause != BISECT_FOUND) tb_error($sformatf("model predicts cause %0d", expected.cause));
  run_bisect(SRC_APB, expected, seen);
  release bench.cut.next[FAULT_FLOP];

  // The repaired CUT passes replay 1
  run_bisect(SRC_APB, passing_outcome(), seen);
endtask

// ============================================================================
// L8: table size and watchdog
// ============================================================================

// A table one entry too long for the store is refused with check 26. The
// longest table that fits is then run with the watchdog at its key-on value,
// the smallest count of 1,024-cycle units that covers the session from its
// start to its result, plus one unit. The whole run lasts many times that.
task automatic test_bisect_table();
  amb_session_cfg  session = bisect_cfg(1, 1);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  int unsigned     table_base = session.pmask_base + session.pmask_count * (CW + 1);
  int unsigned     longest = (STORE_WORDS - table_base) / MW;
  int unsigned     pattern;
  longint          request_cycle;
  longint          session_cycles;
  int unsigned     watchdog;
  max_cycles = 20_000_000;
  tb_note($sformatf("table at word %0d, %0d entries of %0d words fit the store of %0d words", table_base,
                    longest, MW, STORE_WORDS));

  // One entry more than fits
  session.interval_length = longest + 1;
  session.bisect_base     = table_base;
  prepare_session(session, 0);
  bisect_refused(session, 0, CHECK_BISECT_REGION, SRC_APB);

  // A failing session of the longest table, timed for the watchdog
  session = bisect_cfg(1, longest);
  pattern = rng.range(longest / 2, longest - 1);
  flip_load  = pattern + 1;
  flip_index = 0;
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  begin
    bit posted;
    wait_result(session_limit(session), posted);
    session_cycles = done_cycle - request_cycle;
  end
  check_result(expected_result(0), SRC_APB);
  watchdog = int'((session_cycles + WATCHDOG_UNIT - 1) / WATCHDOG_UNIT) + 1;
  tb_note($sformatf("session of %0d patterns took %0d cycles: key-on watchdog %0d units", longest,
                    session_cycles, watchdog));
  session.watchdog = watchdog;
  apb.write_ok(REG_WATCHDOG, watchdog);
  run_prepared_measured(SRC_APB);
  prepare_bisect(0);
  expected = run_model.bisect_predict();
  run_bisect(SRC_APB, expected, seen);
  flip_load = -1;
  if (replay_log.size() > 1 && replay_log[$].last_tick - replay_log[0].first_tick <=
                                  longint'(watchdog) * WATCHDOG_UNIT) begin
    tb_error("the run was not longer than one watchdog period");
  end
endtask

// ============================================================================
// Refusals
// ============================================================================

// A run refused by the configuration check: cause refused, no replay, the
// check code logged with the run's source and nothing at the ports
task automatic bisect_refused(amb_session_cfg session, int unsigned interval, int unsigned code,
                              source_e source);
  longint          request_cycle;
  bit              posted;
  kept_state_t     earlier;
  bisect_outcome_t expected;
  cfg = session;
  prepare_bisect(interval, session.bisect_base, 0);
  if (run_model.bisect_check() != int'(code) && cfg.capture_check() != int'(code)) begin
    tb_error($sformatf("testbench meant to break check %0d, the model finds %0d", code,
                       run_model.bisect_check()));
  end
  read_kept(earlier, 0);
  start_bisect(source, request_cycle);
  wait_bisect(2000, posted);
  if (pmu.requests != 0 || bench.tile.quiesce_requests != 0 || bench.tile.isolations != 0) begin
    tb_error($sformatf("check %0d: a request reached the ports", code));
  end
  expected.cause     = BISECT_REFUSED;
  expected.replays   = 0;
  expected.pattern   = -1;
  expected.signature = '0;
  check_bisect_registers(expected);
  check_kept(earlier, log_entry(ERR_CONFIG, int'(code), source), 0);
endtask

// Checks 24 to 27, each alone, and a session check through a run
task automatic test_bisect_config();
  amb_session_cfg session;
  max_cycles = 2_000_000;
  session = bisect_cfg(2, 4);
  prepare_session(session, 0);
  for (int unsigned code = 24; code <= 27; code++) begin
    amb_session_cfg broken = session.copy();
    int unsigned    interval = 1;
    void'(broken.place_bisect_table());
    case (code)
      24: begin
        broken.topup    = 1;
        broken.channels = 1;
      end
      25: interval = broken.intervals;
      26: broken.bisect_base = STORE_WORDS - broken.interval_length * MW + 1;
      default: ;
    endcase
    program_registers(apb, broken);
    if (code != 27) begin
      bisect_refused(broken, interval, code, pick_run_source());
      continue;
    end

    // Every region the table may meet, and the ones ignored when disabled.
    // Dumps are off for the golden region, because a table longer than it
    // would also reach into the dump region.
    for (int unsigned region = 0; region < 5; region++) begin
      broken = session.copy();
      broken.static_mask_enable  = 1;
      broken.pattern_mask_enable = 1;
      broken.pmask_count         = 1;
      case (region)
        0: broken.bisect_base = broken.seed_base + SW * broken.seed_count - 1;
        1: begin
          broken.dump_enable = 0;
          broken.bisect_base = broken.gold_base;
        end
        2: broken.bisect_base = broken.dump_base + broken.intervals * MW - 1;
        3: broken.bisect_base = broken.smask_base;
        default: broken.bisect_base = broken.pmask_base + CW;
      endcase
      if (broken.bisect_base + broken.interval_length * MW > STORE_WORDS) continue;
      program_registers(apb, broken);
      bisect_refused(broken, 1, 27, pick_run_source());
    end
  end

  // A session check comes first
  session.length = 15;
  program_registers(apb, session);
  bisect_refused(session, 1, CHECK_LENGTH, SRC_APB);
endtask

function automatic source_e pick_run_source();
  return rng.chance(50) ? SRC_TDR : SRC_APB;
endfunction

// ============================================================================
// First failing pattern and session features
// ============================================================================

// The pattern at both ends of interval k, k at 0 and N-1, I = 1, I a power
// of two and not, and a split final unload as load E
task automatic test_bisect_ends();
  int unsigned cases[5][3] = '{'{3, 6, 0}, '{3, 6, 17}, '{4, 1, 2}, '{2, 8, 13}, '{3, 5, 12}};
  max_cycles = 8_000_000;
  foreach (cases[n]) begin
    amb_session_cfg session;
    if (cases[n][0] > INTERVALS) continue;
    session = bisect_cfg(cases[n][0], cases[n][1]);
    bisect_pattern(session, cases[n][2]);
  end
endtask

// A reseed before the last pattern of interval k, which fails
task automatic test_bisect_reseed();
  amb_session_cfg session = bisect_cfg(3, 5);
  max_cycles = 4_000_000;
  set_seeds(session, SEEDS < 3 ? SEEDS : 3, 9);
  place_or_fail(session);
  bisect_pattern(session, 9);
  bisect_pattern(session, 7);
endtask

// Non-shift ratio 0, and 50% with the longest chain held in the window
task automatic test_bisect_hold();
  amb_session_cfg session;
  max_cycles = 6_000_000;
  session = bisect_cfg(2, 5);
  session.hold = 0;
  bisect_pattern(session, 7);

  session = bisect_cfg(2, 6);
  session.hold   = CHAINS / 2;
  session.stride = 1;
  held_chain = -1;
  for (int unsigned c = 0; c < CHAINS && held_chain < 0; c++) begin
    if (!X_CHAINS[c] && amb_cut_pkg::chain_length(CHAINS, LANES, c) == LONGEST) held_chain = c;
  end
  held_seen = 0;
  bisect_pattern(session, 9);
  if (held_chain >= 0 && !held_seen) tb_error($sformatf("longest chain %0d never held", held_chain));
  held_chain = -1;
endtask

// Every cause in every capture mode: found, not reproduced, refused,
// aborted and timeout
task automatic test_bisect_modes();
  max_cycles = 12_000_000;
  for (int mode = STUCK_AT; mode <= LAUNCH_ON_SHIFT; mode++) begin
    amb_session_cfg  session = bisect_cfg(3, 7);
    bisect_outcome_t expected;
    bisect_outcome_t seen;
    if (mode == LAUNCH_ON_SHIFT && SE_PIPE == 0) continue;
    session.set_capture_mode(capture_mode_e'(mode));
    fail_at_pattern(session, rng.range(7, 13), expected);
    run_bisect(SRC_APB, expected, seen);
    abort_in_run(expected, rng.range(1, expected.replays), SRC_SM);
    watchdog_in_run(expected);
    flip_load = -1;
    run_bisect(SRC_APB, passing_outcome(), seen);
    cfg.bisect_interval = cfg.intervals;
    apb.write_ok(REG_BISECT, cfg.bisect_word());
    bisect_refused(cfg, cfg.intervals, CHECK_BISECT_INTERVAL, SRC_APB);
    tb_note($sformatf("%s: every cause", capture_mode_name(capture_mode_e'(mode))));
  end
endtask

// A test-point phase starts inside interval k, before and after the failing pattern
task automatic test_bisect_tp();
  amb_session_cfg session = bisect_cfg(3, 6);
  max_cycles = 4_000_000;
  if (PHASES < 3) tb_error("the build has fewer than 3 phases");
  session.tp_phases   = 3;
  session.tp_start[0] = 0;
  session.tp_start[1] = 8;
  session.tp_start[2] = 10;
  for (int unsigned j = 0; j < 3; j++) begin
    session.tp_ctrl[j] = rng.next() & (TP_CTRL == 64 ? '1 : (64'd1 << TP_CTRL) - 1);
    session.tp_obs[j]  = rng.next() & (TP_OBS == 64 ? '1 : (64'd1 << TP_OBS) - 1);
  end
  bisect_pattern(session, 9);
  bisect_pattern(session, 11);
endtask

// ============================================================================
// Abort, grant and watchdog
// ============================================================================

// Replays the DUT may count at an abort in the present cycle: a replay
// counts from the start of its seed load, which the ports do not show, so a
// request between the end of one replay (or the rise of isolate_o) and the
// first tick of the next allows either count
function automatic void abort_replays(output int low, output int high);
  bisect_outcome_t model = run_model.bisect_result();
  low  = replay_log.size();
  high = low;
  if (low == 0 && isolate) high = 1;
  if (low > 0 && replay_log[$].verdict >= 0 && model.cause == BISECT_NONE) high = low + 1;
endfunction

// Abort in replay r (0 for between replays r and r+1 when negative) of the
// run of expected, with the idle bound, the enables, the cause and the log
task automatic abort_in_run(bisect_outcome_t expected, int replay, source_e source, bit at_end = 0);
  longint          request_cycle;
  bit              posted;
  kept_state_t     earlier;
  bisect_outcome_t result;
  int              low;
  int              high;
  bit [31:0]       value;
  int unsigned     target = replay < 0 ? -replay : replay;
  bench.tile.reset_latency_min = 1;
  bench.tile.reset_latency_max = 12;
  if (post_lag < 0) tb_error("posting lag of irq_o not measured before the abort");
  read_kept(earlier, 0);
  start_bisect(SRC_APB, request_cycle);
  if (at_end) begin
    // Right after the last load of the replay, before its verdict
    while (run_busy && checkers.replays_ended < target) @(negedge clk);
  end else begin
    while (run_busy && (replay_log.size() < target || (replay < 0 && replay_log[$].verdict < 0))) begin
      @(negedge clk);
    end
    // Loads 0 to kI of a replay take at least L cycles each
    if (replay > 0) wait_cycles(rng.below(cfg.length * (cfg.bisect_interval * cfg.interval_length + 1)));
    else wait_cycles(rng.below(24));
  end
  if (!run_busy || (replay < 0 && replay_log.size() > target)) begin
    tb_note("the run went past the point of the abort");
  end
  // The count may move while the request is written, so both ends are taken
  abort_replays(low, high);
  abort_session(source, request_cycle);
  begin
    int later_low;
    int later_high;
    abort_replays(later_low, later_high);
    if (later_high > high) high = later_high;
  end
  wait_bisect(400, posted);
  run_model.bisect_stop(BISECT_ABORTED);
  if (|capture_en) tb_error("capture enable asserted after the aborted run");
  if (source != SRC_TDR && run_post_cycle - request_cycle > 64) begin
    tb_error($sformatf("idle %0d cycles after the abort in replay %0d", run_post_cycle - request_cycle,
                       replay_log.size()));
  end
  apb.read_ok(REG_BISECT_STATUS, value);
  result.cause     = BISECT_ABORTED;
  result.replays   = int'(value[12:8]) >= low && int'(value[12:8]) <= high ? int'(value[12:8]) : low;
  result.pattern   = -1;
  result.signature = '0;
  tb_note($sformatf("abort from source %0d after %0d replays began (%0d to %0d allowed), idle after %0d cycles",
                    source, value[12:8], low, high, run_post_cycle - request_cycle));
  check_bisect_registers(result);
  check_kept(earlier, log_entry(ERR_ABORT, int'(source), SRC_APB), 0);
  checkers.quiet_from = -1;
endtask

// The watchdog at one replay's length ends a run whose second replay is
// paused by a withdrawn grant
task automatic watchdog_in_run(bisect_outcome_t expected);
  longint          request_cycle;
  bit              posted;
  kept_state_t     earlier;
  bisect_outcome_t result;
  int unsigned     units;
  bit [31:0]       entries[ERR_DEPTH];
  int unsigned     count;
  if (expected.replays < 2) return;
  units = int'((replay_cycles(cfg.patterns()) + 400) / WATCHDOG_UNIT) + 1;
  cfg.watchdog    = units;
  cfg.pwr_timeout = 0;
  apb.write_ok(REG_WATCHDOG, units);
  apb.write_ok(REG_TIMEOUT0, {16'(cfg.quiesce_timeout), 16'(cfg.pwr_timeout)});
  read_kept(earlier, 0);
  start_bisect(SRC_APB, request_cycle);
  while (run_busy && replay_log.size() < 2) @(negedge clk);
  wait_cycles(cfg.length * 2);
  checkers.window_checks = 0;
  fork
    pmu.withdraw(units * WATCHDOG_UNIT + 200);
  join_none
  wait_bisect(4 * units * WATCHDOG_UNIT, posted);
  run_model.bisect_stop(BISECT_TIMEOUT);
  result.cause     = BISECT_TIMEOUT;
  result.replays   = 2;
  result.pattern   = -1;
  result.signature = '0;
  check_bisect_registers(result);
  check_kept(earlier, log_entry(ERR_WATCHDOG, -1, SRC_APB), 0);
  wait (!pmu.withdrawn);
  wait_cycles(400);
  cfg.watchdog    = 0;
  cfg.pwr_timeout = 16'h0100;
  apb.write_ok(REG_WATCHDOG, 0);
  apb.write_ok(REG_TIMEOUT0, {16'(cfg.quiesce_timeout), 16'(cfg.pwr_timeout)});
endtask

// Abort at a random cycle of every replay and in every gap, then a full run
task automatic test_bisect_abort();
  amb_session_cfg  session = bisect_cfg(3, 6);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  source_e         sources[2] = '{SRC_SM, SRC_APB};
  max_cycles = 10_000_000;
  fail_at_pattern(session, rng.range(6, 11), expected);
  run_bisect(SRC_APB, expected, seen);
  for (int r = 1; r <= expected.replays; r++) abort_in_run(expected, r, sources[r%2]);
  for (int r = 1; r < expected.replays; r++) abort_in_run(expected, -r, sources[r%2]);
  abort_in_run(expected, 1, SRC_SM, 1);

  // TDR abort, and abort with the request in one write
  abort_in_run(expected, 1, SRC_TDR);
  abort_with_request();
  abort_in_post_test(expected);
  run_bisect(SRC_APB, expected, seen);
  flip_load = -1;
endtask

// An abort while the tile reset of the run is requested is ignored
task automatic abort_in_post_test(bisect_outcome_t expected);
  kept_state_t     earlier;
  bisect_outcome_t seen;
  longint          request_cycle;
  bit              posted;
  read_kept(earlier);
  start_bisect(SRC_APB, request_cycle);
  while (run_busy && !tile_reset_req) @(negedge clk);
  abort_session(SRC_SM, request_cycle);
  checkers.quiet_from = -1;
  wait_bisect(run_limit(cfg), posted);
  seen = run_model.bisect_result();
  if (seen != expected) tb_error("model run differs from the prediction");
  check_bisect_registers(seen);
  check_kept(earlier, log_entry(-1, 0, SRC_APB));
  check_complete_run(0);
endtask

// Abort and bisect in one CTRL write: aborted before pwr_req_o rises
task automatic abort_with_request();
  kept_state_t     earlier;
  bisect_outcome_t result;
  bit              posted;
  read_kept(earlier, 0);
  apb.write_ok(REG_IRQ_STATUS, 32'h10);
  apb.write_ok(REG_IRQ_ENABLE, 32'h10);
  arm_bisect();
  run_busy      = 1;
  run_watch_irq = 1;
  apb.write_ok(REG_CTRL, 32'hA);
  wait_bisect(400, posted);
  run_model.bisect_stop(BISECT_ABORTED);
  if (pmu.requests != 0) tb_error("pwr_req_o rose for a run aborted in its request");
  result.cause     = BISECT_ABORTED;
  result.replays   = 0;
  result.pattern   = -1;
  result.signature = '0;
  check_bisect_registers(result);
  check_kept(earlier, log_entry(ERR_ABORT, SRC_APB, SRC_APB), 0);
endtask

// Grant withdrawn in a replay: the run pauses and resumes; past the power
// timeout it ends with the cause timeout
task automatic test_bisect_grant();
  amb_session_cfg  session = bisect_cfg(3, 6);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  kept_state_t     earlier;
  longint          request_cycle;
  bit              posted;
  bit [31:0]       value;
  bit              paused_seen = 0;
  max_cycles = 8_000_000;
  fail_at_pattern(session, rng.range(6, 11), expected);

  read_kept(earlier);
  start_bisect(SRC_APB, request_cycle);
  for (int r = 1; r <= 2 && r <= expected.replays; r++) begin
    while (run_busy && replay_log.size() < r) @(negedge clk);
    wait_cycles(cfg.length * (2 + rng.below(4)));
    fork
      pmu.withdraw(cfg.window() + 80 + rng.below(40));
      begin
        wait_cycles(cfg.window() + 40);
        apb.read_ok(REG_STATUS, value);
        paused_seen |= value[7];
      end
    join
  end
  wait_bisect(run_limit(cfg), posted);
  seen = run_model.bisect_result();
  if (!paused_seen) tb_error("STATUS.paused not seen while the grant was withdrawn");
  if (seen != expected) tb_error("model run differs from the prediction");
  check_bisect_registers(seen);
  check_kept(earlier, log_entry(-1, 0, SRC_APB));
  check_complete_run(0);

  // Past the power timeout in replay 2
  cfg.pwr_timeout = 3;
  apb.write_ok(REG_TIMEOUT0, {16'(cfg.quiesce_timeout), 16'(cfg.pwr_timeout)});
  read_kept(earlier, 0);
  start_bisect(SRC_APB, request_cycle);
  while (run_busy && replay_log.size() < 2) @(negedge clk);
  wait_cycles(cfg.length * 3);
  checkers.window_checks = 0;
  fork
    pmu.withdraw(400);
  join_none
  wait_bisect(run_limit(cfg), posted);
  run_model.bisect_stop(BISECT_TIMEOUT);
  expected.cause     = BISECT_TIMEOUT;
  expected.replays   = 2;
  expected.pattern   = -1;
  expected.signature = '0;
  check_bisect_registers(expected);
  check_kept(earlier, log_entry(ERR_GRANT_TIMEOUT, -1, SRC_APB), 0);
  wait (!pmu.withdrawn);
  wait_cycles(500);
  flip_load = -1;
endtask

// ============================================================================
// Sources, locks and requests that meet
// ============================================================================

// Runs from the TDR and the 1687 client, their source in the log of an
// aborted run, and requests that meet a start or a run
task automatic test_bisect_sources();
  amb_session_cfg  session = bisect_cfg(2, 4);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  kept_state_t     earlier;
  longint          request_cycle;
  bit              posted;
  bit [31:0]       value;
  int unsigned     pulses;
  log_list_t       refusals;
  max_cycles = 10_000_000;
  fail_at_pattern(session, 5, expected);
  run_bisect(SRC_TDR, expected, seen);
  ijtag_begin();
  run_bisect(SRC_IJTAG, expected, seen);

  // Client run aborted from APB: the log entry carries the client's source
  read_kept(earlier, 0);
  start_bisect(SRC_IJTAG, request_cycle);
  while (run_busy && replay_log.size() < 1) @(negedge clk);
  abort_session(SRC_APB, request_cycle);
  wait_bisect(400, posted);
  run_model.bisect_stop(BISECT_ABORTED);
  seen.cause = BISECT_ABORTED;
  seen.replays = 1;
  seen.pattern = -1;
  seen.signature = '0;
  check_bisect_registers(seen);
  check_kept(earlier, log_entry(ERR_ABORT, SRC_APB, SRC_IJTAG), 0);
  checkers.quiet_from = -1;

  // Start and bisect in one write: the session runs, the request is refused
  clear_irq_refused();
  prepare_session(session);
  arm_session();
  apb.write_ok(REG_CTRL, 32'h9);
  expect_logged(ERR_START_REFUSED, -1, SRC_APB);
  apb.read_ok(REG_IRQ_STATUS, value);
  if (!value[IRQ_REFUSED]) tb_error("refused interrupt bit not set by the request that met a start");
  begin
    bit p;
    wait_result(session_limit(session), p);
  end
  check_result(expected_result(0), SRC_APB);

  // A request in a session is refused and leaves the last run's results
  prepare_session(session);
  arm_session();
  apb.write_ok(REG_CTRL, 32'h1);
  wait_load(1);
  apb.write_ok(REG_CTRL, 32'h8);
  expect_logged(ERR_START_REFUSED, -1, SRC_APB);
  begin
    bit p;
    wait_result(session_limit(session), p);
  end
  check_result(expected_result(0), SRC_APB);
  check_complete_session();
  check_bisect_registers(seen);

  // Starts and requests while a run is in progress are refused, the run goes on
  prepare_bisect(cfg.bisect_interval);
  read_kept(earlier);
  start_bisect(SRC_APB, request_cycle);
  while (run_busy && replay_log.size() < 1) @(negedge clk);
  pulses = refused_pulses;
  begin
    longint other;
    sm_pulse_start(other);
  end
  apb.write_ok(REG_CTRL, 32'h1);
  apb.write_ok(REG_CTRL, 32'h8);
  apb.write_ok(REG_CTRL, 32'h9);
  wait_cycles(4);
  if (refused_pulses - pulses != 1) tb_error($sformatf("%0d sm_refused_o pulses for an sm_start_i in a run",
                                                       refused_pulses - pulses));
  wait_bisect(run_limit(cfg), posted);
  seen = run_model.bisect_result();
  check_bisect_registers(seen);
  refusals = log_entry(ERR_START_REFUSED, 0, SRC_SM);
  refusals.push_back('{ERR_START_REFUSED, 0, SRC_APB});
  refusals.push_back('{ERR_START_REFUSED, 0, SRC_APB});
  refusals.push_back('{ERR_START_REFUSED, 0, SRC_APB});
  check_kept(earlier, refusals);
  check_complete_run();
  flip_load = -1;
endtask

task automatic clear_irq_refused();
  apb.write_ok(REG_IRQ_STATUS, 32'h8);
endtask

// Store and programming writes during a run end with PSLVERR or the TDR's
// error flag and change nothing
task automatic test_bisect_locked();
  amb_session_cfg  session = bisect_cfg(2, 6);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  kept_state_t     earlier;
  longint          request_cycle;
  longint          update_cycle;
  bit              posted;
  bit [31:0]       value;
  bit              error;
  max_cycles = 6_000_000;
  fail_at_pattern(session, 8, expected);
  run_bisect(SRC_APB, expected, seen);

  // An accepted request clears the last run's results, a clear in the run
  // changes nothing
  read_kept(earlier);
  start_bisect(SRC_APB, request_cycle);
  apb.read_ok(REG_BISECT_PATTERN, value);
  if (value != 0) tb_error($sformatf("BISECT_PATTERN %08h after the request was accepted", value));
  apb.read_ok(REG_BISECT_SIG0, value);
  if (value != 0) tb_error($sformatf("BISECT_SIG0 %08h after the request was accepted", value));
  while (run_busy && replay_log.size() < 2 && replay_log.size() < expected.replays) @(negedge clk);
  apb.write_ok(REG_CTRL, 32'h4);
  apb.write_err(REG_LENGTH, 32'(cfg.length + 1));
  apb.write_err(REG_BISECT, 32'(cfg.bisect_interval + 1));
  apb.write_err(REG_BISECT_BASE, 32'(cfg.bisect_base + 1));
  apb.write_err(16'(STORE_WINDOW + 8 * cfg.bisect_base), 32'h5A5A_5A5A);
  apb.write_err(16'(STORE_WINDOW + 8 * cfg.gold_base + 4), 32'h5A5A_5A5A);
  tdr_write(REG_HOLD, 32'h0, update_cycle);
  tdr_read(REG_HOLD, value, error);
  if (value != cfg.hold_word()) tb_error($sformatf("HOLD %08h after a TDR write in the run", value));
  apb.read_ok(REG_STATUS, value);
  if (!value[0]) tb_error("STATUS.busy low in the run");
  apb.read_ok(REG_PROGRESS, value);
  if (int'(value[23:0]) > noise_last) tb_error($sformatf("PROGRESS %08h beyond load %0d, the last of the replay", value, noise_last));
  apb.read_ok(REG_BISECT_STATUS, value);
  if (!value[0] || value[1] || value[4:2] != 0 || value[12:8] < replay_log.size() ||
      value[12:8] > replay_log.size() + 1) begin
    tb_error($sformatf("BISECT_STATUS %08h in replay %0d of the run", value, replay_log.size()));
  end
  wait_bisect(run_limit(cfg), posted);
  seen = run_model.bisect_result();
  check_bisect_registers(seen);
  check_kept(earlier, log_entry(-1, 0, SRC_APB));
  check_complete_run(0);
  apb.read_ok(REG_LENGTH, value);
  if (value != cfg.length) tb_error($sformatf("LENGTH %0d after a locked write", value));
  apb.read_ok(REG_BISECT_BASE, value);
  if (value != cfg.bisect_base) tb_error($sformatf("BISECT_BASE %0d after a locked write", value));

  // A clear while idle clears the run's results with the session's
  apb.write_ok(REG_CTRL, 32'h4);
  foreach (BISECT_RESULT_REGS[i]) begin
    apb.read_ok(BISECT_RESULT_REGS[i], value);
    if (value != 0) tb_error($sformatf("register %03h reads %08h after a clear", BISECT_RESULT_REGS[i], value));
  end
  apb.read_ok(REG_STATUS, value);
  if (value[1]) tb_error("STATUS.done set after a clear");
  flip_load = -1;
endtask

localparam bit [15:0] BISECT_RESULT_REGS[6] = '{REG_BISECT_STATUS, REG_BISECT_PATTERN, REG_BISECT_SIG0,
                                                REG_BISECT_SIG0 + 4, REG_BISECT_SIG0 + 8,
                                                REG_BISECT_SIG0 + 12};

// ============================================================================
// Resets
// ============================================================================

// rst_ni ends the run and clears its results; tap_reset_i and ijtag_reset_ni
// leave it running. Each is followed by an access in the first cycle after.
task automatic test_bisect_reset();
  amb_session_cfg  session = bisect_cfg(2, 6);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  kept_state_t     earlier;
  longint          request_cycle;
  bit              posted;
  bit [31:0]       value;
  bit              error;
  max_cycles = 8_000_000;
  fail_at_pattern(session, 8, expected);
  ijtag_begin();

  // tap_reset_i in the second replay, then a TDR access
  read_kept(earlier);
  start_bisect(SRC_APB, request_cycle);
  while (run_busy && replay_log.size() < 2) @(negedge clk);
  @(negedge clk);
  tap_reset <= 1'b1;
  wait_cycles(3);
  tap_reset <= 1'b0;
  tdr_read(REG_BISECT, value, error);
  if (value != cfg.bisect_word() || error) tb_error($sformatf("BISECT %08h (error %0b) after tap_reset_i", value, error));

  // ijtag_reset_ni in the third replay, then a client access
  while (run_busy && replay_log.size() < 3 && replay_log.size() < expected.replays) @(negedge clk);
  ijtag_do($sformatf("iReset ijtag\niCall client.read_register 0xd8 0x%08h", cfg.bisect_word()));
  wait_bisect(run_limit(cfg), posted);
  seen = run_model.bisect_result();
  if (seen != expected) tb_error("model run differs from the prediction");
  check_bisect_registers(seen);
  check_kept(earlier, log_entry(-1, 0, SRC_APB));
  check_complete_run(0);

  // rst_ni in a replay, then an APB access in the first cycle after it
  start_bisect(SRC_APB, request_cycle);
  while (run_busy && replay_log.size() < 2) @(negedge clk);
  wait_cycles(rng.below(cfg.length * 3));
  apb.idle_max = 0;
  block_reset(rng.range(1, 4));
  run_busy = 0;
  wait (rst_n);
  apb.read_ok(REG_BISECT_STATUS, value);
  if (value != 0) tb_error($sformatf("BISECT_STATUS %08h in the first access after rst_ni", value));
  apb.read_ok(REG_BISECT_PATTERN, value);
  if (value != 0) tb_error($sformatf("BISECT_PATTERN %08h after rst_ni", value));
  apb.read_ok(REG_BISECT, value);
  if (value != 0) tb_error($sformatf("BISECT %08h after rst_ni", value));
  check_after_reset(cfg);
  if (isolate || test_mode || pwr_req || quiesce_req) tb_error("tile outputs high after rst_ni");

  // The store kept the table: the run works again once the registers are back
  program_registers(apb, cfg);
  apb.write_ok(REG_BISECT, cfg.bisect_word());
  apb.write_ok(REG_BISECT_BASE, 32'(cfg.bisect_base));
  wait_cycles(200);
  run_bisect(SRC_APB, expected, seen);
  flip_load = -1;
endtask

// ============================================================================
// Error log
// ============================================================================

// Refused starts and bisect requests from every port, made while a run is
// in a replay, and the entry count and overflow flag as the log fills
task automatic run_refusals(int unsigned count, output log_list_t entries);
  int unsigned pulses = refused_pulses;
  int unsigned sm_refusals = 0;
  entries.delete();
  while (run_busy && replay_log.size() < 1) @(negedge clk);
  for (int unsigned i = 0; i < count; i++) begin
    if (i == REFUSED_COUNT) begin
      apb.write_ok(REG_CTRL, 32'h9);
      wait_cycles(4);
      entries.push_back('{ERR_START_REFUSED, 0, SRC_APB});
    end else begin
      source_e source = i < REFUSED_COUNT ? REFUSED_SOURCES[i] : SRC_SM;
      refused_request(source, i >= REFUSED_STARTS && i < REFUSED_COUNT);
      entries.push_back('{ERR_START_REFUSED, 0, int'(source)});
      sm_refusals += source == SRC_SM;
    end
    log_expect(ERR_START_REFUSED, 0, source_e'(entries[$].source));
    if (i == ERR_DEPTH - 1 || i == ERR_DEPTH) check_error_log($sformatf("%0d refusals in a run", i + 1));
  end
  if (!run_busy) tb_error("the run ended before the refusals were made");
  if (refused_pulses - pulses != sm_refusals) begin
    tb_error($sformatf("%0d sm_refused_o pulses for %0d refused sm_start_i in a run", refused_pulses - pulses,
                       sm_refusals));
  end
endtask

// The log fills inside one run. Nine refusals leave eight entries and the
// overflow flag and the run ends as predicted. Seven refusals and an abort
// fill the log exactly. A clear in a run has no effect, and a clear once
// idle empties the log and the run results.
task automatic test_bisect_err_log_full();
  amb_session_cfg  session = bisect_cfg(2, 16);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  bisect_outcome_t result;
  kept_state_t     earlier;
  log_list_t       entries;
  longint          request_cycle;
  bit              posted;
  bit [31:0]       value;
  int              low;
  int              high;
  max_cycles = 20_000_000;
  session.divider = 3;
  ijtag_begin();
  fail_at_pattern(session, rng.range(16, 31), expected);
  clear_results();
  log_forget();
  check_error_log("after a clear");

  // Nine refusals and a clear in a run that goes on to find the pattern
  read_kept(earlier);
  start_bisect(SRC_APB, request_cycle);
  run_refusals(ERR_DEPTH + 1, entries);
  apb.write_ok(REG_CTRL, 32'h4);
  check_error_log("after a clear in the run");
  wait_bisect(run_limit(cfg), posted);
  seen = run_model.bisect_result();
  if (seen != expected) tb_error("model run differs from the prediction");
  check_bisect_registers(seen);
  check_kept(earlier, entries);
  check_complete_run();
  check_error_log("after the run");

  // A clear while idle empties the log and the run results
  apb.write_ok(REG_CTRL, 32'h4);
  log_forget();
  check_error_log("after a clear while idle");
  foreach (BISECT_RESULT_REGS[i]) begin
    apb.read_ok(BISECT_RESULT_REGS[i], value);
    if (value != 0) tb_error($sformatf("register %03h %08h after a clear", BISECT_RESULT_REGS[i], value));
  end

  // Seven refusals and the abort of a run from the TDR fill the log exactly
  read_kept(earlier, 0);
  start_bisect(SRC_TDR, request_cycle);
  run_refusals(REFUSED_COUNT, entries);
  abort_replays(low, high);
  abort_session(SRC_SM, request_cycle);
  begin
    int later_low;
    int later_high;
    abort_replays(later_low, later_high);
    if (later_high > high) high = later_high;
  end
  wait_bisect(400, posted);
  run_model.bisect_stop(BISECT_ABORTED);
  apb.read_ok(REG_BISECT_STATUS, value);
  result.cause     = BISECT_ABORTED;
  result.replays   = int'(value[12:8]) >= low && int'(value[12:8]) <= high ? int'(value[12:8]) : low;
  result.pattern   = -1;
  result.signature = '0;
  check_bisect_registers(result);
  entries.push_back('{ERR_ABORT, SRC_SM, SRC_TDR});
  log_expect(ERR_ABORT, SRC_SM, SRC_TDR);
  check_kept(earlier, entries, 0);
  check_error_log("seven refusals and an abort in a run");
  checkers.quiet_from = -1;

  // A full run on the full log adds nothing
  run_bisect(SRC_APB, expected, seen);
  check_error_log("after a run on a full log");
  flip_load = -1;
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_bisect_test(string name);
  case (name)
    "bisect_found":   test_bisect_found();
    "bisect_table":   test_bisect_table();
    "bisect_config":  test_bisect_config();
    "bisect_ends":    test_bisect_ends();
    "bisect_reseed":  test_bisect_reseed();
    "bisect_hold":    test_bisect_hold();
    "bisect_modes":   test_bisect_modes();
    "bisect_tp":      test_bisect_tp();
    "bisect_abort":   test_bisect_abort();
    "bisect_grant":   test_bisect_grant();
    "bisect_sources": test_bisect_sources();
    "bisect_locked":  test_bisect_locked();
    "bisect_reset":   test_bisect_reset();
    "bisect_err_log_full": test_bisect_err_log_full();
    default:          tb_error($sformatf("unknown test %s", name));
  endcase
endtask
