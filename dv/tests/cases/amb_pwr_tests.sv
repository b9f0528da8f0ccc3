// ============================================================================
// amb_pwr_tests.sv : session cost and power activity tests
// ============================================================================

// Cycles in which any request, tile or scan output is asserted
function automatic bit pwr_ports_quiet();
  return !(pwr_req || pwr_active || quiesce_req || isolate || test_mode || tile_reset_req ||
           scan_en || (|chain_shift_en) || (|capture_en));
endfunction

// ============================================================================
// Refused costs
// ============================================================================

// A start refused with the given code, nothing asserted and pwr_units_o kept
task automatic pwr_refused(amb_session_cfg session, int unsigned units, int expected_code,
                           string what);
  longint                 request_cycle;
  int unsigned            busy_cycles = 0;
  int unsigned            loud_cycles = 0;
  int unsigned            changes;
  int unsigned            rises;
  logic [PWR_UNITS_W-1:0] units_before;
  source_e                source = pick_source();
  bit                     watching;

  clear_results();
  session.pwr_units = units;
  prepare_session(session, 0);
  golden.delete();
  pmu.requests = 0;
  bench.tile.clear_counts();
  changes      = pwr_units_changes;
  rises        = pwr_active_rises;
  units_before = pwr_units;
  watching     = 1;
  fork
    while (watching) begin
      if (!pwr_ports_quiet()) loud_cycles++;
      @(negedge clk);
    end
  join_none
  start_session(source, request_cycle);
  while (done_rises == session_rises && busy_cycles < 2000) begin
    @(negedge clk);
    busy_cycles++;
  end
  if (done_rises == session_rises) tb_error($sformatf("%s: no result within 2,000 cycles", what));
  wait_cycles(4);
  watching = 0;
  @(negedge clk);

  if (loud_cycles != 0 || pmu.requests != 0 || bench.tile.quiesce_requests != 0 || bench.tile.isolations != 0) begin
    tb_error($sformatf("%s: outputs asserted in %0d cycles of a refused start", what, loud_cycles));
  end
  if (pwr_units_changes != changes || pwr_units != units_before) begin
    tb_error($sformatf("%s: pwr_units_o went from %0d to %0d on a refused start", what, units_before,
                       pwr_units));
  end
  if (pwr_active_rises != rises) tb_error($sformatf("%s: pwr_active_o rose on a refused start", what));
  check_result(expected_result(1), source);
  expect_logged(ERR_CONFIG, expected_code);
  tb_note($sformatf("%s: PWR_UNITS %0d refused with check %0d", what, units, expected_code));
endtask

// ============================================================================
// Legal costs
// ============================================================================

// A whole session at the cost, with the cycles of both outputs
task automatic pwr_session(amb_session_cfg session, int unsigned units);
  longint      request_cycle;
  bit          posted;
  int unsigned rises;
  clear_results();
  session.pwr_units = units;
  prepare_session(session);
  rises = pwr_active_rises;
  start_session(SRC_APB, request_cycle);
  wait_result(session_limit(cfg), posted);
  check_result(expected_result(0), SRC_APB);
  check_complete_session();
  pwr_check_end(units, rises + 1);
endtask

// Cost still on the port, one rise of the activity per load run, and the
// fall in the cycle after the last tick of the final unload
task automatic pwr_check_end(int unsigned units, int unsigned rises);
  if (pwr_units != units) tb_error($sformatf("pwr_units_o %0d after the session, PWR_UNITS %0d", pwr_units, units));
  if (pwr_active_rises != rises) begin
    tb_error($sformatf("pwr_active_o rose %0d times in all, %0d expected", pwr_active_rises, rises));
  end
  if (pwr_active) tb_error("pwr_active_o high after the session");
  if (pwr_active_fall_cycle != last_tick_cycle + 1) begin
    tb_error($sformatf("pwr_active_o fell in cycle %0d, the last tick was in cycle %0d",
                       pwr_active_fall_cycle, last_tick_cycle));
  end
endtask

// ============================================================================
// Grant pause
// ============================================================================

