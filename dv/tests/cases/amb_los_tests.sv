// ============================================================================
// amb_los_tests.sv : launch-on-shift and scan-enable pipeline tests
// ============================================================================

// ============================================================================
// Build and capture modes
// ============================================================================

`ifdef AMB_SE_PIPE
localparam int unsigned PIPE_STAGES = `AMB_SE_PIPE;
`else
localparam int unsigned PIPE_STAGES = 2;
`endif

localparam int unsigned WINDOW_STUCK_AT = 0;
localparam int unsigned WINDOW_LOC      = 1;
localparam int unsigned WINDOW_LOS      = 2;

// A TDR command reaches the sequencer through the TCK synchronizers and one
// register access. The bound is generous because the lag is measured anyway.
localparam int unsigned TDR_LAG_LIMIT = 16;

function automatic string mode_name(int unsigned mode);
  case (mode)
    WINDOW_STUCK_AT: return "stuck-at";
    WINDOW_LOC:      return "launch-on-capture";
    default:         return "launch-on-shift";
  endcase
endfunction

function automatic void set_capture(amb_session_cfg session, int unsigned mode);
  session.double_pulse    = mode == WINDOW_LOC;
  session.launch_on_shift = mode == WINDOW_LOS;
  if (mode == WINDOW_LOS) session.stagger = 0;
endfunction

function automatic int unsigned capture_mode(amb_session_cfg session);
  if (session.launch_on_shift) return WINDOW_LOS;
  return session.double_pulse ? WINDOW_LOC : WINDOW_STUCK_AT;
endfunction

// Random group set of the given size class: 0 one group, 1 several, 2 all
function automatic bit [7:0] pick_groups(int unsigned size);
  bit [7:0]    groups = '0;
  int unsigned count;
  case (size)
    0:       count = 1;
    1:       count = GROUPS > 2 ? rng.range(2, GROUPS - 1) : GROUPS;
    default: count = GROUPS;
  endcase
  while ($countones(groups) < count) groups[rng.below(GROUPS)] = 1'b1;
  return groups;
endfunction

// SETTLE may not exceed SE_PIPE with launch-on-shift
function automatic amb_session_cfg los_cfg(int unsigned intervals, int unsigned interval_length,
                                           int unsigned divider);
  amb_session_cfg session = base_cfg(intervals, interval_length);
  set_capture(session, WINDOW_LOS);
  session.divider = 2'(divider);
  session.settle  = PIPE_STAGES > 1 ? rng.range(1, PIPE_STAGES) : 1;
  session.dead    = rng.below(4);
  return session;
endfunction

function automatic amb_session_cfg keyon_los_cfg(int unsigned intervals,
                                                 int unsigned interval_length);
  amb_session_cfg session = keyon_cfg(intervals, interval_length, 0);
  set_capture(session, WINDOW_LOS);
  session.settle = PIPE_STAGES > 1 ? 2 : 1;
  return session;
endfunction

task automatic need_pipeline();
  if (PIPE_STAGES == 0) begin
    tb_error("launch-on-shift needs SE_PIPE >= 1, and this build has none");
    finish_test();
  end
endtask

task automatic check_pipe_register();
  bit [31:0] value;
  apb.read_ok(REG_BUILD2, value);
  if (value[27:25] != PIPE_STAGES) begin
    tb_error($sformatf("BUILD2.SE_PIPE %0d, the build has %0d stages", value[27:25], PIPE_STAGES));
  end
endtask

// ============================================================================
// Load boundaries at the scan cells
// ============================================================================

// The monitor rebuilds se as scan_en_o delayed by SE_PIPE cycles and checks
// every load, capture window and boundary of a session against the tables
// of the capture-window section. Stall cycles are measured on the way.

typedef enum {
  WATCH_IDLE,
  WATCH_LOAD,
  WATCH_WINDOW,
  WATCH_SETTLE,
  WATCH_DONE
} watch_state_e;

bit                   watch_started;
bit                   watch_on;
watch_state_e         watch_state;
logic [MAX_SE_PIPE:0] watch_history;
logic                 watch_se_q;
logic                 watch_scan_en_q;

// Session results
int                   watch_overhead[$];
int unsigned          watch_windows;
int unsigned          watch_held;
int unsigned          watch_near_end;
int unsigned          watch_committed;
int                   watch_start_extra;
bit                   watch_final;
int unsigned          watch_errors;
longint               watch_ticks_seen[$];

// Current load
longint               watch_scan_en_rise;
longint               watch_last_tick;
longint               watch_se_rise;
int unsigned          watch_load;
int unsigned          watch_ticks;
int unsigned          watch_held_index[$];
group_vec_t           watch_seen[$];

// Port activity, kept while the monitor is off
longint               watch_last_active;
longint               watch_tile_active;

function automatic void watch_error(string message);
  watch_errors++;
  if (watch_errors <= 5) tb_error({"window monitor: ", message});
endfunction

function automatic void watch_arm();
  watch_state        = WATCH_IDLE;
  watch_overhead.delete();
  watch_windows      = 0;
  watch_held         = 0;
  watch_near_end     = 0;
  watch_committed    = 0;
  watch_start_extra  = 0;
  watch_final        = 0;
  watch_errors       = 0;
  watch_scan_en_rise = -1;
  watch_ticks_seen.delete();
  watch_on           = 1;
