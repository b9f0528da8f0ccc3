// ============================================================================
// amb_tp_tests.sv : test-point enable tests, included in amb_tb_top
// ============================================================================

// ============================================================================
// Phase tables
// ============================================================================

localparam bit [63:0] TP_CTRL_BITS = TP_CTRL == 64 ? '1 : (64'd1 << TP_CTRL) - 1;
localparam bit [63:0] TP_OBS_BITS = TP_OBS == 64 ? '1 : (64'd1 << TP_OBS) - 1;

// A mask of the build's width, never zero, that differs from the one before
// it where the width allows
function automatic bit [63:0] tp_random_mask(bit [63:0] bits, bit [63:0] previous);
  bit [63:0] mask;
  do mask = rng.next() & bits; while (mask == 0 || (mask == previous && bits != 1));
  return mask;
endfunction

// Phase starts as given, random masks that change at every boundary
function automatic void tp_set_table(amb_session_cfg session, int unsigned starts[$]);
  foreach (session.tp_start[j]) begin
    session.tp_start[j] = 0;
    session.tp_ctrl[j]  = '0;
    session.tp_obs[j]   = '0;
  end
  session.tp_phases = starts.size();
  foreach (starts[j]) begin
    session.tp_start[j] = starts[j];
    session.tp_ctrl[j]  = tp_random_mask(TP_CTRL_BITS, j == 0 ? '0 : session.tp_ctrl[j-1]);
    session.tp_obs[j]   = tp_random_mask(TP_OBS_BITS, j == 0 ? '0 : session.tp_obs[j-1]);
  end
endfunction

// Starts spread evenly, at most one phase per pattern
function automatic void tp_even_table(amb_session_cfg session, int unsigned phases);
  int unsigned starts[$];
  if (phases > session.patterns()) phases = session.patterns();
  for (int unsigned j = 0; j < phases; j++) starts.push_back(j * session.patterns() / phases);
  tp_set_table(session, starts);
endfunction

// Enables seen at the first tick of every load, and phase changes counted
task automatic tp_run(amb_session_cfg session, source_e source = SRC_APB);
  int unsigned first_ticks = tp_check.first_ticks;
  int unsigned loads = session.patterns() + 1;
  tb_note($sformatf("phase table: %s", session.describe()));
  run_session(session, source);

  // The goldens come from the CUT reference with the same enables
  if (!sm_pass) tb_error("session with test points did not pass against the CUT reference");
  if (tp_check.first_ticks - first_ticks != loads) begin
    tb_error($sformatf("%0d first ticks checked by the test-point checker, %0d loads",
                       tp_check.first_ticks - first_ticks, loads));
  end
  if (tp_ctrl_en != '0 || tp_obs_en != '0) tb_error("test-point enables high after the session");
endtask

// ============================================================================
// Sessions
// ============================================================================

// Four phases of unequal length, starting on a reseed, on an interval's last
// pattern and on a masked pattern, then every phase of the build in use
task automatic test_tp_phases();
  amb_session_cfg session = base_cfg(INTERVALS < 4 ? INTERVALS : 4, 5);
  int unsigned    starts[$] = '{0, 6, 14, 16};
  max_cycles = 3_000_000;
  set_seeds(session, SEEDS < 3 ? SEEDS : 3, 3);
  set_k(session, 2);
  session.hold   = CHAINS / 4;
  session.stride = 3 % CHAINS;
  session.pattern_mask_enable = 1;
  session.pmask_pattern = '{1, 10, 16};
  session.pmask_value   = '{rng.chain_bits(25), rng.chain_bits(25), rng.chain_bits(25)};
  place_or_fail(session);
  while (starts.size() > PHASES) void'(starts.pop_back());
  tp_set_table(session, starts);
  if (session.patterns() == 20 && PHASES >= 4) begin
    if (starts[1] % session.reseed_period != 0 ||
        starts[2] % session.interval_length != session.interval_length - 1 ||
        int'(session.pmask_entry_index(starts[3])) < 0) begin
      tb_error("phase starts miss the reseed, interval end or mask entry");
    end
  end
  tp_run(session);

  // Every phase of the build, each of a different length
  session = base_cfg(INTERVALS < 8 ? INTERVALS : 8, 6);
  starts.delete();
  for (int unsigned j = 0; j < PHASES; j++) starts.push_back(j * (j + 3) / 2);
  while (starts[starts.size()-1] >= session.patterns()) void'(starts.pop_back());
  tp_set_table(session, starts);
  session.double_pulse = 1;
  session.stagger      = GROUPS > 1;
  tp_run(session, SRC_SM);
endtask

// One phase for the whole session, and a second phase refused on a build of one
task automatic test_tp_single();
  amb_session_cfg session = base_cfg(INTERVALS < 3 ? INTERVALS : 3, 4);
  max_cycles = 1_000_000;
  tp_set_table(session, '{0});
  session.hold   = CHAINS / 2;
  session.stride = 1;
  tp_run(session);
  if (PHASES == 1) begin
    session = base_cfg(2, 2);
    tp_set_table(session, '{0, 1});
    tp_refused(session, 22);
  end
endtask

// Enables at the ends of the build's widths: all, the top one, the lowest one
task automatic test_tp_masks();
  bit [63:0]      ctrl[$] = '{TP_CTRL_BITS, 64'd1 << (TP_CTRL - 1), 64'd1,
                             TP_CTRL_BITS & 64'h5555_5555_5555_5555};
  bit [63:0]      obs[$] = '{TP_OBS_BITS, 64'd1, 64'd1 << (TP_OBS - 1),
                            TP_OBS_BITS & 64'hAAAA_AAAA_AAAA_AAAA};
  amb_session_cfg session = base_cfg(INTERVALS < 4 ? INTERVALS : 4, 2);
  int unsigned    phases = PHASES < 4 ? PHASES : 4;
  max_cycles = 2_000_000;
  for (int unsigned round = 0; round < 4; round++) begin
    session = base_cfg(INTERVALS < 4 ? INTERVALS : 4, 2);
    tp_even_table(session, phases);
    for (int unsigned j = 0; j < phases; j++) begin
      session.tp_ctrl[j] = ctrl[(round + j) % 4];
      session.tp_obs[j]  = obs[(round + j) % 4];
    end
    tp_run(session);
  end
endtask

// Sessions one after the other with different tables, a top-up session
// between them, and a boundary on a plain pattern
task automatic test_tp_back_to_back();
  max_cycles = 3_000_000;
  for (int unsigned n = 0; n < 4; n++) begin
    amb_session_cfg session = base_cfg(INTERVALS < 3 ? INTERVALS : 3, 3);
    set_k(session, 4);
    session.hold   = n % 2 ? CHAINS / 2 : 0;
    session.stride = 1;
    if (n == 2) begin
      session = topup_cfg(2, 2, 0, random_channels(), 0);
      tp_even_table(session, PHASES < 3 ? PHASES : 3);
    end else begin
      tp_even_table(session, PHASES < n + 2 ? PHASES : n + 2);
      if (PHASES >= 2) session.tp_start[1] = 1;
    end
    tp_run(session, pick_source());
  end
endtask

// Top-up sessions keep phase 0 from the first tick to the end
task automatic test_tp_topup();
  max_cycles = 3_000_000;
  for (int unsigned n = 0; n < 2; n++) begin
    amb_session_cfg session = topup_cfg(2, 3, n, random_channels(), n);
    tp_even_table(session, PHASES);
    tp_run(session, pick_source());
    if (chan_slices != session.patterns() * session.length) begin
      tb_error($sformatf("%0d slices on chan_out_o, expected %0d", chan_slices,
                         session.patterns() * session.length));
    end
  end
  tp_run(keyon_cfg(2, 2, 0));
endtask

// ============================================================================
// Abort and reset
// ============================================================================

// An abort requested in cycle t + d + offset, t being the last tick of the
// final unload. Step 6 begins in the cycle before se falls, t + d - 1
// (section 3.6), and an abort acts in the cycle after its request, so it
// acts at offset -3 and is ignored at offset -2. The request is timed from
// a tick four before the last, with the ticks d cycles apart.
task automatic tp_abort_at_step6(int unsigned divider, int offset);
  amb_session_cfg session = keyon_cfg(2, 2, divider);
  int             period = 1 << divider;
  int             last_index = int'(session.length) - 1;
  int             last_pass;
  longint         request_cycle;
  longint         abort_cycle;
  longint         last_tick;
  longint         latency;
  bit             aborted;
  int unsigned    drops = tp_check.abort_drops;
  tp_even_table(session, PHASES < 2 ? PHASES : 2);
  last_pass = session.split_loads() ? 1 : 0;
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  do begin
    @(negedge clk);
    #1;
  end while (sm_busy && !(sb_load == int'(session.patterns()) && sb_pass == last_pass &&
                          sb_index >= last_index - 4));
  last_tick = last_tick_cycle + longint'(last_index - sb_index) * period;
  while (cycle < last_tick + period + offset - 1) @(negedge clk);
  if (cycle != last_tick + period + offset - 1) begin
    tb_error($sformatf("d = %0d: cycle %0d, past the cycle before the abort request at offset %0d from %0d",
                       period, cycle, offset, last_tick + period));
  end
  if (offset < -2) begin
    abort_checked(session, SRC_APB, SRC_SM, "final unload", latency, aborted);
    if (!aborted) tb_error($sformatf("d = %0d: no abort made in the final unload", period));
    else if (tp_check.abort_drops != drops + 1) tb_error("the test-point checker saw no drop after the abort");
  end else begin
    sm_abort_ignored(abort_cycle);
    if (abort_cycle != last_tick + period + offset) begin
      tb_error($sformatf("d = %0d: abort requested in cycle %0d, %0d expected", period, abort_cycle,
                         last_tick + period + offset));
    end
  end
  // An abort that acts before the last tick leaves the last tick seen on
  // the same grid of d cycles
  if (last_tick_cycle > last_tick || (last_tick - last_tick_cycle) % period != 0 ||
      (offset >= -2 && last_tick_cycle != last_tick)) begin
    tb_error($sformatf("d = %0d: last tick of the final unload in cycle %0d, %0d expected", period,
                       last_tick_cycle, last_tick));
  end
  tb_note($sformatf("d = %0d: abort requested at offset %0d from the last tick of the final unload, %s", period,
                    period + offset, offset < -2 ? string'("acted on") : string'("ignored")));
  clear_results();
endtask

// Abort from APB or sm_abort_i in a load, a capture window or a double pulse
task automatic test_tp_abort();
  max_cycles = 4_000_000;
  for (int unsigned n = 0; n < 6; n++) begin
    amb_session_cfg session = keyon_cfg(2, 4, rng.below(2));
    longint         request_cycle;
    longint         latency;
    bit             aborted;
    int unsigned    drops = tp_check.abort_drops;
    session.double_pulse = n >= 4;
    tp_even_table(session, PHASES < 3 ? PHASES : 3);
    bench.tile.reset_latency_min = 1;
    bench.tile.reset_latency_max = 12;
    prepare_session(session);
    start_session(SRC_APB, request_cycle);
    wait_load(rng.range(1, session.patterns() - 1), rng.below(session.length));
    if (n >= 4) while (!(|capture_en) && sm_busy) @(negedge clk);
    else wait_cycles(rng.below(session.window() + 4));
    if (tp_ctrl_en == '0 && tp_obs_en == '0) tb_error("test-point enables low before the abort");
    abort_checked(session, SRC_APB, n % 2 ? SRC_SM : SRC_APB, $sformatf("load %0d", sb_load),
                  latency, aborted);
    if (aborted && tp_check.abort_drops != drops + 1) begin
      tb_error("the test-point checker saw no drop of the enables after the abort");
    end
    clear_results();
  end

  // After the final unload the abort is ignored and the enables hold
  for (int unsigned n = 0; n < 2; n++) begin
    amb_session_cfg session = keyon_cfg(2, 2, n);
    longint         request_cycle;
    longint         abort_cycle;
    bit             in_test_mode;
    tp_even_table(session, PHASES < 2 ? PHASES : 2);
    prepare_session(session);
    start_session(SRC_APB, request_cycle);
    wait_load(session.patterns(), session.length - 1);
    while (se && sm_busy) @(negedge clk);
    in_test_mode = test_mode;
    sm_abort_ignored(abort_cycle);
    if (in_test_mode) tb_note("abort after the final unload, test_mode_o still high");
    else tb_note("abort after the final unload, test_mode_o already low");
    clear_results();
  end

  // The last cycle in which an abort in the final unload acts and the first
  // in which it is ignored, at every divider
  for (int unsigned divider = 0; divider < 4; divider++) begin
    tp_abort_at_step6(divider, -3);
    tp_abort_at_step6(divider, -2);
  end
  tp_run(keyon_cfg(2, 2, 0));
endtask

// Abort from the TDR or the 1687 client. Their request cycle is not seen at
// the ports, so when scan_en_o falls inside a load, which only an abort
// does, the enables must drop in that same cycle.
task automatic test_tp_abort_remote();
  int unsigned inside_load = 0;
  max_cycles = 6_000_000;
  ijtag_begin();
  for (int unsigned n = 0; n < 4; n++) begin
    source_e        source = n % 2 ? SRC_TDR : SRC_IJTAG;
    amb_session_cfg session = keyon_cfg(2, 8, 3);
    longint         request_cycle;
    longint         drop_cycle = -1;
    longint         fall_cycle = -1;
    bit             posted;
    bit             stop = 0;
    tp_even_table(session, PHASES < 3 ? PHASES : 3);
    bench.tile.reset_latency_min = 1;
    bench.tile.reset_latency_max = 12;
    prepare_session(session);
    start_session(SRC_APB, request_cycle);
    wait_load(1 + rng.below(2), rng.below(session.length / 2));
    if (tp_ctrl_en == '0 && tp_obs_en == '0) tb_error("test-point enables low before the abort");
    tp_check.remote_abort  = 1;
    checkers.window_checks = 0;
    fork
      begin
        bit high_q = 1;
        bit scan_en_q = scan_en;
        while (!stop) begin
          @(negedge clk);
          if (test_mode && high_q && tp_ctrl_en == '0 && tp_obs_en == '0 && drop_cycle < 0) begin
            drop_cycle = cycle;
          end
          if (test_mode && scan_en_q && !scan_en && fall_cycle < 0 && sb_load >= 1 &&
              sb_load < int'(session.patterns()) && sb_index < int'(session.length) - 1) begin
            fall_cycle = cycle;
          end
          high_q    = tp_ctrl_en != '0 || tp_obs_en != '0;
          scan_en_q = scan_en;
        end
      end
      begin
        if (source == SRC_TDR) begin
          abort_session(SRC_TDR, request_cycle);
        end else begin
          ijtag_do("iCall client.abort_session");
          sig_stop = cycle;
        end
        wait_result(session_limit(session), posted);
        stop = 1;
      end
    join
    tp_check.remote_abort = 0;
    check_early_result(SRC_APB);
    expect_logged(ERR_ABORT, source);
    if (drop_cycle < 0) begin
      tb_error($sformatf("abort from source %0d: the test-point enables never dropped", source));
    end else if (fall_cycle >= 0) begin
      inside_load++;
      if (fall_cycle != drop_cycle) begin
        tb_error($sformatf("abort from source %0d: scan_en_o fell inside load %0d in cycle %0d, the test-point enables dropped in cycle %0d",
                           source, sb_load, fall_cycle, drop_cycle));
      end
    end
    tb_note($sformatf("abort from source %0d: enables dropped in cycle %0d, %s", source, drop_cycle,
                      fall_cycle >= 0 ? string'("inside a load") : string'("in a capture window")));
    clear_results();
  end
  if (inside_load == 0) tb_error("no abort landed inside a load");
  tp_run(keyon_cfg(2, 2, 0));
  ijtag_summary();
endtask

// A withdrawn grant pauses the session with the enables held, and a
// watchdog drops them like an abort
task automatic test_tp_pause_watchdog();
  amb_session_cfg session = keyon_cfg(2, 4, 0);
  longint         request_cycle;
  longint         limit;
  int             low;
  int             high;
  bit             posted;
  bit             held_high = 0;
  max_cycles = 2_000_000;
  tp_even_table(session, PHASES < 4 ? PHASES : 4);
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  wait_load(3, session.length - 2);
  fork
    pmu.withdraw(session.window() + 80);
    begin
      wait_cycles(session.window() + 40);
      held_high = tp_ctrl_en != '0 && !(|chain_shift_en);
    end
  join
  if (!held_high) tb_error("test-point enables not held through the pause");
  wait_result(session_limit(session), posted);
  check_result(expected_result(0), SRC_APB);
  check_complete_session();

  session = keyon_cfg(2, 40, 0);
  session.watchdog = 1;
  tp_even_table(session, PHASES < 3 ? PHASES : 3);
  clear_results();
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  limit = request_cycle + WATCHDOG_UNIT;
  wait (cycle >= limit - 4);
  if (tp_ctrl_en == '0 && tp_obs_en == '0) tb_error("test-point enables low before the watchdog");
  checkers.window_checks = 0;
  checkers.quiet_from = limit + 8;
  wait (cycle >= limit + 8);
  @(negedge clk);
  if (tp_ctrl_en != '0 || tp_obs_en != '0) tb_error("test-point enables high after the watchdog");
  wait_result(4 * WATCHDOG_UNIT, posted);
  check_early_result(SRC_APB);
  watchdog_loads(watchdog_cycle(request_cycle + 1, 1), watchdog_cycle(request_cycle + 1, 1), low, high);
  expect_logged(ERR_WATCHDOG, low, SRC_APB, high);
  clear_results();
  tp_run(keyon_cfg(2, 2, 0));
endtask

// rst_ni in mid-session clears the enables at once and the table
task automatic test_tp_reset();
  max_cycles = 3_000_000;
  for (int unsigned n = 0; n < 3; n++) begin
    amb_session_cfg session = keyon_cfg(2, 3, rng.below(2));
    longint         request_cycle;
    int unsigned    drops = tp_check.reset_drops;
    bit [31:0]      value;
    tp_even_table(session, PHASES < 3 ? PHASES : 3);
    prepare_session(session);
    start_session(pick_source(), request_cycle);
    wait_load(rng.range(1, session.patterns()), rng.below(session.length));
    wait_cycles(rng.below(20));
    if (tp_ctrl_en == '0 && tp_obs_en == '0) tb_error("test-point enables low before the reset");
    fork
      block_reset(rng.range(1, 5));
      begin
        wait (!rst_n);
        #1;
        if (tp_ctrl_en != '0 || tp_obs_en != '0) tb_error("test-point enables high as rst_ni falls");
      end
    join
    @(negedge clk);
    if (tp_check.reset_drops != drops + 1) tb_error("the test-point checker saw no reset drop");
    check_after_reset(session);
    apb.read_ok(REG_TP_PHASES, value);
    if (value != 1) tb_error($sformatf("TP_PHASES %08h after reset", value));
    apb.read_ok(REG_TP_CTRL0, value);
    if (value != 0) tb_error($sformatf("TP_CTRL0 %08h after reset", value));
  end
  tp_run(keyon_cfg(2, 3, 0));
endtask

// ============================================================================
// Configuration check 22
// ============================================================================

// The start is refused with the code, and nothing reaches the ports
task automatic tp_refused(amb_session_cfg session, int code);
  longint  request_cycle;
  bit      posted;
  source_e source = pick_source();
  clear_results();
  prepare_session(session, 0);
  if (expected_check() != code) begin
    tb_error($sformatf("[%s] meant to fail check %0d, the model finds %0d", session.describe(), code,
                       expected_check()));
    return;
  end
  golden.delete();
  pmu.requests = 0;
  bench.tile.clear_counts();
  start_session(source, request_cycle);
  wait_result(2000, posted);
  if (pmu.requests != 0 || bench.tile.quiesce_requests != 0 || bench.tile.isolations != 0) begin
    tb_error($sformatf("check %0d: a request reached the ports", code));
  end
  check_result(expected_result(1), source);
  expect_logged(ERR_CONFIG, code);
endtask

task automatic test_tp_config();
  amb_session_cfg session;
  max_cycles = 2_000_000;

  // Count 0 and above PHASES, phase 0 away from pattern 0
  session = base_cfg(2, 3);
  session.tp_phases = 0;
  tp_refused(session, 22);
  session = base_cfg(2, 3);
  session.tp_phases = PHASES + 1;
  tp_refused(session, 22);
  session = base_cfg(2, 3);
  tp_set_table(session, '{1});
  tp_refused(session, 22);

  // Starts that do not ascend, or reach P
  if (PHASES >= 2) begin
    int unsigned p;
    session = base_cfg(2, 3);
    p = session.patterns();
    tp_set_table(session, '{0, 0});
    tp_refused(session, 22);
    session = base_cfg(2, 3);
    tp_set_table(session, '{0, p});
    tp_refused(session, 22);
    session = base_cfg(2, 3);
    tp_set_table(session, '{0, p + 7});
    tp_refused(session, 22);
  end
  if (PHASES >= 3) begin
    session = base_cfg(2, 3);
    tp_set_table(session, '{0, 4, 2});
    tp_refused(session, 22);
    session = base_cfg(2, 3);
    tp_set_table(session, '{0, 3, 3});
    tp_refused(session, 22);
  end

  // An earlier check is reported first
  session = base_cfg(2, 3);
  session.tp_phases = 0;
  session.settle    = 0;
  tp_refused(session, 12);
  session = base_cfg(2, 3);
  session.tp_phases = 0;
  session.set_capture_mode(LAUNCH_ON_SHIFT);
  session.stagger = 1;
  tp_refused(session, SE_PIPE == 0 ? 19 : 21);

  // The last phase may start on the last pattern
  session = base_cfg(2, 3);
  if (PHASES >= 2) tp_set_table(session, '{0, session.patterns() - 1});
  else tp_set_table(session, '{0});
  tp_run(session);
endtask

// ============================================================================
// Registers
// ============================================================================

// Register offsets of the build's phase table
function automatic void tp_registers(output bit [15:0] mapped[$], output bit [31:0] masks[$],
                                     output bit [15:0] unmapped[$]);
  mapped.delete();
  masks.delete();
  unmapped.delete();
  mapped.push_back(REG_TP_PHASES);
  masks.push_back(32'hF);
  for (int unsigned j = 0; j < MAX_PHASES; j++) begin
    bit [15:0] start = 16'(REG_TP_START0 + 4 * j);
    if (j < PHASES) begin
      mapped.push_back(start);
      masks.push_back(32'h00FF_FFFF);
    end else begin
      unmapped.push_back(start);
    end
    for (int unsigned w = 0; w < 2; w++) begin
      bit [15:0] ctrl = 16'(REG_TP_CTRL0 + 8 * j + 4 * w);
      bit [15:0] obs = 16'(REG_TP_OBS0 + 8 * j + 4 * w);
      if (j < PHASES) begin
        mapped.push_back(ctrl);
        masks.push_back(TP_CTRL_BITS[32*w+:32]);
        mapped.push_back(obs);
        masks.push_back(TP_OBS_BITS[32*w+:32]);
      end else begin
        unmapped.push_back(ctrl);
        unmapped.push_back(obs);
      end
    end
  end

  // Gaps around the table
  unmapped.push_back(16'h00FC);
  unmapped.push_back(16'h0220);
  unmapped.push_back(16'h023C);
  unmapped.push_back(16'h02C0);
  unmapped.push_back(16'h02FC);
endfunction

task automatic tp_expect_reset_values(string when);
  bit [15:0] mapped[$];
  bit [31:0] masks[$];
  bit [15:0] unmapped[$];
  bit [31:0] value;
  tp_registers(mapped, masks, unmapped);
  foreach (mapped[i]) begin
    apb.read_ok(mapped[i], value);
    if (value != (mapped[i] == REG_TP_PHASES ? 32'd1 : 32'd0)) begin
      tb_error($sformatf("register %03h reads %08h %s", mapped[i], value, when));
    end
  end
endtask

task automatic test_tp_registers();
  bit [15:0]      mapped[$];
  bit [31:0]      masks[$];
  bit [15:0]      unmapped[$];
  bit [31:0]      value;
  bit [31:0]      written;
  bit [31:0]      kept[$];
  bit             slverr;
  amb_session_cfg session;
  longint         request_cycle;
  bit             posted;
  max_cycles = 2_000_000;
  tp_registers(mapped, masks, unmapped);

  // Build and reset values
  apb.read_ok(REG_BUILD3, value);
  if (value != {8'(PWR_LIMIT), 1'b0, 7'(TP_OBS), 1'b0, 7'(TP_CTRL), 4'd0, 4'(PHASES)}) begin
    tb_error($sformatf("BUILD3 %08h for PHASES %0d TP_CTRL %0d TP_OBS %0d", value, PHASES, TP_CTRL,
                       TP_OBS));
  end
  tp_expect_reset_values("after reset");

  // Reserved bits, then random values, against the model
  for (int unsigned round = 0; round < 4; round++) begin
    foreach (mapped[i]) begin
      written = round == 0 ? 32'hFFFF_FFFF : round == 1 ? 32'h0 : 32'(rng.next());
      apb.write_ok(mapped[i], written);
      apb.read_ok(mapped[i], value);
      if (value != (written & masks[i]) ||
          value != amb_dpi_reg_read(run_model.handle, mapped[i])) begin
        tb_error($sformatf("register %03h reads %08h after writing %08h, mask %08h, model %08h",
                           mapped[i], value, written, masks[i],
                           amb_dpi_reg_read(run_model.handle, mapped[i])));
      end
    end
  end

  // Unmapped phases and gaps end with PSLVERR and change nothing
  kept.delete();
  foreach (mapped[i]) begin
    apb.read_ok(mapped[i], value);
    kept.push_back(value);
  end
  foreach (unmapped[i]) begin
    apb.read(unmapped[i], value, slverr);
    if (!slverr) tb_error($sformatf("read of unmapped %03h completed", unmapped[i]));
    apb.write_err(unmapped[i], 32'hFFFF_FFFF);
  end
  foreach (mapped[i]) begin
    apb.read_ok(mapped[i], value);
    if (value != kept[i]) tb_error($sformatf("register %03h changed by an unmapped write", mapped[i]));
  end

  // Locked in a session
  session = base_cfg(1, 40);
  tp_even_table(session, PHASES);
  prepare_session(session);
  kept.delete();
  foreach (mapped[i]) begin
    apb.read_ok(mapped[i], value);
    kept.push_back(value);
  end
  start_session(SRC_APB, request_cycle);
  wait_load(1);
  foreach (mapped[i]) begin
    if (!sm_busy) break;
    apb.write_err(mapped[i], ~kept[i]);
    apb.read_ok(mapped[i], value);
    if (value != kept[i]) tb_error($sformatf("register %03h written while locked", mapped[i]));
  end
  if (!sm_busy) tb_error("session ended before every locked write was tried");
  wait_result(session_limit(session), posted);
  check_result(expected_result(0), SRC_APB);
  check_complete_session();

  // Writable again once idle, cleared by rst_ni
  foreach (mapped[i]) apb.write_ok(mapped[i], ~kept[i]);
  block_reset(2);
  @(negedge clk);
  tp_expect_reset_values("after rst_ni");
  tp_run(base_cfg(1, 2));
endtask

// ============================================================================
// Test list
// ============================================================================

task automatic run_tp_test(string name);
  case (name)
    "tp_phases":         test_tp_phases();
    "tp_single":         test_tp_single();
    "tp_masks":          test_tp_masks();
    "tp_back_to_back":   test_tp_back_to_back();
    "tp_topup":          test_tp_topup();
    "tp_abort":          test_tp_abort();
    "tp_abort_remote":   test_tp_abort_remote();
    "tp_reset":          test_tp_reset();
    "tp_pause_watchdog": test_tp_pause_watchdog();
    "tp_config":         test_tp_config();
    "tp_registers":      test_tp_registers();
    default:             tb_error($sformatf("unknown test %s", name));
  endcase
endtask
