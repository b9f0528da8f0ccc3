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
  kept_state_t     earlier;
  int              low;
  int              high;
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
  check_aborted_run(earlier, source, request_cycle, low, high);
endtask

// A run ended by an abort of the given source and request cycle, with
// BISECT_STATUS replays from low to high, reaching idle within the bound
task automatic check_aborted_run(kept_state_t earlier, source_e source, longint request_cycle, int low,
                                 int high);
  bit              posted;
  bisect_outcome_t result;
  bit [31:0]       value;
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
// paused by a withdrawn grant, so the entry names the load of the last tick
// before the pause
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
  check_kept(earlier, log_entry(ERR_WATCHDOG, sb_load, SRC_APB), 0);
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
  longint          request_cycle;
  read_kept(earlier);
  start_bisect(SRC_APB, request_cycle);
  while (run_busy && !tile_reset_req) @(negedge clk);
  abort_session(SRC_SM, request_cycle);
  checkers.quiet_from = -1;
  check_ignored_abort_run(expected, earlier, 0);
endtask

// A run started from APB that ended as predicted after an abort it
// ignored, with nothing logged
task automatic check_ignored_abort_run(bisect_outcome_t expected, kept_state_t earlier, bit timed);
  bisect_outcome_t seen;
  bit              posted;
  wait_bisect(run_limit(cfg), posted);
  seen = run_model.bisect_result();
  if (seen != expected) tb_error("model run differs from the prediction");
  check_bisect_registers(seen);
  check_kept(earlier, log_entry(-1, 0, SRC_APB));
  check_complete_run(timed);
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
  check_kept(earlier, log_entry(ERR_GRANT_TIMEOUT, grant_load(), SRC_APB), 0);
  wait (!pmu.withdrawn);
  wait_cycles(500);
  flip_load = -1;
endtask

// ============================================================================
// Timeouts in a run
// ============================================================================