endfunction

task automatic watch_start();
  if (watch_started) return;
  watch_started     = 1;
  watch_history     = '0;
  watch_last_active = -1;
  watch_tile_active = -1;
  fork
    watch_loop();
  join_none
endtask

task automatic watch_loop();
  forever begin
    @(negedge clk);
    if (!rst_n) begin
      watch_history = '0;
      watch_state   = WATCH_IDLE;
    end else begin
      watch_history = {watch_history[MAX_SE_PIPE-1:0], scan_en};
      if (scan_en || (|chain_shift_en) || (|capture_en)) watch_last_active = cycle;
      if (pwr_req || quiesce_req || isolate || test_mode || tile_reset_req || chan_in_req ||
          chan_out_valid || scan_en || (|chain_shift_en) || (|capture_en)) begin
        watch_tile_active = cycle;
      end
      if (|chain_shift_en) watch_ticks_seen.push_back(cycle);
      if (watch_on && cfg != null) watch_cycle(watch_history[PIPE_STAGES]);
    end
    watch_se_q      = rst_n ? watch_history[PIPE_STAGES] : 1'b0;
    watch_scan_en_q = rst_n ? scan_en : 1'b0;
  end
endtask

// Warm-up cycles before the first visible tick of a load
function automatic int unsigned warm_cycles(int unsigned load);
  if (!cfg.topup || load >= cfg.patterns()) return 0;
  return cfg.warmup() * cfg.shift_period();
endfunction

function automatic int unsigned load_ticks(int unsigned load);
  if (cfg.split_loads() && (load == 0 || load == cfg.patterns())) return 2 * cfg.length;
  return cfg.length;
endfunction

function automatic int unsigned capture_span();
  int unsigned pulses = cfg.double_pulse ? 2 : 1;
  int unsigned groups = $countones(cfg.group_enable[GROUPS-1:0]);
  if (!cfg.stagger) return pulses;
  return groups * pulses + (groups - 1) * cfg.gap;
endfunction

// Enables of one low cycle of a stuck-at or launch-on-capture window
function automatic group_vec_t window_enables(int unsigned offset);
  group_vec_t  expected = '0;
  int unsigned pulses = cfg.double_pulse ? 2 : 1;
  int unsigned position;
  int unsigned slot = 0;
  if (offset < cfg.settle || offset >= cfg.settle + capture_span()) return '0;
  position = offset - cfg.settle;
  if (!cfg.stagger) return cfg.group_enable[GROUPS-1:0];
  for (int unsigned g = 0; g < GROUPS; g++) begin
    if (!cfg.group_enable[g]) continue;
    if (position >= slot && position < slot + pulses) expected[g] = 1'b1;
    slot += pulses + cfg.gap;
  end
  return expected;
endfunction

// Ticks due in the SE_PIPE cycles before se falls
function automatic int unsigned committed_ticks(bit launch);
  int unsigned period = cfg.shift_period();
  if (launch) return PIPE_STAGES == 0 ? 0 : (PIPE_STAGES - 1) / period + 1;
  return PIPE_STAGES / period;
endfunction

function automatic void watch_begin_load(int unsigned load);
  watch_state     = WATCH_LOAD;
  watch_load      = load;
  watch_ticks     = 1;
  watch_last_tick = cycle;
  watch_held_index.delete();
endfunction

function automatic void watch_tick();
  longint gap = cycle - watch_last_tick;
  if (gap < cfg.shift_period()) begin
    watch_error($sformatf("ticks %0d cycles apart in load %0d, cycle %0d", gap, watch_load, cycle));
  end else if (gap > cfg.shift_period()) begin
    watch_held += int'(gap) - cfg.shift_period();
    watch_held_index.push_back(watch_ticks);
  end
  watch_ticks++;
  watch_last_tick = cycle;
endfunction

// se fell in this cycle, so the load has ended
function automatic void watch_end_load();
  bit          launch = cfg.launch_on_shift && watch_load < cfg.patterns();
  int unsigned committed = committed_ticks(launch);
  int unsigned expected_gap = launch ? 1 : cfg.shift_period();
  if (watch_ticks != load_ticks(watch_load)) begin
    watch_error($sformatf("load %0d had %0d ticks, expected %0d", watch_load, watch_ticks,
                          load_ticks(watch_load)));
  end
  if (cycle - watch_last_tick != expected_gap) begin
    watch_error($sformatf("se fell in cycle %0d, %0d cycles after the last tick of load %0d, expected %0d",
                          cycle, cycle - watch_last_tick, watch_load, expected_gap));
  end

  // Held ticks just before the committed ones. The committed ticks
  // themselves are checked by the port checker (committed_tick_on_time).
  foreach (watch_held_index[i]) begin
    if (watch_held_index[i] + 1 + committed == watch_ticks) watch_near_end++;
  end
  watch_committed += committed;

  if (watch_load == cfg.patterns()) begin
    watch_final = 1;
    watch_state = WATCH_DONE;
  end else begin
    watch_seen.delete();
    watch_seen.push_back(capture_en);
    watch_state = WATCH_WINDOW;
  end
