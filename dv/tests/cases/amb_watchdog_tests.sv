// ============================================================================
// amb_watchdog_tests.sv : watchdog acting cycle at wide counts
// ============================================================================

// Longest loads at divider 8, so that few ticks fill many cycles. The
// session runs on for a quarter of the count beyond the acting cycle.
function automatic amb_session_cfg wide_watchdog_cfg(int unsigned units);
  amb_session_cfg session = base_cfg(1, 1);
  int unsigned    intervals = INTERVALS < 4 ? INTERVALS : 4;
  longint         needed = longint'(units) * WATCHDOG_UNIT * 5 / 4 + 4096;
  longint         period;
  session.length  = MAX_LEN;
  session.divider = 2'd3;
  period = longint'(session.scan_cycles(0) + session.window() + 2);
  session.intervals       = intervals;
  session.interval_length = int'((needed / period + intervals) / intervals);
  place_or_fail(session);
  return session;
endfunction

// ============================================================================
// Acting cycle seen at the ports
// ============================================================================

// A stop that acts in cycle C, an abort or the watchdog, drops pwr_active_o
// with the enables in cycle C+1. An abort acts in the cycle after its
// request, so this is the second cycle after the request. pwr_active_o
// stays high through loads, windows and boundaries, so its fall shows the
// acting cycle wherever it lands. Returns that fall and the load of the last
// tick on chain_shift_en_o before cycle C.
task automatic watch_stop(longint acting, output longint fall, output int load);
  int high;
  while (cycle < acting - 4 && block_busy) @(negedge clk);
  if (!isolate || !pwr_active) begin
    tb_error($sformatf("isolate_o %0b pwr_active_o %0b four cycles before the stop acts in cycle %0d",
                       isolate, pwr_active, acting));
  end
  checkers.window_checks = 0;
  checkers.quiet_from    = acting + 1;
  pwr_active_fall_cycle  = -1;
  while (pwr_active_fall_cycle < 0 && cycle < acting + 64) @(negedge clk);
  fall = pwr_active_fall_cycle;
  watchdog_loads(acting, acting, load, high);
endtask

function automatic string expiry_text(int unsigned units, longint acted, longint acting, longint seen);
  return $sformatf("W %0d (0x%0h, z %0d): request acts in %0d, formula %0d, acting cycle seen %0d (%0s%0d)",
                   units, units, watchdog_zero_bytes(units), acted, acting, seen, seen >= acting ? "+" : "",
                   seen - acting);
endfunction

// Reference for the port timing: an sm_abort_i that acts mid-load
task automatic abort_reference();
  amb_session_cfg session = wide_watchdog_cfg(2);
  longint         request_cycle;
  longint         acting;
  longint         fall;
  int             load;
  bit             posted;
  clear_results();
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  acting = request_cycle + 1 + 1500;
  fork
    abort_acting_in(SRC_SM, acting, 0);
    watch_stop(acting, fall, load);
  join
  wait_result(session_limit(cfg), posted);
  tb_note($sformatf("abort acting in %0d: pwr_active_o fell in %0d, load %0d", acting, fall, load));
  if (fall != acting + 1) begin
    tb_error($sformatf("abort acting in cycle %0d: pwr_active_o fell in cycle %0d, expected %0d", acting, fall,
                       acting + 1));
  end
  if (!posted) return;
  check_early_result(SRC_APB);
  expect_logged(ERR_ABORT, SRC_SM);
  checkers.quiet_from = -1;
endtask

// ============================================================================
// Sessions
// ============================================================================

// A session cut short by the watchdog, checked for its acting cycle, result
// and log entry, and then a short session under the same count that passes
task automatic wide_watchdog_session(int unsigned units, source_e source);
  amb_session_cfg session = wide_watchdog_cfg(units);
  longint         request_cycle;
  longint         acting;
  longint         fall;
  int             load;
  bit             posted;
  int unsigned    count;
  bit [31:0]      entries[ERR_DEPTH];

  session.watchdog = units;
  clear_results();
  prepare_session(session);
  start_session(source, request_cycle);
  acting = watchdog_cycle(request_cycle + 1, units);
  watch_stop(acting, fall, load);
  wait_result(4 * WATCHDOG_UNIT, posted);
  tb_note({expiry_text(units, request_cycle + 1, acting, fall - 1),
           $sformatf(", pwr_active_o fell in %0d, load %0d of %0d", fall, load, session.patterns())});
  if (fall != acting + 1) begin
    tb_error($sformatf("W 0x%0h: pwr_active_o fell in cycle %0d, expected %0d from the acting cycle %0d",
                       units, fall, acting + 1, acting));
  end
  if (!posted) return;

  // Result and log entry
  check_early_result(source);
  read_error_log(count, entries);
  if (count != 1 || entries[0][7:0] != ERR_WATCHDOG || int'(entries[0][31:16]) != load ||
      entries[0][10:8] != source) begin
    tb_error($sformatf("W 0x%0h: %0d log entries, first %08h, expected ERR_WATCHDOG load %0d source %0d", units,
                       count, entries[0], load, source));
  end
  if (bench.tile.reset_requests != 1) tb_error($sformatf("W 0x%0h: no tile reset after the watchdog", units));

  // Next session under the same count
  session = base_cfg(1, 2);
  session.watchdog = units;
  clear_results();
  run_session(session, source);