task automatic set_timeouts(int unsigned power, int unsigned quiesce, int unsigned reset);
  cfg.pwr_timeout     = power;
  cfg.quiesce_timeout = quiesce;
  cfg.reset_timeout   = reset;
  apb.write_ok(REG_TIMEOUT0, {16'(quiesce), 16'(power)});
  apb.write_ok(REG_TIMEOUT1, 32'(reset));
endtask

function automatic bisect_outcome_t ended_outcome(bisect_cause_e cause, int replays);
  bisect_outcome_t outcome;
  outcome.cause     = cause;
  outcome.replays   = replays;
  outcome.pattern   = -1;
  outcome.signature = '0;
  return outcome;
endfunction

// A run that ends in the handshakes of step 3: cause timeout, no replay,
// nothing isolated, one entry for the wait that ran out
task automatic handshake_timeout_run(source_e source, err_code_e code);
  kept_state_t earlier;
  longint      request_cycle;
  bit          posted;
  read_kept(earlier, 0);
  start_bisect(source, request_cycle);
  wait_bisect(4000, posted);
  run_model.bisect_stop(BISECT_TIMEOUT);
  if (bench.tile.isolations != 0 || isolate || test_mode) tb_error($sformatf("isolation in a run ended by code %02h", code));
  if (code != ERR_QUIESCE_TIMEOUT && bench.tile.quiesce_requests != 0) begin
    tb_error($sformatf("quiesce_req_o rose in a run ended by code %02h", code));
  end
  if (code == ERR_HANDSHAKE_BUSY && pmu.requests != 0) tb_error("pwr_req_o rose with the handshakes busy");
  check_bisect_registers(ended_outcome(BISECT_TIMEOUT, 0));
  check_kept(earlier, log_entry(code, 0, source), 0);
  case (code)
    ERR_PWR_TIMEOUT:     coverage.sample_meeting(coverage.RUN_PWR_TIMEOUT);
    ERR_QUIESCE_TIMEOUT: coverage.sample_meeting(coverage.RUN_QUIESCE_TIMEOUT);
    ERR_HANDSHAKE_BUSY:  coverage.sample_meeting(coverage.RUN_HANDSHAKE_BUSY);
    default:             coverage.sample_meeting(coverage.RUN_WATCHDOG_EARLY);
  endcase
endtask

// Power and quiesce timeouts, a busy handshake and the watchdog at the start
// of a run, a grant withdrawn between two replays past the power timeout,
// and a tile reset withheld after the last replay, each with its entry
task automatic test_bisect_timeouts();
  amb_session_cfg  session = bisect_cfg(3, 6);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  kept_state_t     earlier;
  longint          request_cycle;
  longint          other_cycle;
  bit              posted;
  bit [31:0]       value;
  bit [31:0]       bisect_status;
  int unsigned     pulses;
  int unsigned     rises;
  sm_outputs_t     sm_before;
  log_list_t       entries;
  max_cycles = 6_000_000;
  fail_at_pattern(session, rng.range(6, 11), expected);
  ijtag_begin();

  // Grant never given, then a request that finds the power handshake busy
  set_timeouts(4, 4, cfg.reset_timeout);
  pmu.hold_off = 1;
  handshake_timeout_run(SRC_APB, ERR_PWR_TIMEOUT);
  wait_cycles(20);
  if (!pwr_req) tb_error("pwr_req_o withdrawn before its grant");
  handshake_timeout_run(SRC_TDR, ERR_HANDSHAKE_BUSY);
  pmu.hold_off = 0;
  wait_cycles(100);
  if (pwr_req || pwr_grant) tb_error("power handshake still open after the grant came");

  // Watchdog while the grant is awaited, with the power timeout off
  set_timeouts(0, 4, cfg.reset_timeout);
  cfg.watchdog = 1;
  apb.write_ok(REG_WATCHDOG, 1);
  pmu.hold_off = 1;
  handshake_timeout_run(SRC_APB, ERR_WATCHDOG);
  pmu.hold_off = 0;
  wait_cycles(100);
  if (pwr_req || pwr_grant) tb_error("power handshake still open after the grant came");
  cfg.watchdog = 0;
  apb.write_ok(REG_WATCHDOG, 0);
  set_timeouts(4, 4, cfg.reset_timeout);

  // Quiesce acknowledge withheld
  bench.tile.withhold_quiesce = 1;
  handshake_timeout_run(SRC_IJTAG, ERR_QUIESCE_TIMEOUT);
  wait_cycles(20);
  if (!quiesce_req) tb_error("quiesce_req_o withdrawn before its acknowledge");
  bench.tile.withhold_quiesce = 0;
  wait_cycles(100);
  if (quiesce_req || quiesce_ack || pwr_req) tb_error("handshakes still open after the acknowledge came");
  set_timeouts(16'h0100, 16'h0100, cfg.reset_timeout);

  // Grant taken away right after the last tick of replay 1. The pause comes
  // at the check before load 0 of replay 2, after its seed load has begun.
  set_timeouts(3, 16'h0100, cfg.reset_timeout);
  read_kept(earlier, 0);
  start_bisect(SRC_APB, request_cycle);
  while (run_busy && checkers.replays_ended < 1) @(negedge clk);
  checkers.window_checks = 0;
  fork
    pmu.withdraw(600);
  join_none
  wait_bisect(run_limit(cfg), posted);
  run_model.bisect_stop(BISECT_TIMEOUT);
  if (replay_log.size() != 1) tb_error($sformatf("%0d replays ticked, the grant was withdrawn after replay 1",
                                                 replay_log.size()));
  check_bisect_registers(ended_outcome(BISECT_TIMEOUT, 2));
  check_kept(earlier, log_entry(ERR_GRANT_TIMEOUT, grant_load(), SRC_APB), 0);
  coverage.sample_meeting(coverage.RUN_GRANT_BEFORE_LOAD_0);
  wait (!pmu.withdrawn);
  wait_cycles(200);
  set_timeouts(16'h0100, 16'h0100, cfg.reset_timeout);

  // Tile reset withheld after the last replay: the result is posted at once
  // and the sequencer halts with the tile isolated
  set_timeouts(16'h0100, 16'h0100, 8);
  bench.tile.withhold_reset = 1;
  read_kept(earlier);
  sm_before = sm_outputs;
  rises     = done_rises;
  start_bisect(SRC_TDR, request_cycle);
  wait_bisect(run_limit(cfg), posted);
  seen = run_model.bisect_result();
  if (seen != expected) tb_error("model run differs from the prediction");
  check_bisect_registers(ended_outcome(BISECT_TIMEOUT, expected.replays));
  apb.read_ok(REG_STATUS, value);
  if (!value[0] || !value[6] || value[16:12] != 14) begin
    tb_error($sformatf("STATUS %08h after the tile-reset timeout of a run", value));
  end
  if (!isolate || !tile_reset_req || !quiesce_req || !pwr_req || test_mode) begin
    tb_error($sformatf("in the halt isolate_o %0b tile_reset_req_o %0b quiesce_req_o %0b pwr_req_o %0b test_mode_o %0b",
                       isolate, tile_reset_req, quiesce_req, pwr_req, test_mode));
  end
  expect_logged(ERR_RESET_TIMEOUT, 0, SRC_TDR);
  coverage.sample_meeting(coverage.RUN_RESET_HALT);

  // Requests while halted are refused
  pulses = refused_pulses;
  request_bisect(SRC_APB, other_cycle);
  sm_pulse_start(other_cycle);
  wait_cycles(4);
  if (refused_pulses - pulses != 1) tb_error($sformatf("%0d sm_refused_o pulses for an sm_start_i while halted",
                                                       refused_pulses - pulses));
  apb.read_ok(REG_BISECT_STATUS, bisect_status);
  check_bisect_registers(ended_outcome(BISECT_TIMEOUT, expected.replays));
  apb.read_ok(REG_STATUS, value);
  if (!value[6]) tb_error($sformatf("STATUS %08h, halt left after refused requests", value));
  apb.write_ok(REG_IRQ_STATUS, 32'h18);

  // A clear restarts the wait and clears no result, and the acknowledge
  // then releases the tile without a second posting
  apb.write_ok(REG_CTRL, 32'h4);
  apb.read_ok(REG_STATUS, value);
  if (value[16:12] != 13) tb_error($sformatf("STATUS %08h after a clear in the halt, RESET_WAIT expected", value));
  bench.tile.withhold_reset = 0;
  while (isolate && cycle < request_cycle + run_limit(cfg)) begin
    if (sm_busy || sm_outputs != sm_before) tb_error("safety-manager outputs changed in the halt of a run");
    @(negedge clk);
  end
  wait_cycles(40);
  if (sm_outputs != sm_before || done_rises != rises) tb_error("safety-manager outputs changed by the run");
  apb.read_ok(REG_BISECT_STATUS, value);
  if (value != bisect_status) tb_error($sformatf("BISECT_STATUS %08h after the halt, %08h in it", value,
                                                 bisect_status));
  entries = log_entry(ERR_RESET_TIMEOUT, 0, SRC_TDR);
  entries.push_back('{ERR_START_REFUSED, 0, SRC_APB});
  entries.push_back('{ERR_START_REFUSED, 0, SRC_SM});
  check_kept(earlier, entries, 1, 0);
  check_complete_run();
  set_timeouts(16'h0100, 16'h0100, 16'h0100);

  run_bisect(SRC_APB, expected, seen);
  flip_load = -1;
endtask

// ============================================================================
// Watchdog inside a replay
// ============================================================================

// Nominal cycles from the first tick of load 0 to the first tick of a load
function automatic longint load_start(int unsigned load);
  longint total = 0;
  for (int unsigned p = 0; p < load; p++) total += cfg.scan_cycles(cfg.split_loads() && p == 0) + cfg.window() + 2;
  return total;
endfunction

function automatic longint tick_span(int unsigned load);
  return longint'(load_ticks(load) - 1) * cfg.shift_period();
endfunction

// The watchdog acts somewhere in cycles lo to hi. Replay r is paused on a
// withdrawn grant before its load 2 for as long as moves that window into
// the ticks of a later load, with room to spare. Returns the load aimed at,
// -1 when no pause can do it.
task automatic pause_for_expiry(int replay, longint lo, longint hi, output int target);
  longint      middle = (lo + hi) / 2;
  longint      delay = -1;
  longint      resume;
  int unsigned last;
  target = -1;
  while (run_busy && (replay_log.size() < replay || sb_load < 1 || sb_index < int'(cfg.length / 2))) begin
    @(negedge clk);
  end
  if (!run_busy) return;
  last = cfg.bisect_interval * cfg.interval_length + replay_log[replay-1].prefix;
  for (int p = int'(last); p >= 2 && target < 0; p--) begin
    longint shift = middle - (replay_log[replay-1].first_tick + load_start(p) + tick_span(p) / 2);
    if (shift >= 16 && tick_span(p) >= hi - lo + 24) begin
      target = p;
      delay  = shift;
    end
  end
  if (target < 0) return;

  // The grant returns one cycle after the withdrawal ends, is seen two
  // cycles later, and load 2 starts about two cycles after that
  resume = replay_log[replay-1].first_tick + load_start(2) + delay - 4;
  pmu.latency_min = 1;
  pmu.latency_max = 1;
  fork
    pmu.withdraw(int'(resume - cycle - 3));
  join_none
endtask

// Load whose ticks hold every cycle lo to hi, from the first tick of load 2
// after the pause and the nominal load timing, -1 when none does
function automatic int load_holding(int replay, longint lo, longint hi);
  int unsigned last = cfg.bisect_interval * cfg.interval_length + replay_log[replay-1].prefix;
  for (int unsigned p = 2; p <= last; p++) begin
    longint first = load_first_tick[2] + load_start(p) - load_start(2);
    if (first <= lo && hi <= first + tick_span(p)) return int'(p);
  end
  return -1;
endfunction

// Watchdog expiry in cycles lo to hi inside replay r of the run just
// requested: enables low from the cycle after it, idle within 64 cycles,
// cause timeout with r replays, and the load number in the log entry
task automatic expiry_in_replay(int replay, longint lo, longint hi, source_e source, kept_state_t earlier);
  int     target;
  int     load;
  bit     posted;
  pause_for_expiry(replay, lo, hi, target);
  if (target < 0) begin
    tb_error($sformatf("no pause puts the watchdog at cycles %0d to %0d inside a load of replay %0d", lo, hi,
                       replay));
    wait_bisect(run_limit(cfg) + 4 * cfg.watchdog * WATCHDOG_UNIT, posted);
    return;
  end
  while (run_busy && !(replay_log.size() == replay && load_first_tick.exists(2))) @(negedge clk);
  checkers.window_checks = 0;
  checkers.quiet_from    = hi + 1;
  load = run_busy ? load_holding(replay, lo, hi) : -1;
  if (load < 0) tb_error($sformatf("watchdog at cycles %0d to %0d is not inside the ticks of one load of replay %0d",
                                   lo, hi, replay));
  wait_bisect(run_limit(cfg) + 4 * cfg.watchdog * WATCHDOG_UNIT, posted);
  run_model.bisect_stop(BISECT_TIMEOUT);
  pmu.latency_min = 1;
  pmu.latency_max = 8;
  tb_note($sformatf("watchdog in cycles %0d to %0d, load %0d of replay %0d (aimed at %0d), last tick %0d, posted %0d",
                    lo, hi, load, replay, target, last_tick_cycle, run_post_cycle));
  if (last_tick_cycle < lo - cfg.shift_period() || last_tick_cycle > hi + 1) begin
    tb_error($sformatf("last tick in cycle %0d, the watchdog acts in cycles %0d to %0d", last_tick_cycle, lo, hi));
  end
  if (run_post_cycle - hi > 64) tb_error($sformatf("idle %0d cycles after the watchdog", run_post_cycle - hi));
  if (|capture_en || |chain_shift_en || scan_en) tb_error("enables high after the watchdog ended the run");
  check_bisect_registers(ended_outcome(BISECT_TIMEOUT, replay));
  check_kept(earlier, log_entry(ERR_WATCHDOG, load, source), 0);
  coverage.sample_meeting(coverage.RUN_WATCHDOG_IN_REPLAY);
  checkers.quiet_from = -1;
endtask

// The watchdog acts in the ticks of replay 1, counted from the request, and
// of replay 2, counted from its ISOLATE cycle somewhere in the gap
task automatic test_bisect_watchdog_replay();
  amb_session_cfg  session = bisect_cfg(2, 4);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  kept_state_t     earlier;
  longint          request_cycle;
  int unsigned     units;
  max_cycles = 4_000_000;
  session.length  = MAX_LEN < 48 ? MAX_LEN : 48;
  session.divider = 2;
  place_or_fail(session);
  fail_at_pattern(session, rng.range(4, 7), expected);
  run_bisect(SRC_APB, expected, seen);
  if (expected.replays < 2) tb_error($sformatf("model predicts %0d replays", expected.replays));
  bench.tile.reset_latency_min = 1;
  bench.tile.reset_latency_max = 12;
  cfg.pwr_timeout = 0;
  apb.write_ok(REG_TIMEOUT0, {16'(cfg.quiesce_timeout), 16'(cfg.pwr_timeout)});

  // Replay 1, one or more units after the request
  units = int'((400 + load_start(2)) / WATCHDOG_UNIT) + 1;
  cfg.watchdog = units;
  apb.write_ok(REG_WATCHDOG, units);
  read_kept(earlier, 0);
  start_bisect(SRC_APB, request_cycle);
  expiry_in_replay(1, watchdog_cycle(request_cycle + 1, units), watchdog_cycle(request_cycle + 1, units),
                   SRC_APB, earlier);

  // Replay 2, with a watchdog that replay 1 and its gap do not reach
  units = int'((400 + replay_cycles(cfg.bisect_interval * cfg.interval_length + cfg.interval_length) +
                REPLAY_GAP) / WATCHDOG_UNIT) + 1;
  cfg.watchdog = units;
  apb.write_ok(REG_WATCHDOG, units);
  read_kept(earlier, 0);
  start_bisect(SRC_TDR, request_cycle);
  while (run_busy && replay_log.size() < 2) @(negedge clk);
  if (replay_log.size() < 2) tb_error("run ended before replay 2");
  else expiry_in_replay(2, watchdog_cycle(replay_log[0].last_tick + 1, units),
                        watchdog_cycle(replay_log[0].last_tick + REPLAY_GAP, units), SRC_TDR, earlier);

  cfg.watchdog    = 0;
  cfg.pwr_timeout = 16'h0100;
  apb.write_ok(REG_WATCHDOG, 0);
  apb.write_ok(REG_TIMEOUT0, {16'(cfg.quiesce_timeout), 16'(cfg.pwr_timeout)});
  wait_cycles(200);
  run_bisect(SRC_APB, expected, seen);
  flip_load = -1;
endtask

// ============================================================================
// Watchdog in the gap between two replays
// ============================================================================

// Cycles of the run that the ports show: the rise of isolate_o, and the
// fall of the test-point enables with test_mode_o still high, which comes
// a fixed number of cycles after the watchdog acts
longint gap_isolate_rise;
longint gap_enables_fall;

task automatic watch_gap_run();
  bit enables_seen = 0;
  bit isolate_q    = 0;
  gap_isolate_rise = -1;
  gap_enables_fall = -1;
  while (run_busy) begin
    @(negedge clk);
    if (isolate && !isolate_q && gap_isolate_rise < 0) gap_isolate_rise = cycle;
    isolate_q = isolate;
    if (!test_mode || gap_enables_fall >= 0) continue;
    if (|tp_ctrl_en || |tp_obs_en) enables_seen = 1;
    else if (enables_seen) gap_enables_fall = cycle;
  end
endtask

// Grant withdrawn at the last tick of replay 1, so that replay 2 pauses
// before its load 0, or else at the first tick of load 1 of replay 2, so
// that it pauses before its load 2
task automatic pause_second_replay(bit before_load_0, int unsigned cycles);
  if (before_load_0) while (run_busy && !(sb_load_ended && sb_load == noise_last)) @(negedge clk);
  else while (run_busy && !(replay_log.size() >= 2 && sb_load >= 1)) @(negedge clk);
  if (run_busy) pmu.withdraw(cycles);
endtask

// What one run with the watchdog showed
typedef struct {
  longint acted;       // act cycle counted from the request
  longint first_tick;  // first tick of replay 1
  longint fall;        // test-point enables low
  longint posted;
  int     ticked;      // replays that ticked
  int     replays;     // BISECT_STATUS replays
} gap_run_t;

// Run requested from APB with the grant latency given and the watchdog of
// the registers. Replay 2 is paused before load 2 (or load 0) for longer
// than a restarted watchdog needs. The error bit is cleared first, and the
// log is emptied by a clear and the failing session run again whenever
// it is full, so that the entry of every run is stored.
task automatic gap_run(int unsigned latency, bit before_load_0, output gap_run_t seen, output kept_state_t earlier);
  longint      request_cycle;
  bit          posted;
  bit [31:0]   value;
  apb.read_ok(REG_ERR_STATUS, value);
  if (value[3:0] == ERR_DEPTH) begin
    int unsigned units = cfg.watchdog;
    apb.write_ok(REG_CTRL, 32'h4);
    cfg.watchdog = 0;
    apb.write_ok(REG_WATCHDOG, 0);
    run_prepared_measured(SRC_APB);
    if (run_model.fail_interval() != int'(cfg.bisect_interval)) tb_error("failing session fails elsewhere");
    cfg.watchdog = units;
    apb.write_ok(REG_WATCHDOG, units);
  end
  apb.write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_ERROR));
  pmu.latency_min = latency;
  pmu.latency_max = latency;
  read_kept(earlier, 0);
  start_bisect(SRC_APB, request_cycle);
  seen.acted = watchdog_cycle(request_cycle + 1, cfg.watchdog);
  checkers.window_checks = 0;
  fork
    watch_gap_run();
    pause_second_replay(before_load_0, cfg.watchdog * WATCHDOG_UNIT + 1000);
  join_none
  wait_bisect(run_limit(cfg) + 2 * cfg.watchdog * WATCHDOG_UNIT, posted);
  run_model.bisect_stop(BISECT_TIMEOUT);
  seen.first_tick = replay_log.size() > 0 ? replay_log[0].first_tick : -1;
  seen.fall       = gap_enables_fall;
  seen.posted     = run_post_cycle;
  seen.ticked     = replay_log.size();
  apb.read_ok(REG_BISECT_STATUS, value);
  seen.replays = int'(value[12:8]);
  pmu.latency_min = 1;
  pmu.latency_max = 1;
endtask

// Checks every run ended by the watchdog shares: registers, the one log
// entry with its detail, the error and bisect interrupt bits, the
// safety-manager outputs, the sequencer idle and every handshake closed
task automatic check_gap_run(kept_state_t earlier, gap_run_t seen, longint acted, int ticked, int replays,
                             int detail, string what);
  bit [31:0] value;
  if (seen.posted - acted > 64) tb_error($sformatf("%s: posted %0d cycles after the watchdog", what,
                                                   seen.posted - acted));
  if (last_tick_cycle > acted + 1) tb_error($sformatf("%s: tick in cycle %0d, the watchdog acted in %0d", what,
                                                      last_tick_cycle, acted));
  if (seen.ticked != ticked) tb_error($sformatf("%s: %0d replays ticked, %0d expected", what, seen.ticked, ticked));
  check_bisect_registers(ended_outcome(BISECT_TIMEOUT, replays));
  check_kept(earlier, log_entry(ERR_WATCHDOG, detail, SRC_APB), 0);
  apb.read_ok(REG_IRQ_STATUS, value);
  if (!value[IRQ_ERROR] || !value[IRQ_BISECT]) tb_error($sformatf("%s: IRQ_STATUS %02h", what, value));
  apb.read_ok(REG_STATUS, value);
  if (value[0] || value[6] || value[16:12] != 0) tb_error($sformatf("%s: STATUS %08h, idle expected", what,
                                                                   value));
  if (sm_outputs != sm_held) tb_error($sformatf("%s: safety-manager outputs %0h, %0h before", what, sm_outputs,
                                                sm_held));
  wait (!pmu.withdrawn);
  wait (!pwr_grant && !quiesce_ack && !tile_reset_ack);
  wait_cycles(20);
  if (isolate || test_mode || tile_reset_req || quiesce_req || pwr_req || scan_en || |chain_shift_en ||
      |capture_en) begin
    tb_error($sformatf("%s: tile outputs still asserted after the run", what));
  end
endtask

// A failing session and a run of at least two replays at d = 1 with the
// test-point enables on. The watchdog counts from the request, and the
// grant latency moves the run so that it acts from four cycles before the
// last tick of replay 1 to four cycles after the ISOLATE cycle of replay
// 2. The ISOLATE cycle is found from one run in which the watchdog has
// restarted there. Before that cycle the entry names load E of replay 1
// and one replay has begun. After it, the restarted watchdog acts in a
// pause of replay 2 and names the load of the last tick before the pause,
// with two replays begun. A last run pauses replay 2 before its load 0,
// where the entry names load 0.
task automatic test_bisect_watchdog_gap();
  amb_session_cfg  session = bisect_cfg(2, 4);
  bisect_outcome_t expected;
  bisect_outcome_t seen_run;
  kept_state_t     earlier;
  gap_run_t        seen;
  longint          request_cycle;
  longint          to_first;
  longint          replay_length;
  longint          to_last;
  longint          expiry;
  longint          isolate_offset;
  longint          drop_lag;
  longint          acted;
  longint          replay_start;
  bit              posted;
  int              last_load;
  int              low;
  int              high;
  int unsigned     base_latency = 4;
  int unsigned     units;
  int              restarts = 0;
  max_cycles = 8_000_000;
  session.tp_phases  = 1;
  session.tp_ctrl[0] = (rng.next() | 64'd1) & (TP_CTRL == 64 ? '1 : (64'd1 << TP_CTRL) - 1);
  session.tp_obs[0]  = (rng.next() | 64'd1) & (TP_OBS == 64 ? '1 : (64'd1 << TP_OBS) - 1);
  place_or_fail(session);
  bench.tile.quiesce_latency_min = 4;
  bench.tile.quiesce_latency_max = 4;
  bench.tile.reset_latency_min   = 4;
  bench.tile.reset_latency_max   = 4;
  fail_at_pattern(session, rng.range(4, 7), expected);
  if (expected.replays < 2) tb_error($sformatf("model predicts %0d replays", expected.replays));
  last_load = int'(cfg.bisect_interval * cfg.interval_length + cfg.interval_length);
  set_timeouts(0, cfg.quiesce_timeout, cfg.reset_timeout);

  // Reference run without the watchdog
  pmu.latency_min = base_latency;
  pmu.latency_max = base_latency;
  read_kept(earlier, 0);
  start_bisect(SRC_APB, request_cycle);
  wait_bisect(run_limit(cfg), posted);
  seen_run = run_model.bisect_result();
  if (seen_run != expected) tb_error("model run differs from the prediction");
  check_bisect_registers(seen_run);
  check_kept(earlier, log_entry(-1, 0, SRC_APB), 0);
  check_complete_run();
  to_first      = replay_log[0].first_tick - (request_cycle + 1);
  replay_length = replay_log[0].last_tick - replay_log[0].first_tick;
  to_last       = to_first + replay_length;
  wait (!pwr_grant && !quiesce_ack && !tile_reset_ack);
  wait_cycles(20);

  // Watchdog past the last tick of replay 1 by more than the gap at the
  // base latency, so that no latency below has to be negative
  units = int'((to_last + REPLAY_GAP + 16) / WATCHDOG_UNIT) + 1;
  cfg.watchdog = units;
  apb.write_ok(REG_WATCHDOG, units);
  expiry = watchdog_cycle(0, units);
  tb_note($sformatf("request to first tick %0d cycles, replay 1 %0d cycles, watchdog %0d units acting %0d cycles after the request",
                    to_first, replay_length, units, expiry));

  // The enables fall a fixed lag after the watchdog acts inside replay 1
  gap_run(base_latency + int'(expiry - to_last) + 4, 0, seen, earlier);
  drop_lag = seen.fall - seen.acted;
  tb_note($sformatf("watchdog acting in cycle %0d, test-point enables low from cycle %0d", seen.acted, seen.fall));
  if (drop_lag < 1 || drop_lag > 2) begin
    tb_error($sformatf("test-point enables low %0d cycles after the watchdog acted, 1 or 2 expected", drop_lag));
    drop_lag = 2;
  end
  check_gap_run(earlier, seen, seen.acted, 1, 1, last_load, "watchdog 4 cycles before the last tick of replay 1");

  // ISOLATE cycle of replay 2 from a restarted watchdog, run past the gap
  gap_run(base_latency + int'(expiry - to_last) - REPLAY_GAP - 8, 0, seen, earlier);
  acted          = seen.fall - drop_lag;
  isolate_offset = acted - expiry - (seen.first_tick + replay_length);
  tb_note($sformatf("isolate_o rose %0d cycles before the first tick of replay 1; the watchdog restarted in the ISOLATE cycle of replay 2, %0d cycles after the last tick of replay 1",
                    seen.first_tick - gap_isolate_rise, isolate_offset));
  if (isolate_offset < 1 || isolate_offset >= REPLAY_GAP) begin
    tb_error($sformatf("watchdog restarted %0d cycles after the last tick of replay 1, inside the gap of %0d expected",
                       isolate_offset, REPLAY_GAP));
    isolate_offset = REPLAY_GAP / 2;
  end
  watchdog_loads(acted, acted, low, high);
  check_gap_run(earlier, seen, acted, 2, 2, low, "watchdog restarted in replay 2");
  if (low != 1) tb_error($sformatf("watchdog named load %0d in the pause before load 2", low));

  // Sweep over the gap. In the ISOLATE cycle itself the count from the
  // request still acts, and replay 2 is in progress with no tick, so the
  // entry names load 0 and two replays have begun.
  for (longint delta = -4; delta <= isolate_offset + 4; delta++) begin
    string  what = $sformatf("watchdog %0d cycles after the last tick of replay 1", delta);
    longint last_tick;
    longint isolate_cycle;
    gap_run(base_latency + int'(expiry - to_last - delta), 0, seen, earlier);
    last_tick     = seen.first_tick + replay_length;
    isolate_cycle = last_tick + isolate_offset;
    if (seen.first_tick < 0 || seen.acted - last_tick != delta) begin
      tb_error($sformatf("%s: the run moved, first tick %0d, watchdog %0d", what, seen.first_tick, seen.acted));
      continue;
    end
    if (seen.acted <= isolate_cycle) begin
      int replays = seen.acted < isolate_cycle ? 1 : 2;
      if (seen.fall != seen.acted + drop_lag) begin
        tb_error($sformatf("%s, the ISOLATE cycle %0d: test-point enables low from cycle %0d, %0d expected", what,
                           isolate_cycle, seen.fall, seen.acted + drop_lag));
      end
      watchdog_loads(seen.acted, seen.acted, low, high, isolate_cycle);
      if (low != (seen.acted < isolate_cycle ? last_load : 0)) begin
        tb_error($sformatf("%s: scoreboard names load %0d, load E is %0d", what, low, last_load));
      end
      check_gap_run(earlier, seen, seen.acted, 1, replays, low, what);
    end else begin
      acted = isolate_cycle + expiry;
      restarts++;
      if (seen.fall != acted + drop_lag) begin
        tb_error($sformatf("%s, after the ISOLATE cycle %0d: test-point enables low from cycle %0d, the restarted watchdog gives %0d",
                           what, isolate_cycle, seen.fall, acted + drop_lag));
      end
      watchdog_loads(acted, acted, low, high);
      check_gap_run(earlier, seen, acted, 2, 2, low, what);
    end
    tb_note($sformatf("%s: acted in cycle %0d, enables low from %0d, %0d replays begun", what, seen.acted, seen.fall,
                      seen.replays));
  end
  if (restarts != 4) tb_error($sformatf("%0d runs restarted the watchdog, 4 expected", restarts));

  // Restarted watchdog in a pause before load 0 of replay 2 names load 0
  gap_run(base_latency + int'(expiry - to_last) - isolate_offset - 8, 1, seen, earlier);
  acted        = seen.fall - drop_lag;
  replay_start = acted - expiry;
  tb_note($sformatf("pause before load 0: watchdog acted in cycle %0d, restarted in cycle %0d, %0d after the last tick of replay 1",
                    acted, replay_start, replay_start - (seen.first_tick + replay_length)));
  if (replay_start - (seen.first_tick + replay_length) != isolate_offset) begin
    tb_error($sformatf("restart %0d cycles after the last tick of replay 1 with the grant withdrawn, %0d without",
                       replay_start - (seen.first_tick + replay_length), isolate_offset));
  end
  watchdog_loads(acted, acted, low, high, replay_start);
  if (low != 0) tb_error($sformatf("scoreboard names load %0d for a watchdog before the first tick of replay 2", low));
  check_gap_run(earlier, seen, acted, 1, 2, 0, "watchdog in the pause before load 0 of replay 2");

  // The run and a session pass afterwards
  cfg.watchdog = 0;
  apb.write_ok(REG_WATCHDOG, 0);
  set_timeouts(16'h0100, cfg.quiesce_timeout, cfg.reset_timeout);
  pmu.latency_min = 1;
  pmu.latency_max = 8;
  run_bisect(SRC_APB, expected, seen_run);
  flip_load = -1;
  run_prepared(SRC_APB);
endtask

// ============================================================================
// Aborts at the posting of a run
// ============================================================================

// Cycles from the call at a falling edge to the last cycle of an APB write,
// with no idle cycles before it
task automatic apb_write_lag(output int unsigned lag);
  longint call_cycle;
  apb.idle_max = 0;
  @(negedge clk);
  call_cycle = cycle;
  apb.write_ok(REG_IRQ_ENABLE, 32'h10);
  lag = int'(apb.last_cycle - call_cycle);
endtask

// Abort from the safety manager or APB that acts in a given cycle
task automatic abort_acting_in(source_e source, longint acting, int unsigned lag);
  if (source == SRC_SM) begin
    while (cycle < acting - 1) @(negedge clk);
    sm_abort <= 1'b1;
    wait_cycles(2);
    sm_abort <= 1'b0;
  end else begin
    while (cycle < acting - 1 - longint'(lag)) @(negedge clk);
    apb.write_ok(REG_CTRL, 32'h2);
    if (apb.last_cycle != acting - 1) tb_error($sformatf("abort write ended in cycle %0d, aimed at %0d",
                                                         apb.last_cycle, acting - 1));
  end
endtask

// Run with nothing meeting its end, for the cycles from the request to the
// posting cycle Q, in which irq_o rises three cycles later
task automatic reference_posting(bisect_outcome_t expected, output longint post_offset);
  kept_state_t     earlier;
  bisect_outcome_t seen;
  longint          request_cycle;
  bit              posted;
  read_kept(earlier, 0);
  start_bisect(SRC_APB, request_cycle);
  wait_bisect(run_limit(cfg), posted);
  seen = run_model.bisect_result();
  if (seen != expected) tb_error("model run differs from the prediction");
  check_bisect_registers(seen);
  check_kept(earlier, log_entry(-1, 0, SRC_APB), 0);
  check_complete_run();
  post_offset = irq_rise_cycle - 3 - request_cycle;
  wait (!pwr_grant);
  wait_cycles(20);
endtask

// Run with an abort or the watchdog acting at offset delta from the posting
// cycle Q, which the reference gives from the request. The result stands
// and nothing is logged.
task automatic run_posting_meet(bisect_outcome_t expected, longint post_offset, int delta, source_e source,
                                int unsigned lag, bit watchdog);
  kept_state_t     earlier;
  bisect_outcome_t seen;
  longint          request_cycle;
  bit              posted;
  read_kept(earlier, 0);
  start_bisect(SRC_APB, request_cycle);
  if (!watchdog) abort_acting_in(source, request_cycle + post_offset + delta, lag);
  wait_bisect(run_limit(cfg) + 2 * WATCHDOG_UNIT * cfg.watchdog, posted);
  if (irq_rise_cycle - 3 != request_cycle + post_offset) begin
    tb_error($sformatf("posting in cycle %0d, the reference run gives %0d", irq_rise_cycle - 3,
                       request_cycle + post_offset));
  end
  seen = run_model.bisect_result();
  if (seen != expected) tb_error("model run differs from the prediction");
  tb_note($sformatf("%0s acting at Q%0s%0d: cause %0d after %0d replays", watchdog ? "watchdog" : "abort",
                    delta < 0 ? "-" : "+", delta < 0 ? -delta : delta, seen.cause, seen.replays));
  check_bisect_registers(seen);
  check_kept(earlier, log_entry(-1, 0, SRC_APB), 0);
  if (watchdog && delta >= 0) coverage.sample_meeting(coverage.RUN_WATCHDOG_AT_POST);
  if (!watchdog && delta == 0) coverage.sample_meeting(coverage.RUN_ABORT_AT_POST);
  if (!watchdog && delta == 1) coverage.sample_meeting(coverage.RUN_ABORT_AFTER_POST);
  checkers.quiet_from = -1;
  wait (!pwr_grant);
  wait_cycles(20);
endtask

// A run that the configuration check refuses, or that ends on the power
// timeout, with an sm_abort_i that acts at an offset from the APB request
// (none when negative). The refusal or the timeout stands. Returns the
// offset of the posting cycle, in which irq_o rises three cycles later.
task automatic early_end_meet(bit refusal, int abort_offset, int unsigned lag, output longint post_offset);
  kept_state_t earlier;
  longint      call_cycle;
  longint      request_cycle;
  bit          posted;
  int unsigned interval = cfg.bisect_interval;
  if (refusal) begin
    cfg.bisect_interval = cfg.intervals;
    apb.write_ok(REG_BISECT, cfg.bisect_word());
  end else begin
    set_timeouts(4, cfg.quiesce_timeout, cfg.reset_timeout);
    pmu.hold_off = 1;
  end
  read_kept(earlier, 0);
  apb.write_ok(REG_IRQ_STATUS, 32'h10);
  apb.write_ok(REG_IRQ_ENABLE, 32'h10);
  arm_bisect();
  run_busy      = 1;
  run_watch_irq = 1;
  @(negedge clk);
  call_cycle    = cycle;
  request_cycle = call_cycle + lag;
  fork
    apb.write_ok(REG_CTRL, 32'h8);
    if (abort_offset >= 0) begin
      while (cycle < request_cycle + abort_offset - 1) @(negedge clk);
      if (cycle != request_cycle + abort_offset - 1) tb_error($sformatf("sm_abort_i rose in cycle %0d, aimed at %0d",
                                                                      cycle, request_cycle + abort_offset - 1));
      sm_abort <= 1'b1;
      wait_cycles(2);
      sm_abort <= 1'b0;
    end
  join
  wait_bisect(4000, posted);
  post_offset = irq_rise_cycle - 3 - request_cycle;
  if (!refusal) run_model.bisect_stop(BISECT_TIMEOUT);
  check_bisect_registers(ended_outcome(refusal ? BISECT_REFUSED : BISECT_TIMEOUT, 0));
  check_kept(earlier, log_entry(refusal ? ERR_CONFIG : ERR_PWR_TIMEOUT, refusal ? CHECK_BISECT_INTERVAL : 0, SRC_APB),
             0);
  checkers.quiet_from = -1;
  if (refusal) begin
    cfg.bisect_interval = interval;
    apb.write_ok(REG_BISECT, cfg.bisect_word());
  end else begin
    pmu.hold_off = 0;
    wait (!pwr_req && !pwr_grant);
    wait_cycles(20);
    set_timeouts(16'h0100, cfg.quiesce_timeout, cfg.reset_timeout);
  end
endtask

// Aborts from the safety manager and APB, and the watchdog, acting in the
// cycle before the posting cycle Q of a run, in Q and in Q+1, after an abort
// in the cycle of a refusal or a power timeout and the cycle after it
task automatic test_bisect_abort_post();
  amb_session_cfg  session = bisect_cfg(2, 4);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  longint          post_offset;
  longint          expiry;
  int unsigned     lag;
  int unsigned     units;
  int unsigned     shift;
  max_cycles = 4_000_000;
  fixed_latencies();
  fail_at_pattern(session, rng.range(4, 7), expected);
  apb_write_lag(lag);

  // A refusal and a power timeout post in the cycle in which they happen
  for (int refusal = 1; refusal >= 0; refusal--) begin
    longint offset;
    early_end_meet(refusal, -1, lag, post_offset);
    for (int delta = 0; delta <= 1; delta++) begin
      early_end_meet(refusal, int'(post_offset) + delta, lag, offset);
      tb_note($sformatf("abort acting at Q+%0d of a run ended by %0s: posted at offset %0d, %0d before", delta,
                        refusal ? "the configuration check" : "the power timeout", offset, post_offset));
      if (offset != post_offset) tb_error($sformatf("posting at offset %0d, the reference gives %0d", offset,
                                                    post_offset));
      if (delta == 0) coverage.sample_meeting(refusal ? coverage.RUN_ABORT_AT_REFUSAL : coverage.RUN_ABORT_AT_TIMEOUT);
    end
  end

  reference_posting(expected, post_offset);
  for (int delta = -1; delta <= 1; delta++) begin
    run_posting_meet(expected, post_offset, delta, SRC_SM, lag, 0);
    run_posting_meet(expected, post_offset, delta, SRC_APB, lag, 0);
  end

  // The watchdog of a run of one replay counts from the request. A later
  // grant moves the posting onto the cycle in which it acts.
  flip_load = -1;
  reference_posting(passing_outcome(), post_offset);
  units = int'((post_offset + 2 + 64) / WATCHDOG_UNIT) + 1;
  expiry = watchdog_cycle(1, units);
  cfg.watchdog = units;
  apb.write_ok(REG_WATCHDOG, units);
  for (int delta = -1; delta <= 1; delta++) begin
    shift = int'(expiry - delta - post_offset);
    pmu.latency_min = 4 + shift;
    pmu.latency_max = 4 + shift;
    run_posting_meet(passing_outcome(), post_offset + shift, delta, SRC_APB, lag, 1);
  end
  pmu.latency_min = 1;
  pmu.latency_max = 8;
  cfg.watchdog = 0;
  apb.write_ok(REG_WATCHDOG, 0);
  run_bisect(SRC_APB, passing_outcome(), seen);
endtask

// ============================================================================
// Requests that meet a bisect request
// ============================================================================

// sm_start_i first high delta cycles after the last cycle of an APB bisect
// write. At delta 0 both act in one cycle and the session wins, so the
// outcome is the one of a start that comes first.
task automatic start_meets_request(amb_session_cfg session, int delta, int unsigned lag);
  kept_state_t     earlier;
  bisect_outcome_t seen;
  int unsigned     pulses;
  int unsigned     count;
  int unsigned     later_count;
  bit [31:0]       entries[ERR_DEPTH];
  bit [31:0]       value;
  bit [31:0]       bisect_status;
  longint          call_cycle;
  bit              posted;
  bit              session_first = delta <= 0;
  arm_session_or_run(session, session_first, earlier, bisect_status);
  read_error_log(count, entries);
  pulses = refused_pulses;
  @(negedge clk);
  call_cycle = cycle;
  fork
    apb.write_ok(REG_CTRL, 32'h8);
    begin
      while (cycle < call_cycle + longint'(lag) + longint'(delta)) @(negedge clk);
      sm_start <= 1'b1;
      wait_cycles(3);
      sm_start <= 1'b0;
    end
  join
  if (apb.last_cycle != call_cycle + lag) tb_error($sformatf("bisect write ended in cycle %0d, aimed at %0d",
                                                             apb.last_cycle, call_cycle + lag));

  if (session_first) begin
    wait_result(session_limit(cfg), posted);
    check_result(expected_result(0), SRC_SM);
    check_complete_session();
    if (refused_pulses != pulses) begin
      tb_error($sformatf("sm_refused_o pulsed with sm_start_i %0d cycles from the bisect request", delta));
    end
    read_error_log(later_count, entries);
    if (later_count != count + 1 || entries[count][7:0] != ERR_START_REFUSED || entries[count][10:8] != SRC_APB ||
        entries[count][31:16] != 0) begin
      tb_error($sformatf("sm_start_i %0d cycles from the bisect request: %0d entries added, entry %08h, ERR_START_REFUSED from APB expected",
                         delta, later_count - count, entries[count]));
    end
    apb.read_ok(REG_IRQ_STATUS, value);
    if (!value[IRQ_REFUSED]) tb_error("refused interrupt bit not set by the refused bisect request");
    apb.read_ok(REG_BISECT_STATUS, value);
    if (value != bisect_status) tb_error($sformatf("BISECT_STATUS %08h after a refused request, %08h before", value,
                                                   bisect_status));
  end else begin
    wait_bisect(run_limit(cfg), posted);
    seen = run_model.bisect_result();
    if (refused_pulses != pulses + 1) tb_error($sformatf("%0d sm_refused_o pulses for an sm_start_i in a run",
                                                         refused_pulses - pulses));
    check_bisect_registers(seen);
    check_kept(earlier, log_entry(ERR_START_REFUSED, 0, SRC_SM), 0);
    check_complete_run();
  end
  if (delta == 0) coverage.sample_meeting(coverage.RUN_START_MEETS_REQUEST);
  tb_note($sformatf("sm_start_i %0d cycles after the bisect write: %0s", delta,
                    session_first ? "session, request refused" : "run, start refused"));
endtask

// Bisect requests from the ports in the mask (bit 0 APB, 1 TDR, 2 the 1687
// client). The TDR's and the client's updates share a falling edge of the
// network's TCK and the APB write ends offset cycles after it. The run is
// then aborted from the safety manager, so that its ERR_ABORT entry shows
// the run's source. Returns that source and the refusals by source.
task automatic requests_meet(bit [2:0] ports, int offset, output int source, output int refused[5]);
  int unsigned open_length = IJTAG_BEFORE + IJTAG_OPEN + IJTAG_AFTER;
  int unsigned count;
  int unsigned aborts = 0;
  bit [31:0]   entries[ERR_DEPTH];
  longint      request_cycle;
  bit          posted;
  clear_results();
  apb.write_ok(REG_IRQ_STATUS, 32'h1F);
  apb.write_ok(REG_IRQ_ENABLE, 32'h10);
  arm_bisect();
  run_busy      = 1;
  run_watch_irq = 1;
  tdr_on_net    = ports[1];
  fork
    if (ports[2]) ijtag_write(REG_CTRL, 32'h8);
    if (ports[1]) begin
      @(posedge ijtag_net.tck_o);
      repeat (open_length - TDR_BITS - 1) @(posedge ijtag_net.tck_o);
      tdr_scan_net({1'b0, 1'b1, REG_CTRL, 32'h8});
    end
    if (ports[0]) begin
      @(posedge ijtag_net.tck_o);
      repeat (open_length + 1) @(posedge ijtag_net.tck_o);
      wait_cycles(offset + ijtag_net.high_cycles);
      apb.write_ok(REG_CTRL, 32'h8);
    end
  join
  tdr_on_net = 0;
  request_cycle = cycle;
  while (run_busy && replay_log.size() < 1 && cycle < request_cycle + 2000) @(negedge clk);
  if (replay_log.size() < 1) tb_error($sformatf("ports %03b offset %0d: no replay began", ports, offset));
  wait_cycles(cfg.length);
  abort_session(SRC_SM, request_cycle);
  wait_bisect(400, posted);
  run_model.bisect_stop(BISECT_ABORTED);
  checkers.quiet_from = -1;
  check_bisect_registers(ended_outcome(BISECT_ABORTED, 1));
  if (pmu.requests != 1) tb_error($sformatf("%0d power requests from meeting bisect requests", pmu.requests));

  source = -1;
  foreach (refused[s]) refused[s] = 0;
  read_error_log(count, entries);
  for (int unsigned i = 0; i < count && i < ERR_DEPTH; i++) begin
    if (entries[i][7:0] == ERR_START_REFUSED) refused[entries[i][10:8]]++;
    else if (entries[i][7:0] == ERR_ABORT && entries[i][31:16] == SRC_SM) begin
      aborts++;
      source = entries[i][10:8];
    end else tb_error($sformatf("unexpected entry %08h after meeting bisect requests", entries[i]));
  end
  if (aborts != 1) tb_error($sformatf("%0d ERR_ABORT entries for one aborted run", aborts));
endtask

// Every pair and all three of APB, the TDR and the client, with the APB write
// swept across the shared update edge. Requests that act in one cycle give
// one run with the source by priority and no refusal, the others are
// refused with their own sources.
task automatic bisect_request_meetings();
  bit [2:0] masks[4] = '{3'b110, 3'b111, 3'b011, 3'b101};
  apb.idle_max = 0;
  ijtag_net.high_cycles = 4;
  ijtag_net.low_cycles  = 4;
  ijtag_begin();
  ijtag_do($sformatf("iCall client.read_register 0x0 0x%08h", SPEC_ID));
  foreach (masks[i]) begin
    int met = 0;
    int apb_later = 0;
    for (int offset = masks[i][0] ? -4 : 0; offset <= (masks[i][0] ? 10 : 0); offset++) begin
      int    source;
      int    refused[5];
      string text = "";
      requests_meet(masks[i], offset, source, refused);
      for (int s = SRC_APB; s <= SRC_IJTAG; s++) begin
        bit issued = masks[i][s-SRC_APB];
        if (!issued && refused[s] > 0) tb_error($sformatf("source %0d refused without a request", s));
        if (refused[s] > 1 || (s == source && refused[s] > 0)) begin
          tb_error($sformatf("ports %03b offset %0d: source %0d refused %0d times, run source %0d", masks[i],
                             offset, s, refused[s], source));
        end
        if (issued && s != source && refused[s] == 0 && s < source) begin
          tb_error($sformatf("ports %03b offset %0d: source %0d neither refused nor the run's, which has source %0d",
                             masks[i], offset, s, source));
        end
        if (issued && refused[s] > 0) text = {text, $sformatf(" %0d", s)};
      end
      if (masks[i][1] && masks[i][2] && ((source == SRC_TDR && refused[SRC_IJTAG] > 0) ||
                                         (source == SRC_IJTAG && refused[SRC_TDR] == 0))) begin
        tb_error($sformatf("ports %03b offset %0d: the TDR's and the client's requests of one edge did not meet, run source %0d",
                           masks[i], offset, source));
      end
      if (masks[i][0]) begin
        if (source == SRC_APB && (masks[i] & 3'b110) != 0 && refused[SRC_TDR] == 0 && refused[SRC_IJTAG] == 0) begin
          met++;
          coverage.sample_meeting(masks[i] == 3'b111 ? coverage.RUN_THREE_REQUESTS : coverage.RUN_TWO_REQUESTS);
        end
        if (source != SRC_APB) apb_later = 1;
        else if (apb_later) tb_error($sformatf("ports %03b offset %0d: APB's request won after a later offset lost",
                                               masks[i], offset));
      end else if (source != SRC_TDR || text != "") begin
        tb_error($sformatf("TDR and client requests of one edge: run source %0d, refused%s", source, text));
      end else begin
        coverage.sample_meeting(coverage.RUN_TWO_REQUESTS);
      end
      tb_note($sformatf("ports %03b offset %0d: run source %0d, refused%s", masks[i], offset, source,
                        text == "" ? " none" : text));
    end
    if (masks[i][0] && (met == 0 || !apb_later)) begin
      tb_error($sformatf("ports %03b: the sweep did not cross the meeting (%0d offsets met, APB lost %0b)",
                         masks[i], met, apb_later));
    end
  end
endtask

// sm_start_i and an APB bisect request around their meeting cycle, then
// bisect requests of APB, the TDR and the client that meet
task automatic test_bisect_start_meet();
  amb_session_cfg  session = bisect_cfg(2, 4);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  int unsigned     lag;
  max_cycles = 8_000_000;
  fail_at_pattern(session, rng.range(4, 7), expected);
  apb_write_lag(lag);
  for (int delta = -2; delta <= 2; delta++) start_meets_request(session, delta, lag);
  bisect_request_meetings();
  run_bisect(SRC_APB, expected, seen);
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
// Test-point enables across replays
// ============================================================================

// Two intervals of six patterns, with phase starts on loads that end the
// replays of a search in interval 1 (a flip in pattern 8 gives E = 12, 9,
// 7 and 8). Every phase has masks that differ from those of phase 0.
function automatic amb_session_cfg tp_replay_cfg(capture_mode_e mode);
  amb_session_cfg session = bisect_cfg(2, 6);
  int unsigned    starts[$];
  if (PHASES >= 4) starts = '{0, 7, 9, 11};
  else starts = '{0, 7, 11};
  session.set_capture_mode(mode);
  tp_set_table(session, starts);
  for (int unsigned j = 1; j < starts.size(); j++) begin
    while (session.tp_ctrl[j] == session.tp_ctrl[0] || session.tp_ctrl[j] == session.tp_ctrl[j-1]) begin
      session.tp_ctrl[j] = tp_random_mask(TP_CTRL_BITS, session.tp_ctrl[j-1]);
    end
    while (session.tp_obs[j] == session.tp_obs[0] || session.tp_obs[j] == session.tp_obs[j-1]) begin
      session.tp_obs[j] = tp_random_mask(TP_OBS_BITS, session.tp_obs[j-1]);
    end
  end
  place_or_fail(session);
  return session;
endfunction

// Phase of load p of a replay, the split final unload keeping that of P-1
function automatic int unsigned tp_replay_phase(int unsigned load);
  int unsigned pattern = load < cfg.patterns() ? load : cfg.patterns() - 1;
  int unsigned phase = 0;
  for (int unsigned j = 1; j < cfg.tp_phases; j++) if (pattern >= cfg.tp_start[j]) phase = j;
  return phase;
endfunction

function automatic bit tp_masks_shown(int unsigned phase);
  return tp_ctrl_en == TP_CTRL'(cfg.tp_ctrl[phase]) && tp_obs_en == TP_OBS'(cfg.tp_obs[phase]);
endfunction

function automatic int unsigned replay_last_load(int unsigned replay);
  return cfg.bisect_interval * cfg.interval_length + replay_log[replay-1].prefix;
endfunction

// What tp_watch_run saw, and the cycle from which it leaves the enables to
// the test (-1 for none)
int unsigned tp_gap_cycles;
int unsigned tp_rearms;
bit          tp_watch_done;
longint      tp_watch_stop = -1;

// Every cycle in test mode from the last tick of load E of a replay, as the
// scoreboard's ticks show it, to the first tick of the next replay, and to
// the fall of test_mode_o after the last replay, against the masks of load
// E. The first tick of the next replay shows those of phase 0. From the
// second cycle after an abort request the test-point checker takes over,
// and from the cycle after a parity error acts the parity ending checker.
// The first wrong cycle of each stretch is reported.
task automatic tp_watch_run();
  int unsigned ended = 0;
  bit          open = 0;
  bit          reported = 0;
  tp_gap_cycles = 0;
  tp_rearms     = 0;
  tp_watch_done = 0;
  wait (run_busy);
  while (run_busy) begin
    int unsigned phase;
    @(negedge clk);
    if (!test_mode || (tp_watch_stop >= 0 && cycle >= tp_watch_stop)) continue;
    if ((tp_check.abort_acts && tp_check.abort_age_q >= 1) || parity_end.ending) continue;
    if (replay_log.size() == ended + 1 && sb_load_ended && sb_load == noise_last && !(|chain_shift_en)) begin
      ended++;
      open     = 1;
      reported = 0;
    end
    if (!open) continue;
    if (|chain_shift_en) begin
      phase = 0;
      open  = 0;
      tp_rearms++;
    end else begin
      phase = tp_replay_phase(replay_last_load(ended));
      tp_gap_cycles++;
    end
    if (!tp_masks_shown(phase) && !reported) begin
      reported = 1;
      tb_error($sformatf("cycle %0d %s replay %0d (load E %0d): test-point enables %0h/%0h, phase %0d masks %0h/%0h",
                         cycle, open ? string'("after") : string'("at the first tick after"), ended,
                         replay_last_load(ended), tp_ctrl_en, tp_obs_en, phase, TP_CTRL'(cfg.tp_ctrl[phase]),
                         TP_OBS'(cfg.tp_obs[phase])));
    end
  end
  tp_watch_done = 1;
endtask

task automatic tp_watch_start();
  tp_watch_done = 0;
  tp_watch_stop = -1;
  fork
    tp_watch_run();
  join_none
endtask

// Gaps and re-arms of a run that ran all its replays
task automatic tp_watch_end(int replays);
  wait (tp_watch_done);
  tb_note($sformatf("test-point enables held over %0d cycles after replay ends, phase 0 taken at %0d first ticks",
                    tp_gap_cycles, tp_rearms));
  if (replays > 0 && tp_rearms != replays - 1) begin
    tb_error($sformatf("%0d replays, the phase-0 masks were checked at %0d first ticks of load 0", replays,
                       tp_rearms));
  end
  if (tp_gap_cycles == 0) tb_error("no cycle after the end of a replay was checked");
endtask

// Whole run with the gaps watched and every first tick counted
task automatic tp_watched_run(bisect_outcome_t expected);
  bisect_outcome_t seen;
  int unsigned     first_ticks = tp_check.first_ticks;
  int unsigned     loads = 0;
  tp_watch_start();
  run_bisect(SRC_APB, expected, seen);
  tp_watch_end(expected.replays);
  foreach (replay_log[r]) loads += replay_last_load(r + 1) + 1;
  if (tp_check.first_ticks - first_ticks != loads) begin
    tb_error($sformatf("%0d first ticks checked by the test-point checker, %0d loads in the run (m %s)",
                       tp_check.first_ticks - first_ticks, loads, prefix_list()));
  end
endtask

// Replay 1 ends with the split final unload and the later ones on phase
// starts or just before one. The repaired CUT then passes its only replay,
// launch-on-shift replays follow where the build has a scan-enable
// pipeline, and a session with a table of its own comes last.
task automatic test_bisect_tp_replays();
  amb_session_cfg  session;
  bisect_outcome_t expected;
  max_cycles = 4_000_000;
  if (PHASES < 3) tb_error("the build has fewer than 3 phases");
  session = tp_replay_cfg(LAUNCH_ON_CAPTURE);
  fail_at_pattern(session, 8, expected);
  tp_watched_run(expected);
  flip_load = -1;
  tp_watched_run(passing_outcome());

  if (SE_PIPE >= 1) begin
    session = tp_replay_cfg(LAUNCH_ON_SHIFT);
    fail_at_pattern(session, 8, expected);
    tp_watched_run(expected);
    flip_load = -1;
  end else begin
    tb_note("SE_PIPE = 0: no launch-on-shift run on this build");
  end

  session = base_cfg(2, 3);
  tp_even_table(session, 3);
  tp_run(session);
endtask

// An abort from APB or sm_abort_i in the gap after replay 1 or inside
// replay 2, with the enables seen high at the request and low two cycles
// later
task automatic tp_abort_in_run(bisect_outcome_t expected, int replay, source_e source);
  int unsigned drops = tp_check.abort_drops;
  tp_watch_start();
  abort_in_run(expected, replay, source);
  wait (tp_watch_done);
  if (tp_check.abort_drops != drops + 1) begin
    tb_error($sformatf("abort %s replay %0d: the test-point checker saw no drop from high enables",
                       replay < 0 ? "after" : "in", replay < 0 ? -replay : replay));
  end
  if (replay < 0 && tp_gap_cycles == 0) tb_error("no gap cycle checked before the abort");
endtask

// An abort requested in the drain of the last replay, with t the last tick
// of its load E. Step 6 of the run begins in cycle max(t + 5, t + d - 1)
// (section 19.6), and an abort acts in the cycle after its request, so a
// request in t + max(3, d - 3) is the last that acts and the next cycle is
// the first ignored, which is taken when ignored is set. One that acts ends the run aborted with its replays and drops the enables
// from the second cycle after the request. One that is ignored leaves the
// run to end as predicted with nothing logged. test_mode_o can fall in the
// cycle in which an acting abort would drop the enables, so the ignored
// case is told by BISECT_STATUS and the error log.
task automatic tp_abort_in_drain(bisect_outcome_t expected, bit ignored);
  kept_state_t     earlier;
  longint          request_cycle;
  longint          abort_cycle;
  longint          last_tick;
  int              period = 1 << cfg.divider;
  int              offset = (period > 6 ? period - 3 : 3) + int'(ignored);
  bit              acts = !ignored;
  int unsigned     drops = tp_check.abort_drops;
  read_kept(earlier, !acts);
  start_bisect(SRC_APB, request_cycle);
  tp_watch_start();
  while (run_busy && !(replay_log.size() == expected.replays && sb_load == noise_last && sb_load_ended)) begin
    @(negedge clk);
  end
  if (!tp_check.final_replay) begin
    tb_error($sformatf("replay %0d (m %s) is not marked as ending the run", replay_log.size(), prefix_list()));
  end
  last_tick = replay_log[$].last_tick;
  while (cycle < last_tick + offset - 1) @(negedge clk);
  if (!test_mode) tb_error($sformatf("test_mode_o low in cycle %0d, before the abort request", cycle));
  abort_session(SRC_SM, abort_cycle);
  if (abort_cycle != last_tick + offset) begin
    tb_error($sformatf("abort requested in cycle %0d, %0d after the last tick in %0d, expected %0d", abort_cycle,
                       abort_cycle - last_tick, last_tick, offset));
  end
  while (cycle < abort_cycle + 2) @(negedge clk);
  if (acts) begin
    if (tp_ctrl_en != '0 || tp_obs_en != '0 || scan_en) begin
      tb_error($sformatf("cycle %0d, two after an abort that acts in the drain of the last replay: scan_en_o %0b test-point enables %0h/%0h",
                         cycle, scan_en, tp_ctrl_en, tp_obs_en));
    end
    check_aborted_run(earlier, SRC_SM, abort_cycle, expected.replays, expected.replays);
    if (tp_check.abort_drops != drops + 1) tb_error("the test-point checker saw no drop after the abort");
  end else begin
    checkers.quiet_from = -1;
    check_ignored_abort_run(expected, earlier, 1);
  end
  tp_watch_end(expected.replays);
  tb_note($sformatf("d = %0d: abort %0d cycles after the last tick of the run %s, test_mode_o fell %0d cycles after the request",
                    period, abort_cycle - last_tick, acts ? string'("acted on") : string'("ignored"),
                    test_mode_fall - abort_cycle));
endtask

// Grant withdrawn after the last tick of replay 1 and returned well before
// the power timeout: the enables keep the masks of load E through the pause
// and take phase 0 at the first tick of replay 2
task automatic tp_pause_in_gap(bisect_outcome_t expected);
  kept_state_t     earlier;
  bisect_outcome_t seen;
  longint          request_cycle;
  bit              posted;
  read_kept(earlier);
  start_bisect(SRC_APB, request_cycle);
  tp_watch_start();
  while (run_busy && checkers.replays_ended < 1) @(negedge clk);
  pmu.withdraw(REPLAY_GAP + 200);
  wait_bisect(run_limit(cfg), posted);
  seen = run_model.bisect_result();
  if (seen != expected) tb_error("model run differs from the prediction");
  check_bisect_registers(seen);
  check_kept(earlier, log_entry(-1, 0, SRC_APB));
  check_complete_run(0);
  tp_watch_end(expected.replays);
  if (replay_log.size() < 2 || replay_log[1].first_tick - replay_log[0].last_tick <= REPLAY_GAP + 100) begin
    tb_error("replay 2 did not wait for the grant");
  end
endtask

// Enables of the given phase with scan_en_o high up to the fall cycle, and
// both low in it
task automatic tp_expect_fall(longint from, longint fall, int unsigned phase, string what);
  while (cycle < from) @(negedge clk);
  while (cycle < fall && run_busy) begin
    if (!test_mode || !scan_en || !tp_masks_shown(phase)) begin
      tb_error($sformatf("%s, cycle %0d before the fall in %0d: test_mode_o %0b scan_en_o %0b test-point enables %0h/%0h, phase %0d masks expected",
                         what, cycle, fall, test_mode, scan_en, tp_ctrl_en, tp_obs_en, phase));
      return;
    end
    @(negedge clk);
  end
  if (cycle != fall || !test_mode || scan_en || tp_ctrl_en != '0 || tp_obs_en != '0) begin
    tb_error($sformatf("%s, cycle %0d, the fall expected: test_mode_o %0b scan_en_o %0b test-point enables %0h/%0h",
                       what, cycle, test_mode, scan_en, tp_ctrl_en, tp_obs_en));
  end
endtask

// Power timeout of 3 units past a grant withdrawn after the last tick of
// replay 1, so that replay 2 pauses before load 0, or at load 7 of replay
// 2, so that it pauses before load 8. The pause begins in cycle R, when the
// first tick of the waiting load would have come, and scan_en_o and the
// enables fall in cycle R + 16*3 + 1.
task automatic tp_grant_timeout(bit before_load_0);
  kept_state_t earlier;
  longint      request_cycle;
  longint      pause;
  int unsigned phase;
  int          load;
  bit          posted;
  string       what = before_load_0 ? "grant timeout before load 0 of replay 2" :
                                      "grant timeout before load 8 of replay 2";
  cfg.pwr_timeout = 3;
  apb.write_ok(REG_TIMEOUT0, {16'(cfg.quiesce_timeout), 16'(cfg.pwr_timeout)});
  read_kept(earlier, 0);
  start_bisect(SRC_APB, request_cycle);
  tp_watch_start();
  tp_check.undecoded_ending = 1;
  if (before_load_0) begin
    while (run_busy && checkers.replays_ended < 1) @(negedge clk);
    phase = tp_replay_phase(replay_last_load(1));
    pause = replay_log[0].last_tick + REPLAY_GAP;
  end else begin
    while (run_busy && !(replay_log.size() >= 2 && sb_load >= 7)) @(negedge clk);
    phase = tp_replay_phase(7);
  end
  tp_watch_stop = before_load_0 ? pause + 16 * cfg.pwr_timeout + 1 : -1;
  checkers.window_checks = 0;
  fork
    pmu.withdraw(600);
  join_none
  if (!before_load_0) begin
    @(negedge clk);
    while (run_busy && pwr_active) @(negedge clk);
    pause = cycle;
  end
  load = grant_load();
  tp_expect_fall(pause - 2, pause + 16 * cfg.pwr_timeout + 1, phase, what);
  wait_bisect(run_limit(cfg), posted);
  run_model.bisect_stop(BISECT_TIMEOUT);
  check_bisect_registers(ended_outcome(BISECT_TIMEOUT, 2));
  check_kept(earlier, log_entry(ERR_GRANT_TIMEOUT, load, SRC_APB), 0);
  wait (tp_watch_done);
  tp_check.undecoded_ending = 0;
  tb_note($sformatf("%s: pause from cycle %0d, enables of phase %0d held, load %0d logged", what, pause, phase,
                    load));
  wait (!pmu.withdrawn);
  wait_cycles(200);
  cfg.pwr_timeout = 16'h0100;
  apb.write_ok(REG_TIMEOUT0, {16'(cfg.quiesce_timeout), 16'(cfg.pwr_timeout)});
endtask

// Seed 0 is read again in the gap before replay 2, so an upset of its word
// made at the last tick of replay 1 ends the run in that gap. The enables
// keep the masks of load E up to the cycle F in which the error acts, and
// the parity ending checker finds them low from F + 1. The window checks
// are off in a parity run, so the end of replay 1 is taken from the
// scoreboard's ticks.
task automatic tp_parity_in_gap();
  tp_watch_start();
  tp_check.undecoded_ending = 1;
  fork
    begin
      wait (run_busy);
      while (run_busy && !(replay_log.size() == 1 && sb_load_ended && sb_load == noise_last)) @(negedge clk);
      flip_store(cfg.seed_base, 0, upset_position());
    end
  join_none
  expect_parity_run(SRC_APB, ERR_STORE_PARITY, reader_detail(READER_SEED, cfg.seed_base, 0), 2);
  wait (tp_watch_done);
  tp_check.undecoded_ending = 0;
  store_put(cfg.seed_base);
  tb_note($sformatf("seed 0 parity error acting in cycle %0d, %0d cycles after the last tick of replay 1",
                    parity_end.detected, parity_end.detected - last_tick_cycle));
  if (replay_log.size() != 1 || parity_end.detected <= last_tick_cycle ||
      parity_end.detected - last_tick_cycle >= REPLAY_GAP) begin
    tb_error($sformatf("parity error acting in cycle %0d, outside the gap after replay 1 (last tick %0d, %0d replays ticked)",
                       parity_end.detected, last_tick_cycle, replay_log.size()));
  end
  if (tp_gap_cycles == 0) tb_error("no gap cycle checked before the parity error");
endtask

// Aborts in the gap and in a replay, a pause in the gap, grant timeouts in
// the gap and in a replay and a parity error in the gap, all with phases
// that change at the replay ends
task automatic test_bisect_tp_abort();
  amb_session_cfg  session;
  bisect_outcome_t expected;
  max_cycles = 6_000_000;
  if (PHASES < 3) tb_error("the build has fewer than 3 phases");
  session = tp_replay_cfg(LAUNCH_ON_CAPTURE);
  fail_at_pattern(session, 8, expected);
  bench.tile.reset_latency_min = 1;
  bench.tile.reset_latency_max = 12;
  tp_abort_in_run(expected, -1, SRC_APB);
  tp_abort_in_run(expected, 2, SRC_SM);
  tp_pause_in_gap(expected);
  tp_grant_timeout(1);
  tp_grant_timeout(0);
  tp_parity_in_gap();
  tp_watched_run(expected);
  flip_load = -1;
endtask

// At every divider an abort in the drain of the last replay is requested in
// the last cycle in which it acts and in the first in which it is ignored.
// The last replay of the search (m = 2 with lo = 1 and hi = 3) ends the run
// whatever its verdict, and on the repaired CUT replay 1 ends it by passing.
task automatic test_bisect_tp_drain_abort();
  amb_session_cfg  session;
  bisect_outcome_t expected;
  max_cycles = 4_000_000;
  if (PHASES < 3) tb_error("the build has fewer than 3 phases");
  bench.tile.reset_latency_min = 1;
  bench.tile.reset_latency_max = 12;
  for (int unsigned divider = 0; divider < 4; divider++) begin
    session = tp_replay_cfg(LAUNCH_ON_CAPTURE);
    session.divider = 2'(divider);
    fail_at_pattern(session, 8, expected);
    tp_abort_in_drain(expected, 0);
    tp_abort_in_drain(expected, 1);
    if (divider == 3) tp_watched_run(expected);
    flip_load = -1;
    tp_abort_in_drain(passing_outcome(), 0);
    tp_abort_in_drain(passing_outcome(), 1);
  end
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
    "bisect_timeouts": test_bisect_timeouts();
    "bisect_watchdog_replay": test_bisect_watchdog_replay();
    "bisect_watchdog_gap": test_bisect_watchdog_gap();
    "bisect_abort_post": test_bisect_abort_post();
    "bisect_start_meet": test_bisect_start_meet();
    "bisect_tp_replays": test_bisect_tp_replays();
    "bisect_tp_abort": test_bisect_tp_abort();
    "bisect_tp_drain_abort": test_bisect_tp_drain_abort();
    default:          tb_error($sformatf("unknown test %s", name));
  endcase
endtask