endfunction

// se rose in this cycle, so the capture window has ended
function automatic void watch_check_window();
  group_vec_t enabled = cfg.group_enable[GROUPS-1:0];
  int unsigned low = cfg.launch_on_shift ? 1 + cfg.dead : cfg.settle + capture_span() + cfg.dead;
  bit          ok = watch_seen.size() == low;
  foreach (watch_seen[i]) begin
    if (cfg.launch_on_shift) begin
      if (watch_seen[i] != (i == 0 ? enabled : '0)) ok = 0;
    end else if (watch_seen[i] != window_enables(i)) begin
      ok = 0;
    end
  end
  if (!ok) begin
    string text = "";
    foreach (watch_seen[i]) text = {text, $sformatf(" %0h", watch_seen[i])};
    watch_error($sformatf("%s window after load %0d: %0d cycles with se low, expected %0d, enables%s",
                          mode_name(capture_mode(cfg)), watch_load, watch_seen.size(), low, text));
  end
  watch_windows++;
endfunction

function automatic void watch_cycle(logic se);
  logic       tick = |chain_shift_en;
  group_vec_t enables = capture_en;
  group_vec_t enabled = cfg.group_enable[GROUPS-1:0];
  int         extra;

  // Rules of every cycle
  if (tick && !se) watch_error($sformatf("chain_shift_en_o high in cycle %0d while se is low", cycle));
  if (enables != '0 && se) begin
    watch_error($sformatf("capture_en_o %0h in cycle %0d while se is high", enables, cycle));
  end
  if ((enables & ~enabled) != '0) begin
    watch_error($sformatf("capture_en_o %0h in cycle %0d reaches a group not enabled", enables, cycle));
  end

  case (watch_state)
    WATCH_IDLE: begin
      if (scan_en && !watch_scan_en_q && watch_scan_en_rise < 0) watch_scan_en_rise = cycle;
      if (enables != '0) watch_error($sformatf("capture_en_o in cycle %0d before load 0", cycle));
      if (tick) begin
        if (watch_scan_en_rise < 0) begin
          watch_error($sformatf("first tick in cycle %0d before scan_en_o rose", cycle));
        end else begin
          watch_start_extra = int'(cycle - watch_scan_en_rise) - int'(PIPE_STAGES + cfg.settle + 2 +
                                                                       warm_cycles(0));
          if (watch_start_extra < 0) begin
            watch_error($sformatf("first tick of load 0 in cycle %0d, scan_en_o rose in cycle %0d",
                                  cycle, watch_scan_en_rise));
          end
        end
        watch_begin_load(0);
      end
    end
    WATCH_LOAD: begin
      if (tick) watch_tick();
      if (watch_se_q && !se) watch_end_load();
      else if (enables != '0) watch_error($sformatf("capture_en_o in cycle %0d inside load %0d", cycle,
                                                     watch_load));
    end
    WATCH_WINDOW: begin
      if (!se) begin
        watch_seen.push_back(enables);
      end else begin
        watch_se_rise = cycle;
        watch_check_window();
        watch_state = WATCH_SETTLE;
      end
    end
    WATCH_SETTLE: begin
      if (!se) watch_error($sformatf("se fell in cycle %0d before load %0d began", cycle, watch_load + 1));
      if (tick) begin
        extra = int'(cycle - watch_se_rise) - int'(cfg.settle + 2 + warm_cycles(watch_load + 1));
        if (extra < 0) begin
          watch_error($sformatf("load %0d began in cycle %0d, %0d cycles after se rose", watch_load + 1,
                                cycle, cycle - watch_se_rise));
        end
        watch_overhead.push_back(2 + extra);
        watch_begin_load(watch_load + 1);
      end
    end
    default: begin
      if (tick || enables != '0) watch_error($sformatf("scan activity in cycle %0d after the final unload",
                                                       cycle));
    end
  endcase
endfunction

function automatic int watch_stalls();
  int total = watch_start_extra > 0 ? watch_start_extra : 0;
  foreach (watch_overhead[i]) if (watch_overhead[i] > 2) total += watch_overhead[i] - 2;
  return total + int'(watch_held);
endfunction

// Every boundary of a complete session seen, STALLS against the monitor
task automatic watch_finish(bit exact, string label);
  bit [31:0]   stalls;
  int unsigned at_two = 0;
  int          worst = 0;
  int          measured = watch_stalls();
  watch_on = 0;
  apb.read_ok(REG_STALLS, stalls);
  foreach (watch_overhead[i]) begin
    if (watch_overhead[i] == 2) at_two++;
    if (watch_overhead[i] > worst) worst = watch_overhead[i];
  end
  tb_note($sformatf("%s: SE_PIPE %0d, %0d windows, overhead %0d of %0d boundaries at 2, worst %0d, %0d cycles held inside loads (%0d before the committed ticks), STALLS %0d",
                    label, PIPE_STAGES, watch_windows, at_two, watch_overhead.size(), worst,
                    watch_held, watch_near_end, stalls[15:0]));
  if (watch_windows != cfg.patterns() || watch_overhead.size() != cfg.patterns() || !watch_final) begin
    tb_error($sformatf("%s: %0d windows and %0d boundaries seen, final unload %0s, expected %0d patterns",
                       label, watch_windows, watch_overhead.size(), watch_final ? "seen" : "missing",
                       cfg.patterns()));
  end
  if (int'(stalls[15:0]) != (measured > 65535 ? 65535 : measured)) begin
    tb_error($sformatf("%s: STALLS %0d, the ports show %0d late cycles (%0d at the start, %0d inside loads)",
                       label, stalls[15:0], measured, watch_start_extra, watch_held));
  end
  if (exact) begin
    if (at_two != watch_overhead.size()) begin
      tb_error($sformatf("%s: per-pattern overhead up to %0d cycles, 2 expected at every boundary",
                         label, worst));
    end
    if (measured != 0) tb_error($sformatf("%s: %0d stall cycles in a session without stalls", label,
                                          measured));
  end
endtask

// A whole session with the monitor; exact asks for 2 cycles at every boundary
task automatic los_run(amb_session_cfg session, source_e source, bit exact, string label,
                       bit store_reads = 0);
  longint request_cycle;
  bit     posted;
  watch_start();
  prepare_session(session);
  watch_arm();
  start_session(source, request_cycle);
  if (store_reads) begin
    word_t word;
    apb.idle_max = 0;
    while (sm_busy) apb.store_read(rng.below(STORE_WORDS), word);
  end
  wait_result(session_limit(cfg), posted);
  if (!posted) begin
    watch_on = 0;
    return;
  end
  check_result(expected_result(0), source);
  check_complete_session();
  watch_finish(exact, $sformatf("%s [%s]", label, cfg.describe()));
endtask

// ============================================================================
// Launch-on-shift sessions
// ============================================================================

// d = 1 to 8 with one, several and all groups
task automatic test_los_groups();
  max_cycles = 4_000_000;
  need_pipeline();
  check_pipe_register();
  for (int unsigned divider = 0; divider < 4; divider++) begin
    for (int unsigned size = 0; size < 3; size++) begin
      amb_session_cfg session = los_cfg(2, 3, divider);
      foreach (session.k[g]) session.k[g] = rng.range(1, 4);
      session.group_enable = pick_groups(size);
      los_run(session, pick_source(), 1, $sformatf("groups %02h", session.group_enable));
    end
  end
endtask

// Split loads, reseeds on interval ends, masks on every pattern, k = 1 to 4
task automatic test_los_hold();
  max_cycles = 4_000_000;
  need_pipeline();
  for (int unsigned k = 1; k <= 4; k++) begin
    amb_session_cfg session = los_cfg(INTERVALS < 3 ? INTERVALS : 3, 4, k - 1);
    set_k(session, k);
    session.hold   = k % 2 == 1 ? CHAINS / 5 : CHAINS / 2;
    session.stride = rng.range(1, CHAINS - 1);

    // Period 3 puts a reseed on pattern 3, the last one of interval 0
    set_seeds(session, SEEDS < 4 ? SEEDS : 4, k <= 2 ? 3 : 1);
    session.pattern_mask_enable = 1;
    for (int unsigned p = 0; p < session.patterns(); p++) begin
      session.pmask_pattern.push_back(p);
      session.pmask_value.push_back(rng.chain_bits(20));
    end
    place_or_fail(session);
    los_run(session, pick_source(), 1, $sformatf("k=%0d held %0d of %0d", k, session.hold, CHAINS));
  end
endtask

// Stuck-at and launch-on-capture windows at se on every pipeline depth
task automatic test_se_pipe_modes();
  max_cycles = 4_000_000;
  check_pipe_register();
  for (int unsigned mode = 0; mode < 4; mode++) begin
    for (int unsigned divider = 0; divider < 4; divider += 3) begin
      amb_session_cfg session = base_cfg(2, 2);
      if (mode == 3 && PIPE_STAGES == 0) continue;
      set_capture(session, mode == 3 ? WINDOW_LOS : mode == 0 ? WINDOW_STUCK_AT : WINDOW_LOC);
      session.stagger      = mode == 2 || (mode == 0 && rng.chance(50));
      session.divider      = 2'(divider);
      session.settle       = mode == 3 ? rng.range(1, PIPE_STAGES) : rng.range(1, 5);
      session.dead         = rng.below(4);
      session.gap          = rng.below(4);
      session.group_enable = pick_groups(rng.below(3));
      set_k(session, rng.range(1, 4));
      los_run(session, pick_source(), 1, mode_name(capture_mode(session)));
    end
  end
endtask

task automatic test_keyon_los_short();
  amb_session_cfg session;
  max_cycles = 4_000_000;
  need_pipeline();
  session = keyon_los_cfg(INTERVALS < 8 ? INTERVALS : 8, 32);
  los_run(session, SRC_SM, 1, "key-on launch-on-shift");
endtask

// Use case 1 with launch-on-shift capture
task automatic test_keyon_los_full();
  int unsigned    intervals = INTERVALS < 64 ? INTERVALS : 64;
  amb_session_cfg session;
  max_cycles = 20_000_000;
  need_pipeline();
  session = keyon_los_cfg(intervals, 4096 / intervals);
  set_seeds(session, SEEDS < 16 ? SEEDS : 16, 256);
  los_run(session, SRC_SM, 1, "key-on launch-on-shift, 4,096 patterns");
  tb_note($sformatf("%0d patterns, %0d ticks checked", session.patterns(), sb_ticks));
endtask

// ============================================================================
// Configuration checks
// ============================================================================

// One refused start: the code logged, nothing at the ports
task automatic refused_start(amb_session_cfg session, int unsigned code, string label);
  longint         request_cycle;
  bit             posted;
  int unsigned    count;
  bit [31:0]      entries[ERR_DEPTH];
  source_e        source = pick_source();
  longint         active_before;
  watch_start();
  clear_results();
  prepare_session(session, 0);
  golden.delete();
  pmu.requests = 0;
  bench.tile.clear_counts();
  active_before = watch_tile_active;
  start_session(source, request_cycle);
  sb_active = 0;
  wait_result(2000, posted);
  if (watch_tile_active != active_before || pmu.requests != 0 || bench.tile.quiesce_requests != 0) begin
    tb_error($sformatf("%s: a port was asserted in cycle %0d for a refused start", label,
                       watch_tile_active));
  end
  check_result(expected_result(1), source);
  read_error_log(count, entries);
  if (count != 1 || entries[0][7:0] != ERR_CONFIG || entries[0][31:16] != code) begin
    tb_error($sformatf("%s: %0d log entries, first %08h, expected ERR_CONFIG with check %0d", label,
                       count, entries[0], code));
  end else begin
    tb_note($sformatf("%s refused with check %0d", label, code));
  end
endtask

task automatic test_los_config();
  amb_session_cfg session;
  max_cycles = 2_000_000;
  check_pipe_register();

  // Both capture bits, also ahead of the pipeline and settle checks
  session = los_cfg(1, 2, 0);
  session.double_pulse = 1;
  refused_start(session, CHECK_CAPTURE_MODE, "DOUBLE_PULSE with LAUNCH_ON_SHIFT");
  session = los_cfg(1, 2, 0);
  session.double_pulse = 1;
  session.stagger      = 1;
  session.settle       = PIPE_STAGES + 1;
  refused_start(session, CHECK_CAPTURE_MODE, "DOUBLE_PULSE with LAUNCH_ON_SHIFT, STAGGER and a long settle");

  // An earlier check still comes first
  session = los_cfg(1, 2, 0);
  session.double_pulse = 1;
  session.settle       = 0;
  refused_start(session, CHECK_SETTLE, "SETTLE 0 with both capture bits");

  if (PIPE_STAGES == 0) begin
    session = los_cfg(1, 2, 0);
    refused_start(session, CHECK_LOS_PIPE, "launch-on-shift without stages");
    session = los_cfg(1, 2, 0);
    session.settle  = 3;
    session.stagger = 1;
    refused_start(session, CHECK_LOS_PIPE, "launch-on-shift without stages, STAGGER and SETTLE 3");
  end else begin
    session = los_cfg(1, 2, 0);
    session.settle = PIPE_STAGES + 1;
    refused_start(session, CHECK_LOS_SETTLE, $sformatf("launch-on-shift with SETTLE %0d", PIPE_STAGES + 1));
    session = los_cfg(1, 2, 0);
    session.settle  = 15;
    session.stagger = 1;
    refused_start(session, CHECK_LOS_SETTLE, "launch-on-shift with SETTLE 15 and STAGGER");
    session = los_cfg(1, 2, 0);
    session.stagger = 1;
    refused_start(session, CHECK_LOS_STAGGER, "launch-on-shift with STAGGER");
  end

  // The launch-on-shift checks leave the other modes alone
  clear_results();
  session = base_cfg(1, 2);
  set_capture(session, WINDOW_LOC);
  session.stagger = 1;
  session.settle  = PIPE_STAGES + 1;
  los_run(session, pick_source(), 1, "launch-on-capture with STAGGER and SETTLE above SE_PIPE");
  if (PIPE_STAGES > 0) begin
    clear_results();
    los_run(los_cfg(2, 2, rng.below(4)), pick_source(), 1, "launch-on-shift after the refusals");
  end
endtask

// ============================================================================
// Abort and reset in the launch window
// ============================================================================

// TDR command with TCK stopped low before Update-DR until cycle tdr_resume,
// which a TAP allows in any state, so that the update falls in a set cycle
longint tdr_resume;
bit     tdr_holding;
bit     tdr_updated;
bit     tdr_busy;
longint tdr_update_cycle;

task automatic tdr_scan_held(input bit [TDR_BITS-1:0] value);
  tdr_busy = 1;
  tck_rise();
  repeat (tap_lag) @(negedge clk);
  tdr_select <= 1'b1;
  capture_dr <= 1'b1;
  tck_fall();
  tck_rise();
  repeat (tap_lag) @(negedge clk);
  capture_dr <= 1'b0;
  shift_dr   <= 1'b1;
  for (int unsigned i = 0; i < TDR_BITS; i++) begin
    tck_fall();
    tdi <= value[i];
    repeat (tck_half) @(negedge clk);
    tck <= 1'b1;
  end
  repeat (tap_lag) @(negedge clk);
  shift_dr <= 1'b0;
  tck_fall();
  tdr_holding = 1;
  while (tdr_resume < 0 || cycle < tdr_resume) @(negedge clk);
  tdr_holding = 0;
  tck_rise();
  repeat (tap_lag) @(negedge clk);
  update_dr <= 1'b1;
  tck_fall();
  tdr_update_cycle = cycle;
  tdr_updated      = 1;
  tck_rise();
  repeat (tap_lag) @(negedge clk);
  update_dr  <= 1'b0;
  tdr_select <= 1'b0;
  tck_fall();
  tdr_busy = 0;
endtask

// Cycles from the restart of TCK to the Update-DR falling edge
function automatic int unsigned tdr_resume_lag();
  return 2 * tck_half + tap_lag;
endfunction

// Returns once the abort command waits in front of Update-DR
task automatic tdr_abort_armed();
  while (tdr_busy) @(negedge clk);
  tdr_resume  = -1;
  tdr_holding = 0;
  tdr_updated = 0;
  fork
    tdr_scan_held({1'b0, 1'b1, REG_CTRL, 32'h2});
  join_none
  while (!tdr_holding) @(negedge clk);
endtask

// Abort from one source whose request falls in cycle target exactly. For the
// TDR the measured lag from Update-DR to the request is used.
task automatic abort_at(source_e source, longint target, int tdr_lag, output longint request_cycle);
  checkers.window_checks = 0;
  watch_on = 0;
  case (source)
    SRC_SM: begin
      while (cycle < target) @(negedge clk);
      abort_here(request_cycle);
    end
    SRC_TDR: begin
      tdr_resume = target - tdr_lag - tdr_resume_lag();
      while (!tdr_updated) @(negedge clk);
      request_cycle       = tdr_update_cycle + tdr_lag;
      checkers.quiet_from = request_cycle + 2;
      tester.quiet_from   = request_cycle + 2;
      chan_quiet_from     = request_cycle + 2;
      sig_stop            = request_cycle;
    end
    default: begin
      // The write's setup phase is the cycle after the call, its last cycle two later
      apb.idle_max = 0;
      while (cycle < target - 3) @(negedge clk);
      abort_session(SRC_APB, request_cycle);
    end
  endcase
  if (request_cycle != target) begin
    tb_error($sformatf("abort from source %0d meant for cycle %0d was requested in cycle %0d", source,
                       target, request_cycle));
  end
endtask

// First cycle from the given one without a tick
task automatic first_idle_tick(longint from, output longint idle);
  while (cycle < from) @(negedge clk);
  while (|chain_shift_en && sm_busy) @(negedge clk);
  idle = cycle;
endtask

// Abort outcome: enables low from the second cycle, idle within 64, incomplete
task automatic abort_outcome(source_e start_source, source_e abort_source, longint request_cycle,
                             string where);
  longint idle_cycle;
  bit     posted;
  wait_idle(200, idle_cycle);
  if (idle_cycle - request_cycle > 64) begin
    tb_error($sformatf("idle %0d cycles after an abort in the %s, limit 64", idle_cycle - request_cycle,
                       where));
  end
  if (watch_last_active > request_cycle + 1) begin
    tb_error($sformatf("scan_en_o or an enable high in cycle %0d after an abort requested in cycle %0d in the %s",
                       watch_last_active, request_cycle, where));
  end
  if (|capture_en) tb_error($sformatf("capture enable left asserted after an abort in the %s", where));
  wait_result(100, posted);
  check_early_result(start_source);
  expect_logged(ERR_ABORT, abort_source);
  if (bench.tile.reset_requests != 1) tb_error($sformatf("an abort in the %s did not reset the tile", where));
endtask

// Cycle of a launch-on-shift window, counted from the launch tick
function automatic string window_cycle_name(amb_session_cfg session, int offset);
  int dead = int'(session.dead);
  int settle = int'(session.settle);
  if (offset < 0) return $sformatf("cycle %0d before the launch", -offset);
  if (offset == 0) return "launch tick";
  if (offset == 1) return "capture";
  if (offset <= 1 + dead) return $sformatf("dead cycle %0d", offset - 1);
  if (offset <= 1 + dead + settle) return $sformatf("settle cycle %0d", offset - 1 - dead);
  return $sformatf("boundary cycle %0d", offset - 1 - dead - settle);
endfunction

function automatic bit tick_seen_in(longint when);
  foreach (watch_ticks_seen[i]) if (watch_ticks_seen[i] == when) return 1;
  return 0;
endfunction

// Session whose loads are long enough to see the launch coming
function automatic amb_session_cfg abort_cfg(int unsigned divider);
  amb_session_cfg session = los_cfg(2, 3, divider);
  session.length = MAX_LEN < 48 ? MAX_LEN : 48;
  if (session.length < BASE_LENGTH) session.length = BASE_LENGTH;
  session.settle = PIPE_STAGES > 1 ? PIPE_STAGES : 1;
  session.dead   = 2;
  return session;
endfunction

// Launch tick of load, from a tick at least lead cycles before it
task automatic predict_launch(amb_session_cfg session, int unsigned load, int unsigned lead,
                              output longint launch);
  int unsigned period = session.shift_period();
  int unsigned back = (lead + period - 1) / period;
  if (back > session.length - 1) back = session.length - 1;
  wait_load(load, session.length - 1 - back);
  if (sb_load != int'(load) || sb_index != int'(session.length - 1 - back)) begin
    tb_error($sformatf("tick %0d of load %0d not seen", session.length - 1 - back, load));
  end
  launch = cycle + back * period;
endtask

// Lag from the Update-DR edge to the request, measured against an APB abort
// in the middle of a load at d = 1
task automatic measure_tdr_lag(output int lag);
  amb_session_cfg session;
  longint         request_cycle;
  longint         idle;
  longint         launch;
  longint         apb_idle;
  int             apb_delay;
  source_e        start_source = SRC_SM;

  session = abort_cfg(0);
  prepare_session(session);
  start_session(start_source, request_cycle);
  predict_launch(session, 1, session.length - 2, launch);
  abort_at(SRC_APB, cycle + 8, 0, request_cycle);
  first_idle_tick(request_cycle, apb_idle);
  apb_delay = int'(apb_idle - request_cycle);
  abort_outcome(start_source, SRC_APB, request_cycle, "middle of load 1");
  if (apb_delay < 1 || apb_delay > 2) begin
    tb_error($sformatf("ticks stopped %0d cycles after an APB abort, 1 or 2 expected", apb_delay));
  end

  session = abort_cfg(0);
  clear_results();
  prepare_session(session);
  tdr_abort_armed();
  start_session(start_source, request_cycle);
  predict_launch(session, 1, session.length - 2, launch);
  checkers.window_checks = 0;
  tdr_resume = cycle + 2;
  while (!tdr_updated) @(negedge clk);
  first_idle_tick(tdr_update_cycle, idle);
  lag = int'(idle - tdr_update_cycle) - apb_delay;
  tb_note($sformatf("ticks stop %0d cycles after an APB abort; a TDR abort is requested %0d cycles after Update-DR",
                    apb_delay, lag));
  if (lag < 0 || lag > int'(TDR_LAG_LIMIT)) begin
    tb_error($sformatf("TDR abort lag %0d cycles, outside 0 to %0d", lag, TDR_LAG_LIMIT));
    lag = 0;
  end
  if (idle < launch) begin
    checkers.quiet_from = tdr_update_cycle + lag + 2;
    abort_outcome(start_source, SRC_TDR, tdr_update_cycle + lag, "middle of load 1");
  end else begin
    tb_error("the TDR abort missed load 1");
  end
  clear_results();
endtask

task automatic los_reset_in_cycle(longint target);
  while (cycle < target - 1) @(negedge clk);
  @(posedge clk);
  #(reset_phase());
  rst_n = 1'b0;
  #1;
  if (scan_en || (|chain_shift_en) || (|capture_en) || test_mode || isolate || chan_in_req) begin
    tb_error($sformatf("scan or tile outputs still high just after rst_ni fell in cycle %0d", cycle));
  end
  run_model.reset();
  gold_model.reset();
  sb_active = 0;
  watch_on = 0;
  checkers.window_checks = 0;
  checkers.quiet_from = -1;
  tester.disarm();
  @(posedge clk);
  repeat (rng.range(1, 4)) @(negedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
endtask

// Every cycle from before the fall of scan_en_o to the next load, one abort
// per session and source, then rst_ni in the launch, capture, dead and settle
task automatic test_los_abort_window();
  amb_session_cfg session;
  int             tdr_lag;
  int             first_offset = -int'(PIPE_STAGES);
  int             last_offset;
  longint         request_cycle;
  longint         launch;
  source_e        sources[3] = '{SRC_SM, SRC_APB, SRC_TDR};
  max_cycles = 8_000_000;
  need_pipeline();
  watch_start();
  bench.tile.reset_latency_min = 1;
  bench.tile.reset_latency_max = 12;
  measure_tdr_lag(tdr_lag);

  session     = abort_cfg(0);
  last_offset = int'(session.dead + session.settle) + 3;
  for (int offset = first_offset; offset <= last_offset; offset++) begin
    foreach (sources[s]) begin
      string   where;
      source_e start_source = SRC_APB;
      int      lead;
      session = abort_cfg(offset % 2 == 0 ? 0 : rng.below(3));
      clear_results();
      prepare_session(session);
      if (sources[s] == SRC_TDR) tdr_abort_armed();
      start_session(start_source, request_cycle);

      // Enough notice for the APB write or the restart of TCK
      lead = 8 + int'(PIPE_STAGES) + (sources[s] == SRC_TDR ? tdr_lag + int'(tdr_resume_lag()) : 0);
      predict_launch(session, 1, lead, launch);
      abort_at(sources[s], launch + offset, tdr_lag, request_cycle);
      where = window_cycle_name(session, offset);
      abort_outcome(start_source, sources[s], request_cycle, $sformatf("%s of load 1 (d=%0d)", where,
                                                                       session.shift_period()));
      if (offset >= 0 && !tick_seen_in(launch)) begin
        tb_error($sformatf("no launch tick in cycle %0d as predicted", launch));
      end
      tb_note($sformatf("abort from source %0d in the %s of load 1, d=%0d", sources[s], where,
                        session.shift_period()));
    end
  end

  // rst_ni alone in the launch, the capture, the last dead and the last settle cycle
  for (int unsigned n = 0; n < 4; n++) begin
    int offset = n == 0 ? 0 : n == 1 ? 1 : n == 2 ? 1 + int'(session.dead) :
                 1 + int'(session.dead + session.settle);
    session = abort_cfg(rng.below(2));
    clear_results();
    prepare_session(session);
    start_session(SRC_APB, request_cycle);
    predict_launch(session, 2, 4, launch);
    los_reset_in_cycle(launch + offset);
    check_after_reset(session);
    tb_note($sformatf("rst_ni in the %s of load 2", window_cycle_name(session, offset)));
  end
  los_run(los_cfg(2, 3, 0), SRC_SM, 1, "launch-on-shift after the resets");
endtask

// ============================================================================
// Top-up and the signature queue
// ============================================================================

// Cycles of one pattern free of slices, with a launch-on-shift window
function automatic int unsigned los_free_cycles(amb_session_cfg session);
  int unsigned cycles = (session.warmup() + session.length - 1) * session.shift_period() + 1 +
                        1 + session.dead + session.settle + 2;
  return session.topup ? cycles - session.length : cycles;
endfunction

// Encoded cubes from the pins and from the store under APB reads, then
// interval signatures longer than a pattern so that the queue holds ticks
task automatic test_los_topup();
  int unsigned tried;
  int unsigned encoded;
  max_cycles = 8_000_000;
  need_pipeline();
  for (int unsigned n = 0; n < 4; n++) begin
    bit             from_store = n >= 2;
    amb_session_cfg session = topup_cfg(2, 2, n % 2, n % 2 == 0 ? CHANNEL_LIMIT : random_channels(),
                                        from_store);
    set_capture(session, WINDOW_LOS);
    session.settle = PIPE_STAGES > 1 ? rng.range(1, PIPE_STAGES) : 1;
    session.dead   = rng.below(3);
    solve_cubes(session, tried, encoded);
    if (encoded < session.patterns()) return;
    los_run(session, pick_source(), 0, from_store ? "cubes from the store under APB reads" :
                                                    "cubes from the pins", from_store);
    if (care_checked == 0) tb_error("no care bit was checked");
    tb_note($sformatf("C=%0d: %0d care bits checked, %0d wrong", session.channels, care_checked,
                      care_errors));
    cares.delete();
  end

  // Intervals of one pattern, BIST and top-up from both sources
  for (int unsigned n = 0; n < 3; n++) begin
    amb_session_cfg session;
    int unsigned    intervals = INTERVALS < 8 ? INTERVALS : 8;
    bit             starved;
    if (n == 0) session = los_cfg(intervals, 1, 0);
    else session = topup_cfg(intervals, 1, 0, random_channels(), n == 2);
    set_capture(session, WINDOW_LOS);
    session.settle     = 1;
    session.dead       = 0;
    session.sig_unload = 1;
    starved = SIG_WORDS > los_free_cycles(session);
    los_run(session, pick_source(), 0, $sformatf("signature queue, %0d words in %0d free cycles",
                                                 SIG_WORDS, los_free_cycles(session)));
    if (starved && watch_near_end == 0) begin
      tb_error("the signature queue never held back the tick before the committed ones");
    end
    if (starved && session_stalls == 0) tb_error("STALLS did not count the held ticks");
  end
endtask

// Both channel sources keep up with one word per tick at every divider, with
// the committed ticks at the end of each load
task automatic test_los_topup_throughput();
  max_cycles = 8_000_000;
  need_pipeline();
  for (int unsigned divider = 0; divider < 4; divider++) begin
    for (int unsigned from_store = 0; from_store < 2; from_store++) begin
      amb_session_cfg session = topup_cfg(2, 2, divider, CHANNEL_LIMIT, from_store);
      set_capture(session, WINDOW_LOS);
      session.settle = PIPE_STAGES > 1 ? rng.range(1, PIPE_STAGES) : 1;
      session.dead   = rng.below(3);
      los_run(session, pick_source(), 1, from_store ? "throughput from the store under APB reads" :
                                                      "throughput from the pins", from_store);
    end
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_los_test(string name);
  case (name)
    "los_groups":           test_los_groups();
    "los_hold":             test_los_hold();
    "los_config":           test_los_config();
    "los_abort_window":     test_los_abort_window();
    "los_topup":            test_los_topup();
    "los_topup_throughput": test_los_topup_throughput();
    "se_pipe_modes":        test_se_pipe_modes();
    "keyon_los_short":      test_keyon_los_short();
    "keyon_los_full":       test_keyon_los_full();
    default:                tb_error($sformatf("unknown test %s", name));
  endcase
endtask