// Withdrawn near the end of a load: the activity falls at the next load's
// first tick slot, stays low while paused and rises with the resumed load
task automatic pwr_grant_pause(int unsigned units);
  amb_session_cfg session = keyon_cfg(2, 4, rng.below(2));
  longint         request_cycle;
  bit             posted;
  bit [31:0]      value;
  int unsigned    rises;
  int unsigned    fall_limit = session.length * session.shift_period() + session.window() + 16;
  clear_results();
  session.pwr_units = units;
  prepare_session(session);
  rises = pwr_active_rises;
  start_session(SRC_APB, request_cycle);
  for (int unsigned n = 0; n < 2; n++) begin
    longint withdraw_cycle;
    wait_load(2 + 3 * n, session.length - 2);
    withdraw_cycle = cycle;
    fork
      pmu.withdraw(session.window() + 80 + rng.below(40));
      begin
        int unsigned waited = 0;
        while (pwr_active && waited < fall_limit) begin
          @(negedge clk);
          waited++;
        end
        if (pwr_active) tb_error($sformatf("pwr_active_o still high %0d cycles after the withdrawal", waited));
        wait_cycles(4);
        apb.read_ok(REG_STATUS, value);
        if (!value[7]) tb_error("STATUS.paused not set with pwr_active_o low");
        while (!pwr_grant) begin
          if (pwr_active) tb_error($sformatf("pwr_active_o high in cycle %0d of the pause", cycle));
          @(negedge clk);
        end
        tb_note($sformatf("withdrawn in cycle %0d, pwr_active_o fell in cycle %0d, grant back in cycle %0d",
                          withdraw_cycle, pwr_active_fall_cycle, cycle));
      end
    join
    for (int unsigned waited = 0; waited < 64 && !pwr_active; waited++) @(negedge clk);
    if (!pwr_active) tb_error("pwr_active_o did not rise after the grant returned");
    else tb_note($sformatf("resumed by cycle %0d", cycle));
  end
  wait_result(session_limit(session), posted);
  check_result(expected_result(0), SRC_APB);
  check_complete_session();
  pwr_check_end(units, rises + 3);
endtask

// ============================================================================
// Test
// ============================================================================

// Zero and every cost above the limit that the field holds are refused with
// check 23, in both kinds of session, and a lower check wins over it
task automatic test_pwr_units_check();
  amb_session_cfg session;
  int unsigned    high_costs[$];
  bit [31:0]      value;
  max_cycles = 3_000_000;

  // Limit and reset cost as the registers show them
  apb.read_ok(REG_BUILD3, value);
  if (value[31:24] != PWR_LIMIT) tb_error($sformatf("BUILD3.PWR_LIMIT %0d, build %0d", value[31:24], PWR_LIMIT));
  apb.read_ok(REG_POWER, value);
  if (value != 1) tb_error($sformatf("POWER %08h after reset, expected 1", value));
  if (pwr_units != 0) tb_error($sformatf("pwr_units_o %0d before any session", pwr_units));

  session = base_cfg(2, 2);
  pwr_refused(session, 0, CHECK_PWR_UNITS, "zero cost");
  if (PWR_LIMIT < 255) begin
    high_costs = '{PWR_LIMIT + 1, 255};
    if (PWR_LIMIT + 2 < 255) high_costs.push_back(rng.range(PWR_LIMIT + 2, 254));
    foreach (high_costs[i]) begin
      session = base_cfg(2, 2);
      pwr_refused(session, high_costs[i], CHECK_PWR_UNITS, "cost above PWR_LIMIT");
    end
  end else begin
    tb_note("PWR_LIMIT is 255, so no programmable cost lies above it");
  end

  session = base_cfg(1, 2);
  session.topup    = 1;
  session.channels = 1;
  place_or_fail(session);
  pwr_refused(session, PWR_LIMIT < 255 ? PWR_LIMIT + 1 : 0, CHECK_PWR_UNITS, "top-up session");

  session = base_cfg(2, 2);
  session.length = 15;
  pwr_refused(session, 0, CHECK_LENGTH, "short length and zero cost");
  session = base_cfg(2, 2);
  session.tp_phases = 0;
  pwr_refused(session, 0, CHECK_TP_TABLE, "empty phase table and zero cost");

  // Legal costs at both ends and between
  pwr_session(base_cfg(2, 3), PWR_LIMIT);
  pwr_session(keyon_cfg(2, 3, 1), 1);
  if (PWR_LIMIT > 2) pwr_session(base_cfg(1, 3), rng.range(2, PWR_LIMIT - 1));

  // Cost kept through a pause on a withdrawn grant
  pwr_grant_pause(PWR_LIMIT > 1 ? rng.range(1, PWR_LIMIT) : 1);

  tb_note($sformatf("PWR_LIMIT %0d, pwr_units_o changed %0d times, pwr_active_o rose %0d times",
                    PWR_LIMIT, pwr_units_changes, pwr_active_rises));
endtask

task automatic run_pwr_test(string name);
  case (name)
    "pwr_units_check": test_pwr_units_check();
    default:           tb_error($sformatf("unknown test %s", name));
  endcase
endtask