endtask

// ============================================================================
// Bisection run
// ============================================================================

// Replay 1 of a run whose failing interval is the last one, so that the
// replay outlasts the count, with the watchdog counted from the request
task automatic wide_watchdog_run(int unsigned units);
  int unsigned     intervals = INTERVALS < 8 ? INTERVALS : 8;
  amb_session_cfg  session = bisect_cfg(intervals, 1);
  bisect_outcome_t expected;
  kept_state_t     earlier;
  longint          needed = longint'(units) * WATCHDOG_UNIT * 5 / 4 + 4096;
  longint          period;
  longint          request_cycle;
  longint          acting;
  longint          fall;
  int              load;
  bit              posted;

  session.length  = MAX_LEN;
  session.divider = 2'd3;
  period = longint'(session.scan_cycles(0) + session.window() + 2);
  session.interval_length = int'((needed / period + intervals) / intervals);
  place_or_fail(session);
  fail_at_pattern(session, session.patterns() - 2, expected);

  cfg.watchdog = units;
  apb.write_ok(REG_WATCHDOG, units);
  read_kept(earlier, 0);
  start_bisect(SRC_APB, request_cycle);
  acting = watchdog_cycle(request_cycle + 1, units);
  watch_stop(acting, fall, load);
  wait_bisect(run_limit(cfg) + 4 * WATCHDOG_UNIT, posted);
  run_model.bisect_stop(BISECT_TIMEOUT);
  tb_note({"run, ", expiry_text(units, request_cycle + 1, acting, fall - 1),
           $sformatf(", pwr_active_o fell in %0d, load %0d of %0d in replay %0d", fall, load, session.patterns(),
                     replay_log.size())});
  if (fall != acting + 1) begin
    tb_error($sformatf("run, W 0x%0h: pwr_active_o fell in cycle %0d, expected %0d from the acting cycle %0d",
                       units, fall, acting + 1, acting));
  end
  if (replay_log.size() != 1) tb_error($sformatf("watchdog acted in replay %0d, expected 1", replay_log.size()));
  check_bisect_registers(ended_outcome(BISECT_TIMEOUT, 1));
  check_kept(earlier, log_entry(ERR_WATCHDOG, load, SRC_APB), 0);
  checkers.quiet_from = -1;
  flip_load = -1;

  // Next session under the same count
  session = base_cfg(1, 2);
  session.watchdog = units;
  clear_results();
  run_session(session, SRC_APB);
endtask

// ============================================================================
// Before isolation
// ============================================================================

// The grant never comes and the power wait has no timeout. The watchdog
// then posts in its acting cycle, and sm_done_o rises two cycles later.
task automatic wide_watchdog_early(int unsigned units, source_e source);
  amb_session_cfg session = base_cfg(1, 2);
  longint         request_cycle;
  longint         acting;
  bit             posted;
  session.watchdog    = units;
  session.pwr_timeout = 0;
  clear_results();
  prepare_session(session);
  pmu.hold_off = 1;
  start_session(source, request_cycle);
  acting = watchdog_cycle(request_cycle + 1, units);
  wait_result(longint'(units + 4) * WATCHDOG_UNIT, posted);
  tb_note({"before isolation, ", expiry_text(units, request_cycle + 1, acting, done_cycle - 2),
           $sformatf(", sm_done_o rose in %0d", done_cycle)});
  if (posted && done_cycle != acting + 2) begin
    tb_error($sformatf("W 0x%0h before isolation: sm_done_o rose in cycle %0d, expected %0d from the acting cycle %0d",
                       units, done_cycle, acting + 2, acting));
  end
  check_early_result(source);
  expect_logged(ERR_WATCHDOG, 0, source);
  if (bench.tile.isolations != 0) tb_error($sformatf("W 0x%0h: isolate_o rose before the grant", units));
  pmu.hold_off = 0;
  wait_cycles(100);
  if (pwr_req) tb_error($sformatf("W 0x%0h: pwr_req_o still high after its grant", units));
endtask

// ============================================================================
// Test
// ============================================================================

// Counts with one zero low byte against their neighbours with none. With
// +WATCHDOG_UNITS=n the test runs one session at that count instead, which
// long.cfg uses for 0x200, 0x300 and 0x10000, the last because its 67
// million cycles take about half an hour of simulation.
task automatic test_watchdog_wide_counts();
  int unsigned units[$] = '{255, 256, 257};
  int unsigned single;
  if ($value$plusargs("WATCHDOG_UNITS=%d", single)) begin
    max_cycles = longint'(single) * WATCHDOG_UNIT * 3 / 2 + 1_000_000;
    wide_watchdog_session(single, SRC_APB);
    return;
  end
  max_cycles = 30_000_000;
  abort_reference();
  foreach (units[n]) wide_watchdog_session(units[n], n % 2 ? SRC_SM : SRC_APB);
  wide_watchdog_early(255, SRC_APB);
  wide_watchdog_early(256, SRC_SM);
  wide_watchdog_run(256);
endtask

task automatic run_watchdog_test(string name);
  case (name)
    "watchdog_wide_counts": test_watchdog_wide_counts();
    default:                tb_error($sformatf("unknown test %s", name));
  endcase
endtask
