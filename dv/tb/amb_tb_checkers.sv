// ============================================================================
// amb_tb_checkers.sv : port-level rules, invariants and coverage
// ============================================================================

module amb_tb_checkers
  import amb_pkg::*;
  import amb_tb_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input longint              cycle_i,
  input logic                quiesce_req_i,
  input logic                quiesce_ack_i,
  input logic                isolate_i,
  input logic                test_mode_i,
  input logic                tile_reset_req_i,
  input logic                tile_reset_ack_i,
  input logic                pwr_req_i,
  input logic                pwr_grant_i,
  input logic [PWR_UNITS_W-1:0] pwr_units_i,
  input logic                pwr_active_i,
  input logic                scan_en_i,
  input logic                se_i,
  input logic [CHAINS-1:0]   scan_in_i,
  input logic [CHAINS-1:0]   chain_shift_en_i,
  input logic [GROUPS-1:0]   capture_en_i,
  input logic                chan_in_req_i,
  input logic [CHANNELS-1:0] chan_out_i,
  input logic                chan_out_valid_i,
  input logic                chan_sig_i,
  input logic                sm_busy_i,
  input logic                sm_done_i,
  input logic                sm_pass_i,
  input logic                sm_fail_i,
  input logic                sm_error_i,
  input logic [7:0]          sm_fail_interval_i,
  input logic [2:0]          sm_source_i,
  input logic                sm_refused_i,
  input logic                irq_i,
  input logic                tdo_i,
  input logic                pready_i,
  input logic                pslverr_i,
  input logic [31:0]         prdata_i
);

  // ==========================================================================
  // Session knobs, set by the test before each start
  // ==========================================================================

  amb_session_cfg cfg;
  bit             window_checks = 0;
  longint         quiet_from    = -1;

  // Bisection run: no tick is held for the signature queue, and the last
  // load of the replay in progress (set at its first tick) ends like a final
  // unload, after which load 0 of the next replay starts afresh
  bit             run_mode   = 0;
  int             replay_end = -1;
  longint         replay_gaps[$];
  int unsigned    replays_ended;

  // Measurements of the current session
  int             overhead[$];
  int unsigned    boundaries;
  int unsigned    windows_checked;
  int unsigned    held_cycles;
  int             start_gap;

  // ==========================================================================
  // Concurrent rules
  // ==========================================================================

  // The scan cells see se, SE_PIPE cycles behind scan_en_o
  property no_capture_in_shift;
    @(posedge clk_i) disable iff (!rst_ni) (|capture_en_i) |-> !se_i;
  endproperty
  assert_no_capture_in_shift : assert property (no_capture_in_shift)
    else tb_error("capture_en_o high while se is high");

  property shift_needs_se;
    @(posedge clk_i) disable iff (!rst_ni) (|chain_shift_en_i) |-> se_i;
  endproperty
  assert_shift_needs_se : assert property (shift_needs_se)
    else tb_error("chain_shift_en_o high while se is low");

  property scan_needs_test_mode;
    @(posedge clk_i) disable iff (!rst_ni)
      (scan_en_i || (|capture_en_i) || (|chain_shift_en_i)) |-> test_mode_i;
  endproperty
  assert_scan_needs_test_mode : assert property (scan_needs_test_mode)
    else tb_error("scan activity while test_mode_o is low");

  property test_mode_after_isolate;
    @(posedge clk_i) disable iff (!rst_ni) $rose(test_mode_i) |-> $past(isolate_i);
  endproperty
  assert_test_mode_after_isolate : assert property (test_mode_after_isolate)
    else tb_error("test_mode_o rose without isolate_o in the cycle before");

  property result_one_hot;
    @(posedge clk_i) disable iff (!rst_ni) !(sm_pass_i && sm_fail_i);
  endproperty
  assert_result_one_hot : assert property (result_one_hot)
    else tb_error("sm_pass_o and sm_fail_o both high");

  property chan_out_zero_when_idle;
    @(posedge clk_i) disable iff (!rst_ni) !chan_out_valid_i |-> (chan_out_i == '0) && !chan_sig_i;
  endproperty
  assert_chan_out_zero_when_idle : assert property (chan_out_zero_when_idle)
    else tb_error("chan_out_o not zero while chan_out_valid_o is low");

  property refused_one_cycle;
    @(posedge clk_i) disable iff (!rst_ni) sm_refused_i |=> !sm_refused_i;
  endproperty
  assert_refused_one_cycle : assert property (refused_one_cycle)
    else tb_error("sm_refused_o high for more than one cycle");

  // Between two ticks scan_in_o changes at most once
  int unsigned scan_in_changes;
  logic [CHAINS-1:0] scan_in_q;

  always @(negedge clk_i) begin
    if (!rst_ni || !sm_busy_i) begin
      scan_in_changes = 0;
    end else begin
      if (scan_in_i != scan_in_q) scan_in_changes++;
      if (|chain_shift_en_i) begin
        if (scan_in_changes > 1) begin
          tb_error($sformatf("scan_in_o changed %0d times since the previous tick", scan_in_changes));
        end
        scan_in_changes = 0;
      end
    end
    scan_in_q = scan_in_i;
  end

  // ==========================================================================
  // Four-phase handshakes
  // ==========================================================================

  typedef struct {
    string name;
    bit    ack_seen;
    bit    low_sampled;
    logic  req_q;
  } hs_state_t;

  hs_state_t hs[3];

  initial begin
    hs[0].name = "pwr_req_o";
    hs[1].name = "quiesce_req_o";
    hs[2].name = "tile_reset_req_o";
  end

  // Acknowledge levels at the last rising edge, which is where the block's
  // synchronizers sample them, and whether rst_ni was high there
  logic [2:0] ack_sample;
  logic       sample_out_of_reset;

  always @(posedge clk_i) begin
    ack_sample          = {tile_reset_ack_i, quiesce_ack_i, pwr_grant_i};
    sample_out_of_reset = rst_ni;
  end

  // A request may rise only after an edge that sampled its acknowledge low
  // since the request last fell or rst_ni rose. The sample of the edge at
  // which the request rises is too late to count.
  function automatic void check_handshake(int index, logic req, logic ack);
    if (req && !hs[index].req_q && ack) begin
      tb_error($sformatf("%s rose while its acknowledge was still high", hs[index].name));
    end else if (req && !hs[index].req_q && !hs[index].low_sampled) begin
      tb_error($sformatf("%s rose in cycle %0d before its acknowledge was sampled low", hs[index].name,
                         cycle_i));
    end
    if (req) hs[index].low_sampled = 0;
    else if (sample_out_of_reset && !ack_sample[index]) hs[index].low_sampled = 1;
    if (req && ack) hs[index].ack_seen = 1;
    if (!req && hs[index].req_q && !hs[index].ack_seen) begin
      tb_error($sformatf("%s withdrawn before its acknowledge", hs[index].name));
    end
    if (req && !hs[index].req_q) hs[index].ack_seen = 0;
    hs[index].req_q = req;
  endfunction

  // ==========================================================================
  // Reset values and abort quiet time
  // ==========================================================================

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      if (quiesce_req_i || isolate_i || test_mode_i || tile_reset_req_i || pwr_req_i ||
          scan_en_i || (|scan_in_i) || (|chain_shift_en_i) || (|capture_en_i) || chan_in_req_i ||
          (|chan_out_i) || chan_out_valid_i || chan_sig_i || sm_busy_i || sm_done_i || sm_pass_i ||
          sm_fail_i || sm_error_i || (|sm_fail_interval_i) || (|sm_source_i) || sm_refused_i ||
          irq_i || tdo_i || pready_i || pslverr_i || (|prdata_i)) begin
        tb_error("an output is not zero while rst_ni is low");
      end
      foreach (hs[i]) begin
        hs[i].req_q       = 1'b0;
        hs[i].low_sampled = 0;
      end
    end else begin
      check_handshake(0, pwr_req_i, pwr_grant_i);
      check_handshake(1, quiesce_req_i, quiesce_ack_i);
      check_handshake(2, tile_reset_req_i, tile_reset_ack_i);
    end

    if (quiet_from >= 0 && cycle_i >= quiet_from && rst_ni) begin
      if (scan_en_i || (|chain_shift_en_i) || (|capture_en_i)) begin
        tb_error($sformatf("scan enables still high %0d cycles after the abort request",
                           cycle_i - quiet_from + 2));
        quiet_from = -1;
      end else if (cycle_i >= quiet_from + SE_PIPE && se_i) begin
        tb_error($sformatf("se still high %0d cycles after the abort request, SE_PIPE %0d",
                           cycle_i - quiet_from + 2, SE_PIPE));
        quiet_from = -1;
      end
      if (!sm_busy_i) quiet_from = -1;
    end
  end

  // ==========================================================================
  // Power cost and activity
  // ==========================================================================

  // The grant reaches the sequencer through two flops and is checked two
  // cycles before the tick it allows, so the pause rule takes the port level
  // of the four cycles up to that check and one cycle either side of them.
  localparam int unsigned GRANT_HISTORY = 6;

  logic [  PWR_UNITS_W-1:0] power_units_q;
  logic                     power_req_q;
  logic                     power_active_q;
  logic                     power_se_q;
  logic                     power_busy_q;
  logic [GRANT_HISTORY-1:0] grant_history;
  bit                       power_open;
  bit                       grant_seen;
  bit                       power_armed;
  bit                       power_counting;
  bit                       power_ended;
  bit                       pause_due;
  bit                       load_begun;
  longint                   power_se_rise;
  longint unsigned          power_ticks;
  int unsigned              costs_checked;
  int unsigned              ends_checked;
  int unsigned              pauses_checked;

  // Shift ticks of a whole session at the ports, warm-up ticks excluded
  function automatic longint unsigned session_ticks();
    longint unsigned loads = longint'(cfg.patterns()) + 1;
    return loads * cfg.length + (cfg.split_loads() ? 2 * cfg.length : 0);
  endfunction

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      if (pwr_units_i != '0 || pwr_active_i) tb_error("pwr_units_o or pwr_active_o not zero in reset");
      power_units_q  = '0;
      power_req_q    = 1'b0;
      power_active_q = 1'b0;
      power_se_q     = 1'b0;
      power_busy_q   = 1'b0;
      grant_history  = '0;
      power_open     = 0;
      grant_seen     = 0;
      power_counting = 0;
      power_ended    = 0;
      pause_due      = 0;
      load_begun     = 0;
    end else begin
      bit tick;
      bit scan;
      tick = |chain_shift_en_i;
      scan = tick || (|capture_en_i);

      // Session start, checked against the knobs only when the test armed it
      if (sm_busy_i && !power_busy_q) begin
        power_counting = power_armed;
        power_armed    = 0;
        power_ticks    = 0;
        power_ended    = 0;
        pause_due      = 0;
      end

      // Cost held from the cycle before the request until the handshake ends
      if (pwr_units_i != power_units_q && (power_open || pwr_req_i)) begin
        tb_error($sformatf("pwr_units_o changed from %0d to %0d while the power handshake is open",
                           power_units_q, pwr_units_i));
      end
      if (pwr_req_i && !power_req_q && power_counting) begin
        costs_checked++;
        if (pwr_units_i != cfg.pwr_units) begin
          tb_error($sformatf("pwr_units_o %0d when pwr_req_o rose, the session costs %0d",
                             pwr_units_i, cfg.pwr_units));
        end
      end

      // Activity inside the granted loads only
      if (pwr_active_i && !pwr_req_i) tb_error("pwr_active_o high while pwr_req_o is low");
      if (pwr_active_i && !test_mode_i) tb_error("pwr_active_o high while test_mode_o is low");
      if (scan && !pwr_active_i) tb_error("shift or capture enable high while pwr_active_o is low");
      if (pwr_active_i && !power_active_q) begin
        if (!grant_seen) tb_error("pwr_active_o rose before the grant of the request was seen");
        if (power_counting && !cfg.topup && !tick) begin
          tb_error("pwr_active_o rose outside the first tick of a load");
        end
        if (power_counting && cfg.topup && (!se_i || (|capture_en_i))) begin
          tb_error("pwr_active_o rose outside a load of the top-up session");
        end
      end

      // Low from the cycle after the last tick of the final unload
      if (power_ended && pwr_active_i) tb_error("pwr_active_o high after the final unload");
      // Low between the replays of a bisection run, from the cycle after the
      // last tick of a replay to the first tick of the next
      if (window_checks && run_mode && replays_ended > 0 && mon_state == MON_IDLE && !tick &&
          pwr_active_i) begin
        tb_error("pwr_active_o high after the last load of a replay");
      end
      if (tick && power_counting && !run_mode) begin
        power_ticks++;
        if (power_ticks == session_ticks()) begin
          power_ended = 1;
          ends_checked++;
        end
      end

      // Low through a pause: the grant was low at the check before the next
      // load, in the cycle that the load's first tick would have taken
      if (se_i && !power_se_q) begin
        power_se_rise = cycle_i;
        load_begun    = 0;
      end
      if (tick) begin
        load_begun = 1;
        pause_due  = 0;
      end
      if (pwr_grant_i) pause_due = 0;
      if (power_counting && se_i && !load_begun && !tick && !pwr_grant_i && grant_history == '0 &&
          cycle_i == power_se_rise + cfg.settle + 2) begin
        pause_due = 1;
        pauses_checked++;
      end
      if (pause_due && pwr_active_i) tb_error("pwr_active_o high in a grant pause");

      if (pwr_req_i) power_open = 1;
      else if (!pwr_grant_i) power_open = 0;
      if (!pwr_req_i) grant_seen = 0;
      else if (pwr_grant_i) grant_seen = 1;
      grant_history  = {grant_history[GRANT_HISTORY-2:0], pwr_grant_i};
      power_units_q  = pwr_units_i;
      power_req_q    = pwr_req_i;
      power_active_q = pwr_active_i;
      power_se_q     = se_i;
      power_busy_q   = sm_busy_i;
    end
  end

  final begin
    $display("INFO power: %0d request costs, %0d session ends and %0d grant pauses checked",
             costs_checked, ends_checked, pauses_checked);
  end

  // ==========================================================================
  // Capture window
  // ==========================================================================

  // Settle before a capture: after a change of se in stuck-at and
  // launch-on-capture, after the fall of scan_en_o in launch-on-shift
  localparam int unsigned AGE_LIMIT = 1000;

  int unsigned since_se_change;
  int unsigned since_port_fall;
  logic        settle_se_q;
  logic        settle_port_q;
  logic        settle_tick_q;

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      since_se_change = 0;
      since_port_fall = AGE_LIMIT;
      settle_se_q     = 1'b0;
      settle_port_q   = 1'b0;
      settle_tick_q   = 1'b0;
    end else begin
      if (se_i != settle_se_q) since_se_change = 0;
      else if (since_se_change < AGE_LIMIT) since_se_change++;
      if (settle_port_q && !scan_en_i) since_port_fall = 0;
      else if (since_port_fall < AGE_LIMIT) since_port_fall++;

      if ((|capture_en_i) && cfg != null) begin
        if (cfg.launch_on_shift) begin
          if (since_port_fall < cfg.settle) begin
            tb_error($sformatf("launch-on-shift capture %0d cycles after scan_en_o fell, SETTLE is %0d",
                               since_port_fall, cfg.settle));
          end
          if (!settle_se_q || !settle_tick_q) begin
            tb_error($sformatf("launch-on-shift capture in cycle %0d, the cycle before has se %0b and tick %0b",
                               cycle_i, settle_se_q, settle_tick_q));
          end
          if (capture_en_i != cfg.group_enable[GROUPS-1:0]) begin
            tb_error($sformatf("launch-on-shift capture on groups %0h, enabled %0h", capture_en_i,
                               cfg.group_enable[GROUPS-1:0]));
          end
        end else if (since_se_change < cfg.settle) begin
          tb_error($sformatf("capture_en_o %0d cycles after a change of se, SETTLE is %0d",
                             since_se_change, cfg.settle));
        end
        if ((capture_en_i & ~cfg.group_enable[GROUPS-1:0]) != 0) begin
          tb_error($sformatf("capture_en_o %0h reaches a group that is not enabled", capture_en_i));
        end
      end
      settle_se_q   = se_i;
      settle_port_q = scan_en_i;
      settle_tick_q = |chain_shift_en_i;
    end
  end

  // Load boundaries and the window between them, at se
  typedef enum {
    MON_IDLE,
    MON_LOAD,
    MON_WINDOW
  } mon_state_e;

  mon_state_e  mon_state;
  logic        se_mon_q;
  longint      load_first_tick;
  longint      last_tick;
  longint      fall_cycle;
  int unsigned load_ticks;
  int unsigned load_index;
  bit          load_split;
  chain_vec_t  load_shifted;
  int unsigned unshifted_run[CHAINS];
  group_vec_t  window_seen[$];
  longint      rise_cycle;

  int unsigned load_held;
  longint      se_rise;

  function automatic void start_session_monitor();
    power_armed = 1;
    overhead.delete();
    replay_gaps.delete();
    replay_end      = -1;
    replays_ended   = 0;
    boundaries      = 0;
    windows_checked = 0;
    held_cycles     = 0;
    load_held       = 0;
    start_gap       = -1;
    se_rise         = -1;
    mon_state       = MON_IDLE;
    load_index      = 0;
    foreach (unshifted_run[c]) unshifted_run[c] = 0;
  endfunction

  function automatic int unsigned ticks_of_load(int unsigned load);
    if (cfg.split_loads() && (load == 0 || load == cfg.patterns())) return 2 * cfg.length;
    return cfg.length;
  endfunction

  function automatic bit ends_scan(int unsigned load);
    return load == cfg.patterns() || (run_mode && int'(load) == replay_end);
  endfunction

  // The last ticks of a load are committed once scan_en_o has fallen
  function automatic bit committed(int unsigned load, int unsigned tick);
    return tick + cfg.committed_ticks(ends_scan(load)) >= ticks_of_load(load);
  endfunction

  // A top-up tick waits for its channel word, and the last tick of a load
  // that ends an interval waits for room in the signature queue. Committed
  // ticks pass their waits to the tick before them.
  function automatic bit hold_allowed(int unsigned load, int unsigned tick);
    int unsigned first_committed = ticks_of_load(load) - cfg.committed_ticks(ends_scan(load));
    if (committed(load, tick)) return 0;
    if (cfg.topup) return 1;
    if (run_mode) return 0;
    return cfg.sig_unload && load >= 1 && load % cfg.interval_length == 0 &&
           tick + 1 == first_committed;
  endfunction

  // Warm-up ticks run before every top-up load but the final unload
  function automatic int unsigned warmup_cycles(int unsigned load);
    if (!cfg.topup || load >= cfg.patterns()) return 0;
    return cfg.warmup() * cfg.shift_period();
  endfunction

  function automatic void check_window();
    int unsigned offset;
    group_vec_t  expected;
    int unsigned position;
    int unsigned pulses = cfg.pulses();
    int unsigned low_cycles;
    bit          ok = 1;
    for (offset = 0; offset < window_seen.size(); offset++) begin
      expected = '0;
      if (cfg.launch_on_shift) begin
        if (offset == 0) expected = cfg.group_enable[GROUPS-1:0];
      end else if (offset >= cfg.settle && offset < cfg.settle + cfg.span()) begin
        position = offset - cfg.settle;
        if (!cfg.stagger) begin
          if (position < pulses) expected = cfg.group_enable[GROUPS-1:0];
        end else begin
          int unsigned slot = 0;
          for (int unsigned g = 0; g < GROUPS; g++) begin
            if (cfg.group_enable[g]) begin
              if (position >= slot && position < slot + pulses) expected[g] = 1'b1;
              slot += pulses + cfg.gap;
            end
          end
        end
      end
      if (window_seen[offset] != expected) ok = 0;
    end

    // Stall cycles may lengthen the low phase, never shorten it
    low_cycles = cfg.launch_on_shift ? 1 + cfg.dead : cfg.settle + cfg.span() + cfg.dead;
    if (window_seen.size() < low_cycles) ok = 0;
    if (!ok) begin
      string seen = "";
      foreach (window_seen[i]) seen = {seen, $sformatf(" %0h", window_seen[i])};
      tb_error($sformatf("%s capture window after load %0d wrong: %0d cycles with se low, enables%s",
                         capture_mode_name(cfg.capture_mode()), load_index, window_seen.size(), seen));
    end
    windows_checked++;
  endfunction

  // Overhead of every boundary of the run, by capture mode and divider
  int          mode_overhead_max  [CAPTURE_MODES][4];
  int unsigned mode_overhead_count[CAPTURE_MODES][4];
  longint      mode_overhead_total[CAPTURE_MODES][4];

  function automatic void clear_overhead_stats();
    foreach (mode_overhead_count[m, d]) begin
      mode_overhead_max[m][d]   = -1;
      mode_overhead_count[m][d] = 0;
      mode_overhead_total[m][d] = 0;
    end
  endfunction

  initial clear_overhead_stats();

  function automatic void add_overhead(int value);
    int mode = int'(cfg.capture_mode());
    overhead.push_back(value);
    mode_overhead_count[mode][cfg.divider]++;
    mode_overhead_total[mode][cfg.divider] += value;
    if (value > mode_overhead_max[mode][cfg.divider]) mode_overhead_max[mode][cfg.divider] = value;
  endfunction

  // Largest overhead seen in the run for a mode and divider, -1 when none
  function automatic int max_overhead_of(capture_mode_e mode, int unsigned divider);
    return mode_overhead_max[mode][divider];
  endfunction

  function automatic int unsigned boundaries_of(capture_mode_e mode, int unsigned divider);
    return mode_overhead_count[mode][divider];
  endfunction

  function automatic string overhead_line(capture_mode_e mode, int unsigned divider);
    return $sformatf("overhead SE_PIPE=%0d %s d=%0d: %0d boundaries, max %0d, mean %.2f", SE_PIPE,
                     capture_mode_name(mode), 1 << divider, mode_overhead_count[mode][divider],
                     mode_overhead_max[mode][divider],
                     real'(mode_overhead_total[mode][divider]) /
                     (mode_overhead_count[mode][divider] > 0 ? mode_overhead_count[mode][divider] : 1));
  endfunction

  final begin
    for (int m = 0; m < CAPTURE_MODES; m++) begin
      for (int d = 0; d < 4; d++) begin
        if (mode_overhead_count[m][d] > 0) $display("INFO %s", overhead_line(capture_mode_e'(m), d));
      end
    end
  end

  always @(negedge clk_i) begin
    if (!rst_ni || cfg == null || !window_checks) begin
      mon_state = MON_IDLE;
    end else begin
      bit tick;
      tick = |chain_shift_en_i;
      case (mon_state)
        MON_IDLE: begin
          if (run_mode && replays_ended > 0 && capture_en_i != '0) begin
            tb_error($sformatf("capture_en_o %0h between replays", capture_en_i));
          end
          if (se_i && !se_mon_q && se_rise < 0) se_rise = cycle_i;
          if (tick) begin
            if (run_mode && replays_ended > 0) replay_gaps.push_back(cycle_i - last_tick);
            if (se_rise >= 0) start_gap = int'(cycle_i - se_rise) - int'(warmup_cycles(0));
            if (se_rise >= 0 && start_gap < int'(cfg.settle) + 2) begin
              tb_error($sformatf("first tick %0d cycles after se rose, SETTLE %0d and 2 cycles expected",
                                 start_gap, cfg.settle));
            end
            mon_state       = MON_LOAD;
            load_first_tick = cycle_i;
            last_tick       = cycle_i;
            load_ticks      = 1;
            load_held       = 0;
            load_shifted    = chain_shift_en_i;
          end
        end
        MON_LOAD: begin
          if (tick) begin
            longint gap;
            gap = cycle_i - last_tick;
            if (gap != cfg.shift_period()) begin
              if (gap > cfg.shift_period() && hold_allowed(load_index, load_ticks)) begin
                load_held   += int'(gap) - cfg.shift_period();
                held_cycles += int'(gap) - cfg.shift_period();
              end else if (gap > cfg.shift_period() && committed(load_index, load_ticks)) begin
                tb_error($sformatf("committed tick %0d of load %0d held back %0d cycles, SE_PIPE %0d",
                                   load_ticks, load_index, gap - cfg.shift_period(), SE_PIPE));
              end else begin
                tb_error($sformatf("ticks %0d cycles apart in load %0d before tick %0d, divider gives %0d",
                                   gap, load_index, load_ticks, cfg.shift_period()));
              end
            end
            last_tick = cycle_i;
            load_ticks++;
            load_shifted |= chain_shift_en_i;
          end
          if (!se_i) begin
            bit final_unload;
            final_unload = ends_scan(load_index);
            load_split   = cfg.split_loads() && load_ticks == 2 * cfg.length;
            if (load_ticks != ticks_of_load(load_index)) begin
              tb_error($sformatf("load %0d had %0d ticks, expected %0d", load_index, load_ticks,
                                 ticks_of_load(load_index)));
            end
            if (cycle_i - last_tick != cfg.fall_delay(final_unload)) begin
              tb_error($sformatf("se fell %0d cycles after the last tick of load %0d, expected %0d (%s)",
                                 cycle_i - last_tick, load_index, cfg.fall_delay(final_unload),
                                 capture_mode_name(cfg.capture_mode())));
            end
            for (int unsigned c = 0; c < CHAINS; c++) begin
              if (load_shifted[c]) unshifted_run[c] = 0;
              else begin
                unshifted_run[c]++;
                if (unshifted_run[c] == CHAINS) begin
                  tb_error($sformatf("chain %0d not shifted in %0d consecutive loads", c, CHAINS));
                end
              end
            end
            fall_cycle = cycle_i;
            window_seen.delete();
            window_seen.push_back(capture_en_i);
            mon_state = MON_WINDOW;

            // A replay's last load ends the scan, and the next replay starts as a session does
            if (run_mode && int'(load_index) == replay_end) begin
              if (capture_en_i != '0) tb_error($sformatf("capture_en_o after load %0d, the last of a replay", load_index));
              mon_state  = MON_IDLE;
              load_index = 0;
              se_rise    = -1;
              replays_ended++;
            end
          end
        end
        MON_WINDOW: begin
          if (!se_i) begin
            window_seen.push_back(capture_en_i);
          end else if (rise_cycle < fall_cycle) begin
            rise_cycle = cycle_i;
            check_window();
          end
          if (tick) begin
            int unsigned scan;
            scan = cfg.scan_cycles(load_split);
            add_overhead(int'(cycle_i - load_first_tick) - int'(scan) - int'(cfg.window()) -
                         int'(load_held) - int'(warmup_cycles(load_index + 1)));
            if (overhead[$] < 2) begin
              tb_error($sformatf("%s boundary after load %0d: overhead %0d cycles, 2 is the least",
                                 capture_mode_name(cfg.capture_mode()), load_index, overhead[$]));
            end
            boundaries++;
            load_index++;
            mon_state       = MON_LOAD;
            load_first_tick = cycle_i;
            last_tick       = cycle_i;
            load_ticks      = 1;
            load_held       = 0;
            load_shifted    = chain_shift_en_i;
          end
        end
        default: mon_state = MON_IDLE;
      endcase
    end
    se_mon_q = rst_ni ? se_i : 1'b0;
  end

  function automatic int max_overhead();
    int value = -1;
    foreach (overhead[i]) if (overhead[i] > value) value = overhead[i];
    return value;
  endfunction

  function automatic int extra_overhead();
    int value = 0;
    foreach (overhead[i]) if (overhead[i] > 2) value += overhead[i] - 2;
    return value;
  endfunction

  // Load 0 takes SETTLE plus the 2-cycle overhead after se rises, like a
  // later load, so any further cycle before its first tick was held back
  function automatic int start_stalls();
    int nominal = int'(cfg.settle) + 2;
    if (start_gap < nominal) return 0;
    return start_gap - nominal;
  endfunction

  function automatic int measured_stalls();
    return int'(held_cycles) + extra_overhead() + start_stalls();
  endfunction

endmodule

// ============================================================================
// Session invariants at the ports
// ============================================================================

module amb_invariant_check
  import amb_pkg::REG_CAPTURE;
  import amb_pkg::REG_MODE;
  import amb_tb_pkg::tb_error;
#(
    parameter int unsigned CHAINS  = 256,
    parameter int unsigned GROUPS  = 8,
    parameter int unsigned SE_PIPE = 2
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              psel_i,
    input logic              penable_i,
    input logic              pwrite_i,
    input logic [      15:0] paddr_i,
    input logic [      31:0] pwdata_i,
    input logic [       3:0] pstrb_i,
    input logic              pready_i,
    input logic              pslverr_i,
    input logic              tck_i,
    input logic              tdi_i,
    input logic              tdr_select_i,
    input logic              capture_dr_i,
    input logic              shift_dr_i,
    input logic              update_dr_i,
    input logic              tap_reset_i,
    input logic              ijtag_tck_i,
    input logic              ijtag_reset_ni,
    input logic              ijtag_select_i,
    input logic              ijtag_capture_en_i,
    input logic              ijtag_shift_en_i,
    input logic              ijtag_update_en_i,
    input logic              ijtag_si_i,
    input logic              scan_en_i,
    input logic              se_i,
    input logic [CHAINS-1:0] chain_shift_en_i,
    input logic [GROUPS-1:0] capture_en_i,
    input logic              sm_busy_i
);

  localparam logic [3:0]        SETTLE_RESET = 4'd2;
  localparam logic [GROUPS-1:0] ALL_GROUPS   = '1;
  localparam int unsigned       RUN_LIMIT    = 4095;

  // Set by a test whose upset may act on the units for two cycles before the
  // shadow check ends the session
  bit excused = 0;

  // ==========================================================================
  // Programmed capture settings
  // ==========================================================================

  // Writes from the TDR and the 1687 client are decoded from their scans at
  // the ports. A programming register is locked in a session, so a write
  // decoded while sm_busy_o is high is taken as refused.

  // TDR commands
  logic [49:0] tdr_shift;
  logic        tdr_captured;
  logic [47:0] tdr_command;
  int unsigned tdr_commands = 0;

  always @(posedge tck_i or posedge tap_reset_i or negedge rst_ni) begin
    if (tap_reset_i || !rst_ni) begin
      tdr_captured <= 1'b0;
    end else if (tdr_select_i && capture_dr_i) begin
      tdr_captured <= 1'b1;
    end else if (tdr_select_i && shift_dr_i) begin
      tdr_shift <= {tdi_i, tdr_shift[49:1]};
    end
  end

  always @(negedge tck_i) begin
    if (rst_ni && !tap_reset_i && tdr_select_i && update_dr_i && tdr_captured && tdr_shift[48]) begin
      tdr_command  = tdr_shift[47:0];
      tdr_commands = tdr_commands + 1;
    end
  end

  // Client commands: SIB, status and command register as the network sees them
  logic        sib_shift;
  logic        sib_open;
  logic [31:0] status_shift;
  logic [49:0] command_shift;
  logic        client_captured;
  logic [49:0] client_result;
  logic [47:0] client_command;
  int unsigned client_commands = 0;

  always @(posedge ijtag_tck_i or negedge ijtag_reset_ni or negedge rst_ni) begin
    if (!ijtag_reset_ni || !rst_ni) begin
      sib_shift       <= 1'b0;
      command_shift   <= '0;
      client_captured <= 1'b0;
    end else if (ijtag_select_i && ijtag_capture_en_i) begin
      sib_shift       <= sib_open;
      command_shift   <= client_result;
      client_captured <= 1'b1;
    end else if (ijtag_select_i && ijtag_shift_en_i && sib_open) begin
      sib_shift     <= status_shift[0];
      status_shift  <= {command_shift[0], status_shift[31:1]};
      command_shift <= {ijtag_si_i, command_shift[49:1]};
    end else if (ijtag_select_i && ijtag_shift_en_i) begin
      sib_shift <= ijtag_si_i;
    end
  end

  always @(negedge ijtag_tck_i or negedge ijtag_reset_ni or negedge rst_ni) begin
    if (!ijtag_reset_ni || !rst_ni) begin
      sib_open      <= 1'b0;
      client_result <= '0;
    end else if (ijtag_select_i && ijtag_update_en_i && client_captured) begin
      if (sib_open) begin
        client_result <= {1'b0, command_shift[48:32], command_shift[48] ? 32'd0 : command_shift[31:0]};
        if (command_shift[48]) begin
          client_command  = command_shift[47:0];
          client_commands = client_commands + 1;
        end
      end
      sib_open <= sib_shift;
    end
  end

  // Programmed settings from the three ports
  logic [3:0]        settle_q;
  logic [1:0]        divider_q;
  logic              launch_on_shift_q;
  logic [GROUPS-1:0] group_enable_q;
  logic              write_ok;
  int unsigned       tdr_taken_q;
  int unsigned       client_taken_q;

  assign write_ok = psel_i && penable_i && pwrite_i && pready_i && !pslverr_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q          <= SETTLE_RESET;
      divider_q         <= '0;
      launch_on_shift_q <= 1'b0;
      group_enable_q    <= ALL_GROUPS;
      tdr_taken_q       <= tdr_commands;
      client_taken_q    <= client_commands;
    end else begin
      logic [47:0] command;
      logic [3:0]  strobe;
      logic        taken;
      taken = 1'b0;
      if (write_ok) begin
        command = {paddr_i, pwdata_i};
        strobe  = pstrb_i;
        taken   = 1'b1;
      end
      if (tdr_taken_q != tdr_commands) begin
        tdr_taken_q <= tdr_commands;
        if (!sm_busy_i) begin
          command = tdr_command;
          strobe  = 4'b1111;
          taken   = 1'b1;
        end
      end
      if (client_taken_q != client_commands) begin
        client_taken_q <= client_commands;
        if (!sm_busy_i) begin
          command = client_command;
          strobe  = 4'b1111;
          taken   = 1'b1;
        end
      end
      if (taken && command[47:34] == REG_CAPTURE[15:2]) begin
        if (strobe[0]) settle_q <= command[3:0];
      end else if (taken && command[47:34] == REG_MODE[15:2]) begin
        if (strobe[0]) begin
          divider_q         <= command[3:2];
          launch_on_shift_q <= command[6];
        end
        if (strobe[2]) group_enable_q <= command[16+:GROUPS];
      end
    end
  end

  // ==========================================================================
  // Cycle counts
  // ==========================================================================

  logic        se_q;
  logic        scan_en_q;
  logic        tick_q;
  int unsigned se_steady_q;
  int unsigned se_steady;
  int unsigned fall_age_q;
  int unsigned fall_age;
  int unsigned tick_gap_q;
  int unsigned tick_gap;
  logic        tick;

  assign tick = |chain_shift_en_i;

  // Zero in the first cycle with the new level of se
  assign se_steady = se_i != se_q ? 0 : se_steady_q + 1;

  // Zero in the first cycle after scan_en_o fell, counting on through its rise
  assign fall_age = scan_en_q && !scan_en_i ? 0 : fall_age_q + 1;

  // Cycles since the previous tick of the same load, RUN_LIMIT when none
  assign tick_gap = tick_gap_q == RUN_LIMIT ? RUN_LIMIT : tick_gap_q + 1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      se_q        <= 1'b0;
      scan_en_q   <= 1'b0;
      tick_q      <= 1'b0;
      se_steady_q <= RUN_LIMIT;
      fall_age_q  <= RUN_LIMIT;
      tick_gap_q  <= RUN_LIMIT;
    end else begin
      se_q        <= se_i;
      scan_en_q   <= scan_en_i;
      tick_q      <= tick;
      se_steady_q <= se_steady < RUN_LIMIT ? se_steady : RUN_LIMIT;
      fall_age_q  <= fall_age < RUN_LIMIT ? fall_age : RUN_LIMIT;
      if (!se_i) tick_gap_q <= RUN_LIMIT;
      else if (tick) tick_gap_q <= 0;
      else tick_gap_q <= tick_gap < RUN_LIMIT ? tick_gap : RUN_LIMIT;
    end
  end

  // ==========================================================================
  // Loads since each chain last shifted
  // ==========================================================================

  logic [CHAINS-1:0] shifted_q;
  int unsigned       idle_loads_q[CHAINS];
  int unsigned       longest_idle_q;
  int unsigned       loads_checked;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifted_q      <= '0;
      longest_idle_q <= 0;
      foreach (idle_loads_q[c]) idle_loads_q[c] <= 0;
    end else if (!sm_busy_i) begin
      shifted_q      <= '0;
      longest_idle_q <= 0;
      foreach (idle_loads_q[c]) idle_loads_q[c] <= 0;
    end else if (se_q && !se_i) begin
      // Declared without initializers, which a static block would run only once
      int unsigned longest;
      int unsigned idle;
      longest = 0;
      for (int unsigned c = 0; c < CHAINS; c++) begin
        idle = shifted_q[c] ? 0 : idle_loads_q[c] + 1;
        idle_loads_q[c] <= idle;
        if (idle > longest) longest = idle;
      end
      longest_idle_q <= longest;
      shifted_q      <= '0;
      loads_checked++;
    end else begin
      shifted_q <= shifted_q | chain_shift_en_i;
    end
  end

  // ==========================================================================
  // Rules of every capture mode
  // ==========================================================================

  property every_chain_shifts;
    @(posedge clk_i) disable iff (!rst_ni || excused) $fell(se_i) && sm_busy_i |=> longest_idle_q < CHAINS;
  endproperty
  assert_every_chain_shifts :
  assert property (every_chain_shifts)
  else tb_error($sformatf("rotation invariant: a chain not shifted in %0d consecutive loads",
                          longest_idle_q));

  property shift_inside_scan;
    @(posedge clk_i) disable iff (!rst_ni || excused) tick |-> se_i;
  endproperty
  assert_shift_inside_scan :
  assert property (shift_inside_scan)
  else tb_error("scan invariant: chain_shift_en_o high while se is low");

  property capture_outside_scan;
    @(posedge clk_i) disable iff (!rst_ni || excused) (|capture_en_i) |-> !se_i;
  endproperty
  assert_capture_outside_scan :
  assert property (capture_outside_scan)
  else tb_error("settle invariant: capture_en_o high while se is high");

  // A tick due while scan_en_o is low and se still high is committed
  property committed_tick_on_time;
    @(posedge clk_i) disable iff (!rst_ni || excused)
      tick && !scan_en_i && tick_gap != RUN_LIMIT |-> tick_gap <= (1 << divider_q);
  endproperty
  assert_committed_tick_on_time :
  assert property (committed_tick_on_time)
  else tb_error($sformatf("committed tick held back: %0d cycles after the previous tick while scan_en_o is low, d %0d",
                          tick_gap, 1 << divider_q));

  // ==========================================================================
  // Stuck-at and launch-on-capture
  // ==========================================================================

  property capture_after_settle;
    @(posedge clk_i) disable iff (!rst_ni || excused)
      (|capture_en_i) && !launch_on_shift_q |-> se_steady >= settle_q;
  endproperty
  assert_capture_after_settle :
  assert property (capture_after_settle)
  else tb_error($sformatf("settle invariant: capture_en_o %0d cycles after se changed, SETTLE %0d",
                          se_steady, settle_q));

  // ==========================================================================
  // Launch-on-shift
  // ==========================================================================

  // se falls at the launch edge, so the cycle before the capture is a tick with se high
  property capture_after_launch;
    @(posedge clk_i) disable iff (!rst_ni || excused) (|capture_en_i) && launch_on_shift_q |-> se_q && tick_q;
  endproperty
  assert_capture_after_launch :
  assert property (capture_after_launch)
  else tb_error("launch-on-shift: capture_en_o not in the cycle after a tick with se high");

  property capture_on_enabled_groups;
    @(posedge clk_i) disable iff (!rst_ni || excused)
      (|capture_en_i) && launch_on_shift_q |-> capture_en_i == group_enable_q;
  endproperty
  assert_capture_on_enabled_groups :
  assert property (capture_on_enabled_groups)
  else tb_error($sformatf("launch-on-shift: capture_en_o %0h, enabled groups %0h", capture_en_i,
                          group_enable_q));

  // The settle of a launch-on-shift capture is kept at scan_en_o
  property capture_after_port_settle;
    @(posedge clk_i) disable iff (!rst_ni || excused)
      (|capture_en_i) && launch_on_shift_q |-> fall_age >= settle_q;
  endproperty
  assert_capture_after_port_settle :
  assert property (capture_after_port_settle)
  else tb_error($sformatf("launch-on-shift: capture_en_o %0d cycles after scan_en_o fell, SETTLE %0d",
                          fall_age, settle_q));

  final $display("INFO invariants: %0d loads checked for chain rotation", loads_checked);

endmodule

// ============================================================================
// Functional coverage of the top level
// ============================================================================

module amb_tb_coverage
  import amb_pkg::*;
  import amb_tb_pkg::*;
#(
    parameter chain_vec_t LONGEST_CHAINS = '0
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic                psel_i,
  input logic                penable_i,
  input logic                pwrite_i,
  input logic [15:0]         paddr_i,
  input logic [31:0]         pwdata_i,
  input logic [3:0]          pstrb_i,
  input logic                pready_i,
  input logic                pslverr_i,
  input logic [31:0]         prdata_i,
  input logic                pwr_req_i,
  input logic                pwr_grant_i,
  input logic                quiesce_req_i,
  input logic                quiesce_ack_i,
  input logic                isolate_i,
  input logic                test_mode_i,
  input logic                tile_reset_req_i,
  input logic                scan_en_i,
  input logic                se_i,
  input logic [CHAINS-1:0]   chain_shift_en_i,
  input logic [GROUPS-1:0]   capture_en_i,
  input logic                sm_abort_i,
  input logic                sm_busy_i,
  input logic                run_busy_i
);

  // Session of the test, set before each start
  amb_session_cfg cfg;

  // ==========================================================================
  // Sampled values
  // ==========================================================================

  localparam int KIND_BIST        = 0;
  localparam int KIND_TOPUP_PINS  = 1;
  localparam int KIND_TOPUP_STORE = 2;

  localparam int HOLD_ZERO    = 0;
  localparam int HOLD_BETWEEN = 1;
  localparam int HOLD_HALF    = 2;

  localparam int CAPTURE_STUCK_AT     = 0;
  localparam int CAPTURE_SIMULTANEOUS = 1;
  localparam int CAPTURE_STAGGERED    = 2;

  // Sequencer state of an abort request, as the ports show it
  localparam int AT_IDLE           = 0;
  localparam int AT_HANDSHAKE_BUSY = 1;
  localparam int AT_POWER_WAIT     = 2;
  localparam int AT_QUIESCE_WAIT   = 3;
  localparam int AT_SEED_LOAD      = 4;
  localparam int AT_SHIFT          = 5;
  localparam int AT_WARMUP         = 6;
  localparam int AT_CAPTURE_WINDOW = 7;
  localparam int AT_FIRST_PULSE    = 8;
  localparam int AT_SECOND_PULSE   = 9;
  localparam int AT_FINAL_UNLOAD   = 10;
  localparam int AT_POST_TEST      = 11;
  localparam int AT_GRANT_PAUSE    = 12;
  localparam int AT_LOS_LAUNCH     = 13;
  localparam int AT_LOS_CAPTURE    = 14;
  localparam int AT_LOS_DEAD       = 15;
  localparam int AT_LOS_SETTLE     = 16;

  // Hold ratio classes of the capture-mode cross
  localparam int RATIO_ZERO  = 0;
  localparam int RATIO_FIFTH = 1;
  localparam int RATIO_HALF  = 2;
  localparam int RATIO_OTHER = 3;

  localparam int END_PWR_TIMEOUT       = 0;
  localparam int END_QUIESCE_TIMEOUT   = 1;
  localparam int END_GRANT_TIMEOUT     = 2;
  localparam int END_RESET_TIMEOUT     = 3;
  localparam int END_HANDSHAKE_BUSY    = 4;
  localparam int END_WATCHDOG_EARLY    = 5;
  localparam int END_WATCHDOG_ISOLATED = 6;

  localparam int CORNER_LONGEST_HELD    = 0;
  localparam int CORNER_RESEED_LAST     = 1;
  localparam int CORNER_HOLD_ZERO       = 2;
  localparam int CORNER_HOLD_HALF       = 3;
  localparam int CORNER_CHAINS_NOT_MISR = 4;
  localparam int CORNER_ONE_CHAIN_GROUP = 5;

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  covergroup cg_session with function sample (int kind, int divider);
    cp_kind : coverpoint kind {
      bins bist        = {KIND_BIST};
      bins topup_pins  = {KIND_TOPUP_PINS};
      bins topup_store = {KIND_TOPUP_STORE};
    }
    cp_divider : coverpoint divider {
      bins d1 = {0};
      bins d2 = {1};
      bins d4 = {2};
      bins d8 = {3};
    }
    kind_x_divider : cross cp_kind, cp_divider;
  endgroup

  covergroup cg_shape with function sample (int k, int hold, int capture);
    cp_k : coverpoint k {
      bins k0 = {0};
      bins k1 = {1};
      bins k2 = {2};
      bins k3 = {3};
      bins k4 = {4};
    }
    cp_hold : coverpoint hold {
      bins zero    = {HOLD_ZERO};
      bins between = {HOLD_BETWEEN};
      bins half    = {HOLD_HALF};
    }
    cp_capture : coverpoint capture {
      bins stuck_at     = {CAPTURE_STUCK_AT};
      bins simultaneous = {CAPTURE_SIMULTANEOUS};
      bins staggered    = {CAPTURE_STAGGERED};
    }
    k_x_hold_x_capture : cross cp_k, cp_hold, cp_capture;
  endgroup

  covergroup cg_abort with function sample (int state);
    cp_state : coverpoint state {
      bins idle           = {AT_IDLE};
      bins handshake_busy = {AT_HANDSHAKE_BUSY};
      bins power_wait     = {AT_POWER_WAIT};
      bins quiesce_wait   = {AT_QUIESCE_WAIT};
      bins seed_load      = {AT_SEED_LOAD};
      bins shift          = {AT_SHIFT};
      bins warmup         = {AT_WARMUP};
      bins capture_window = {AT_CAPTURE_WINDOW};
      bins first_pulse    = {AT_FIRST_PULSE};
      bins second_pulse   = {AT_SECOND_PULSE};
      bins final_unload   = {AT_FINAL_UNLOAD};
      bins post_test      = {AT_POST_TEST};
      bins grant_pause    = {AT_GRANT_PAUSE};
      bins los_launch     = {AT_LOS_LAUNCH};
      bins los_capture    = {AT_LOS_CAPTURE};
      bins los_dead       = {AT_LOS_DEAD};
      bins los_settle     = {AT_LOS_SETTLE};
    }
  endgroup

  covergroup cg_config_check with function sample (int code);
    cp_code : coverpoint code {
      bins length           = {CHECK_LENGTH};
      bins hold             = {CHECK_HOLD};
      bins stride           = {CHECK_STRIDE};
      bins k                = {CHECK_K};
      bins interval_length  = {CHECK_INTERVAL_LEN};
      bins intervals        = {CHECK_INTERVALS};
      bins seed_count       = {CHECK_SEED_COUNT};
      bins seed_region      = {CHECK_SEED_REGION};
      bins gold_region      = {CHECK_GOLD_REGION};
      bins dump_region      = {CHECK_DUMP_REGION};
      bins smask_region     = {CHECK_SMASK_REGION};
      bins pmask_region     = {CHECK_PMASK_REGION};
      bins settle           = {CHECK_SETTLE};
      bins groups           = {CHECK_GROUPS};
      bins poly             = {CHECK_POLY};
      bins channels         = {CHECK_CHANNELS};
      bins stream           = {CHECK_STREAM};
      bins stream_dump      = {CHECK_STREAM_DUMP};
      bins capture_mode     = {CHECK_CAPTURE_MODE};
      bins los_pipe         = {CHECK_LOS_PIPE};
      bins los_settle       = {CHECK_LOS_SETTLE};
      bins los_stagger      = {CHECK_LOS_STAGGER};
      bins tp_table         = {CHECK_TP_TABLE};
      bins pwr_units        = {CHECK_PWR_UNITS};
      bins bisect_topup     = {CHECK_BISECT_TOPUP};
      bins bisect_interval  = {CHECK_BISECT_INTERVAL};
      bins bisect_region    = {CHECK_BISECT_REGION};
      bins bisect_overlap   = {CHECK_BISECT_OVERLAP};
      bins parity           = {CHECK_PARITY};
    }
  endgroup

  covergroup cg_capture_mode with function sample (int mode, int divider);
    cp_mode : coverpoint mode {
      bins stuck_at          = {STUCK_AT};
      bins launch_on_capture = {LAUNCH_ON_CAPTURE};
      bins launch_on_shift   = {LAUNCH_ON_SHIFT};
    }
    cp_divider : coverpoint divider {
      bins d1 = {0};
      bins d2 = {1};
      bins d4 = {2};
      bins d8 = {3};
    }
    mode_x_divider : cross cp_mode, cp_divider;
  endgroup

  // One bin per mode and SE_PIPE of the fast suite. Launch-on-shift at
  // SE_PIPE 0 is refused by the configuration check and has the los_pipe bin
  // instead.
  covergroup cg_capture_pipe with function sample (int mode_pipe);
    cp_mode_pipe : coverpoint mode_pipe {
      bins stuck_at_pipe0 = {STUCK_AT * 8 + 0};
      bins stuck_at_pipe1 = {STUCK_AT * 8 + 1};
      bins stuck_at_pipe2 = {STUCK_AT * 8 + 2};
      bins stuck_at_pipe3 = {STUCK_AT * 8 + 3};
      bins stuck_at_pipe4 = {STUCK_AT * 8 + 4};
      bins loc_pipe0      = {LAUNCH_ON_CAPTURE * 8 + 0};
      bins loc_pipe1      = {LAUNCH_ON_CAPTURE * 8 + 1};
      bins loc_pipe2      = {LAUNCH_ON_CAPTURE * 8 + 2};
      bins loc_pipe3      = {LAUNCH_ON_CAPTURE * 8 + 3};
      bins loc_pipe4      = {LAUNCH_ON_CAPTURE * 8 + 4};
      bins los_pipe1      = {LAUNCH_ON_SHIFT * 8 + 1};
      bins los_pipe2      = {LAUNCH_ON_SHIFT * 8 + 2};
      bins los_pipe3      = {LAUNCH_ON_SHIFT * 8 + 3};
      bins los_pipe4      = {LAUNCH_ON_SHIFT * 8 + 4};
    }
  endgroup

  covergroup cg_capture_hold with function sample (int mode, int ratio);
    cp_mode : coverpoint mode {
      bins stuck_at          = {STUCK_AT};
      bins launch_on_capture = {LAUNCH_ON_CAPTURE};
      bins launch_on_shift   = {LAUNCH_ON_SHIFT};
    }
    cp_ratio : coverpoint ratio {
      bins zero  = {RATIO_ZERO};
      bins fifth = {RATIO_FIFTH};
      bins half  = {RATIO_HALF};
    }
    mode_x_ratio : cross cp_mode, cp_ratio;
  endgroup

  covergroup cg_early_end with function sample (int reason);
    cp_reason : coverpoint reason {
      bins pwr_timeout       = {END_PWR_TIMEOUT};
      bins quiesce_timeout   = {END_QUIESCE_TIMEOUT};
      bins grant_timeout     = {END_GRANT_TIMEOUT};
      bins reset_timeout     = {END_RESET_TIMEOUT};
      bins handshake_busy    = {END_HANDSHAKE_BUSY};
      bins watchdog_early    = {END_WATCHDOG_EARLY};
      bins watchdog_isolated = {END_WATCHDOG_ISOLATED};
    }
  endgroup

  covergroup cg_corner with function sample (int corner);
    cp_corner : coverpoint corner {
      bins longest_held    = {CORNER_LONGEST_HELD};
      bins reseed_last     = {CORNER_RESEED_LAST};
      bins hold_zero       = {CORNER_HOLD_ZERO};
      bins hold_half       = {CORNER_HOLD_HALF};
      bins chains_not_misr = {CORNER_CHAINS_NOT_MISR};
      bins one_chain_group = {CORNER_ONE_CHAIN_GROUP};
    }
  endgroup

  // Bisection runs: the cause of every run by capture mode, the prefix of
  // every replay and the found prefix at their ends, and the interval length
  localparam int PREFIX_ONE  = 0;
  localparam int PREFIX_FULL = 1;

  covergroup cg_bisect_cause with function sample (int cause, int mode);
    cp_cause : coverpoint cause {
      bins found          = {BISECT_FOUND};
      bins not_reproduced = {BISECT_NOT_REPRODUCED};
      bins refused        = {BISECT_REFUSED};
      bins aborted        = {BISECT_ABORTED};
      bins timeout        = {BISECT_TIMEOUT};
    }
    cp_mode : coverpoint mode {
      bins stuck_at          = {STUCK_AT};
      bins launch_on_capture = {LAUNCH_ON_CAPTURE};
      bins launch_on_shift   = {LAUNCH_ON_SHIFT};
    }
    cause_x_mode : cross cp_cause, cp_mode;
  endgroup

  covergroup cg_bisect_prefix with function sample (int replay_end, int found_end);
    cp_replay : coverpoint replay_end {
      bins one  = {PREFIX_ONE};
      bins full = {PREFIX_FULL};
    }
    cp_found : coverpoint found_end {
      bins one  = {PREFIX_ONE};
      bins full = {PREFIX_FULL};
    }
  endgroup

  covergroup cg_bisect_length with function sample (bit power_of_two);
    cp_power_of_two : coverpoint power_of_two {
      bins power     = {1};
      bins not_power = {0};
    }
  endgroup

  // Requests that meet a run, and the ends of a run on a timeout or at its
  // posting, as the bisection tests reach them
  localparam int RUN_START_MEETS_REQUEST = 0;
  localparam int RUN_TWO_REQUESTS        = 1;
  localparam int RUN_THREE_REQUESTS      = 2;
  localparam int RUN_ABORT_AT_POST       = 3;
  localparam int RUN_ABORT_AFTER_POST    = 4;
  localparam int RUN_WATCHDOG_AT_POST    = 5;
  localparam int RUN_PWR_TIMEOUT         = 6;
  localparam int RUN_QUIESCE_TIMEOUT     = 7;
  localparam int RUN_HANDSHAKE_BUSY      = 8;
  localparam int RUN_WATCHDOG_EARLY      = 9;
  localparam int RUN_GRANT_BEFORE_LOAD_0 = 10;
  localparam int RUN_RESET_HALT          = 11;
  localparam int RUN_WATCHDOG_IN_REPLAY  = 12;
  localparam int RUN_ABORT_AT_REFUSAL    = 13;
  localparam int RUN_ABORT_AT_TIMEOUT    = 14;

  covergroup cg_bisect_meet with function sample (int meeting);
    cp_meeting : coverpoint meeting {
      bins start_meets_request = {RUN_START_MEETS_REQUEST};
      bins two_requests        = {RUN_TWO_REQUESTS};
      bins three_requests      = {RUN_THREE_REQUESTS};
      bins abort_at_post       = {RUN_ABORT_AT_POST};
      bins abort_after_post    = {RUN_ABORT_AFTER_POST};
      bins watchdog_at_post    = {RUN_WATCHDOG_AT_POST};
      bins pwr_timeout         = {RUN_PWR_TIMEOUT};
      bins quiesce_timeout     = {RUN_QUIESCE_TIMEOUT};
      bins handshake_busy      = {RUN_HANDSHAKE_BUSY};
      bins watchdog_early      = {RUN_WATCHDOG_EARLY};
      bins grant_before_load_0 = {RUN_GRANT_BEFORE_LOAD_0};
      bins reset_halt          = {RUN_RESET_HALT};
      bins watchdog_in_replay  = {RUN_WATCHDOG_IN_REPLAY};
      bins abort_at_refusal    = {RUN_ABORT_AT_REFUSAL};
      bins abort_at_timeout    = {RUN_ABORT_AT_TIMEOUT};
    }
  endgroup

  cg_bisect_cause  bisect_cause_cov = new();
  cg_bisect_prefix bisect_prefix_cov = new();
  cg_bisect_length bisect_length_cov = new();
  cg_bisect_meet   bisect_meet_cov = new();

  function automatic void sample_meeting(int meeting);
    bisect_meet_cov.sample(meeting);
  endfunction

  function automatic int prefix_end(int prefix, int length);
    if (prefix == 1) return PREFIX_ONE;
    if (prefix == length) return PREFIX_FULL;
    return -1;
  endfunction

  // A replay's prefix, at its first tick
  function automatic void sample_replay(int prefix, int length);
    bisect_prefix_cov.sample(prefix_end(prefix, length), -1);
  endfunction

  // The posted result of a run
  function automatic void sample_run(bisect_cause_e cause, capture_mode_e mode, int length, int found);
    bisect_cause_cov.sample(int'(cause), int'(mode));
    bisect_length_cov.sample(length > 0 && (length & (length - 1)) == 0);
    if (cause == BISECT_FOUND) bisect_prefix_cov.sample(-1, prefix_end(found, length));
  endfunction

  cg_session      session_cov = new();
  cg_shape        shape_cov = new();
  cg_abort        abort_cov = new();
  cg_config_check config_cov = new();
  cg_early_end    early_end_cov = new();
  cg_corner       corner_cov = new();
  cg_capture_mode capture_mode_cov = new();
  cg_capture_pipe capture_pipe_cov = new();
  cg_capture_hold capture_hold_cov = new();

  // ==========================================================================
  // Build facts
  // ==========================================================================

  function automatic group_vec_t single_chain_groups();
    group_vec_t groups = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      int unsigned last = g + 1 < GROUPS ? GROUP_FIRST[g+1] : CHAINS;
      groups[g] = last - GROUP_FIRST[g] == 1;
    end
    return groups;
  endfunction

  localparam group_vec_t ONE_CHAIN_GROUPS = single_chain_groups();

  // ==========================================================================
  // Session as seen at the ports
  // ==========================================================================

  logic        busy_q;
  logic        se_q;
  logic        sm_abort_q;
  logic [GROUPS-1:0] capture_q;
  bit          isolate_seen;
  bit          scan_en_seen;
  bit          test_mode_seen;
  bit          tick_seen;
  bit          capture_seen;
  bit          load_sampled;
  bit          last_isolated;
  int          loads_done;
  int unsigned load_ticks;
  int unsigned se_high_cycles;

  localparam logic [15:0] ERR_LOG_LAST = REG_ERR_LOG0 + 4 * (ERR_DEPTH - 1);

  function automatic int hold_class();
    if (cfg.hold == 0) return HOLD_ZERO;
    if (cfg.hold == CHAINS / 2) return HOLD_HALF;
    return HOLD_BETWEEN;
  endfunction

  // About 20% is taken as 10% to 30% of the chains, so that the small
  // builds, whose fifth is not a whole chain count, fall inside
  function automatic int hold_ratio();
    if (cfg.hold == 0) return RATIO_ZERO;
    if (cfg.hold == CHAINS / 2) return RATIO_HALF;
    if (cfg.hold * 10 >= CHAINS && cfg.hold * 10 <= CHAINS * 3) return RATIO_FIFTH;
    return RATIO_OTHER;
  endfunction

  function automatic int unsigned ticks_of_load(int load);
    if (cfg.split_loads() && (load == 0 || load == int'(cfg.patterns()))) return 2 * cfg.length;
    return cfg.length;
  endfunction

  // Cycles of a launch-on-shift window, at se, as the ports show them
  function automatic int los_window_state();
    bit tick = |chain_shift_en_i;
    if (|capture_en_i) return AT_LOS_CAPTURE;
    if (se_i && tick && loads_done < int'(cfg.patterns()) &&
        load_ticks + 1 == ticks_of_load(loads_done)) begin
      return AT_LOS_LAUNCH;
    end
    if (!se_i && loads_done >= 1) return AT_LOS_DEAD;
    if (se_i && !tick_seen && loads_done >= 1 && se_high_cycles < cfg.settle) return AT_LOS_SETTLE;
    return -1;
  endfunction

  function automatic int abort_state();
    int unsigned patterns = 0;
    if (cfg != null) patterns = cfg.patterns();
    if (!sm_busy_i) return AT_IDLE;
    if (tile_reset_req_i || (test_mode_seen && !test_mode_i) || loads_done > int'(patterns)) begin
      return AT_POST_TEST;
    end
    if (!isolate_seen) begin
      if (quiesce_req_i) return AT_QUIESCE_WAIT;
      if (pwr_req_i) return AT_POWER_WAIT;
      return AT_HANDSHAKE_BUSY;
    end
    if (!scan_en_seen) return AT_SEED_LOAD;

    // The pause before a load may hold scan_en_o at either level
    if (!pwr_grant_i && !(|capture_en_i) && !(|chain_shift_en_i) && (!se_i || !tick_seen)) begin
      return AT_GRANT_PAUSE;
    end
    if (cfg != null && cfg.launch_on_shift && los_window_state() >= 0) return los_window_state();
    if (se_i) begin
      if (loads_done == int'(patterns)) return AT_FINAL_UNLOAD;
      if (cfg != null && cfg.topup && !tick_seen) return AT_WARMUP;
      return AT_SHIFT;
    end
    if (cfg != null && cfg.double_pulse && (|capture_en_i)) begin
      return (capture_en_i & capture_q) != '0 ? AT_SECOND_PULSE : AT_FIRST_PULSE;
    end
    return AT_CAPTURE_WINDOW;
  endfunction

  // Corner cases at the first tick of a load
  function automatic void sample_load(int load);
    int unsigned patterns = cfg.patterns();
    int unsigned period   = cfg.reseed_period;
    int unsigned interval = cfg.interval_length;
    if (load == 0) begin
      session_cov.sample(!cfg.topup ? KIND_BIST : cfg.stream_from_store ? KIND_TOPUP_STORE :
                         KIND_TOPUP_PINS, int'(cfg.divider));
      capture_mode_cov.sample(int'(cfg.capture_mode()), int'(cfg.divider));
      capture_pipe_cov.sample(int'(cfg.capture_mode()) * 8 + int'(SE_PIPE));
      if (!cfg.topup) capture_hold_cov.sample(int'(cfg.capture_mode()), hold_ratio());
    end
    if (cfg.topup || load < 1 || load >= int'(patterns)) return;
    if (load == 1 && cfg.hold == 0) corner_cov.sample(CORNER_HOLD_ZERO);
    if (load == 1 && cfg.hold == CHAINS / 2) corner_cov.sample(CORNER_HOLD_HALF);
    if (load == int'(interval) && CHAINS % MISR_W != 0) corner_cov.sample(CORNER_CHAINS_NOT_MISR);
    if (period > 0 && load % period == 0 && interval >= 2 && (load + 1) % interval == 0) begin
      corner_cov.sample(CORNER_RESEED_LAST);
    end
  endfunction

  // Entries of the error log as software reads them
  function automatic void sample_log_entry(logic [31:0] entry);
    case (entry[7:0])
      ERR_CONFIG:          config_cov.sample(int'(entry[20:16]));
      ERR_PWR_TIMEOUT:     early_end_cov.sample(END_PWR_TIMEOUT);
      ERR_QUIESCE_TIMEOUT: early_end_cov.sample(END_QUIESCE_TIMEOUT);
      ERR_GRANT_TIMEOUT:   early_end_cov.sample(END_GRANT_TIMEOUT);
      ERR_RESET_TIMEOUT:   early_end_cov.sample(END_RESET_TIMEOUT);
      ERR_HANDSHAKE_BUSY:  early_end_cov.sample(END_HANDSHAKE_BUSY);
      ERR_WATCHDOG: begin
        early_end_cov.sample(last_isolated ? END_WATCHDOG_ISOLATED : END_WATCHDOG_EARLY);
      end
      default: ;
    endcase
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q       = 1'b0;
      se_q         = 1'b0;
      sm_abort_q   = 1'b0;
      capture_q    = '0;
      isolate_seen = 0;
      loads_done   = 0;
    end else begin
      bit apb_abort;
      bit tick;

      // A new session
      if (sm_busy_i && !busy_q) begin
        isolate_seen   = 0;
        scan_en_seen   = 0;
        test_mode_seen = 0;
        tick_seen      = 0;
        capture_seen   = 0;
        load_sampled   = 0;
        loads_done     = 0;
      end
      if (sm_busy_i) begin
        isolate_seen   |= isolate_i;
        scan_en_seen   |= scan_en_i;
        test_mode_seen |= test_mode_i;
        last_isolated  = isolate_seen;
        if (se_q && !se_i) loads_done++;
        if (se_i && !se_q) begin
          tick_seen      = 0;
          load_sampled   = 0;
          load_ticks     = 0;
          se_high_cycles = 0;
        end
      end
      tick = |chain_shift_en_i;

      // Abort requests, classified by the cycle of the request
      apb_abort = psel_i && penable_i && pwrite_i && pready_i && !pslverr_i &&
                  paddr_i[15:2] == REG_CTRL[15:2] && pstrb_i[0] && pwdata_i[1];
      if ((apb_abort || (sm_abort_i && !sm_abort_q)) && !run_busy_i) abort_cov.sample(abort_state());

      // Error log reads
      if (psel_i && penable_i && !pwrite_i && pready_i && !pslverr_i && paddr_i >= REG_ERR_LOG0 &&
          paddr_i <= ERR_LOG_LAST) begin
        sample_log_entry(prdata_i);
      end

      if (sm_busy_i && cfg != null) begin
        if (tick && !load_sampled) begin
          load_sampled = 1;
          sample_load(loads_done);
        end
        if (tick && !cfg.topup && loads_done >= 1 && loads_done < int'(cfg.patterns()) &&
            (LONGEST_CHAINS & ~chain_shift_en_i) != '0) begin
          corner_cov.sample(CORNER_LONGEST_HELD);
        end
        if ((capture_en_i & ONE_CHAIN_GROUPS) != '0) corner_cov.sample(CORNER_ONE_CHAIN_GROUP);
        if ((|capture_en_i) && !capture_seen && !cfg.topup && !cfg.plain && !cfg.launch_on_shift) begin
          capture_seen = 1;
          for (int unsigned g = 0; g < GROUPS; g++) begin
            if (!cfg.group_enable[g]) continue;
            shape_cov.sample(int'(cfg.k[g]), hold_class(),
                             !cfg.double_pulse ? CAPTURE_STUCK_AT :
                             cfg.stagger ? CAPTURE_STAGGERED : CAPTURE_SIMULTANEOUS);
          end
        end
      end
      if (tick) begin
        tick_seen = 1;
        load_ticks++;
      end
      if (se_i) se_high_cycles++;

      busy_q     = sm_busy_i;
      se_q       = se_i;
      sm_abort_q = sm_abort_i;
      capture_q  = capture_en_i;
    end
  end

  // ==========================================================================
  // Parity endings
  // ==========================================================================

  localparam int PARITY_RUN = 16;

  // Reader code of the ERR_STORE_PARITY detail, 7 for a running shadow
  // check and 8 for the start check, plus PARITY_RUN in a bisection run
  covergroup cg_parity_end with function sample (int ending);
    cp_ending : coverpoint ending {
      bins port_read           = {0};
      bins session_seed        = {1};
      bins session_smask       = {2};
      bins session_pmask       = {3};
      bins session_gold        = {4};
      bins session_stream      = {5};
      bins session_config      = {7};
      bins session_start_check = {8};
      bins run_seed            = {PARITY_RUN + 1};
      bins run_smask           = {PARITY_RUN + 2};
      bins run_pmask           = {PARITY_RUN + 3};
      bins run_table           = {PARITY_RUN + 6};
      bins run_config          = {PARITY_RUN + 7};
    }
  endgroup

  // Where a testbench upset met the session: the timing field flipped, the
  // point of a static mask upset and the reader buffer upset
  covergroup cg_parity_upset with function sample (int field, int point, int buffer);
    cp_field : coverpoint field {
      bins double_pulse    = {0};
      bins stagger         = {1};
      bins launch_on_shift = {2};
      bins group_enables   = {3};
      bins settle          = {4};
      bins dead            = {5};
      bins gap             = {6};
      bins divider         = {7};
    }
    cp_point : coverpoint point {
      bins shift         = {0};
      bins first_pulse   = {1};
      bins second_pulse  = {2};
      bins settle        = {3};
      bins grant_pause   = {4};
      bins abort_meet    = {5};
      bins boundary      = {6};
      bins pause_read    = {7};
      bins watchdog_meet = {8};
    }
    cp_buffer : coverpoint buffer {
      bins seed         = {BUFFER_SEED};
      bins header       = {BUFFER_HEADER};
      bins mask_stage   = {BUFFER_MASK_STAGE};
      bins mask_in_use  = {BUFFER_MASK_IN_USE};
      bins gold         = {BUFFER_GOLD};
      bins stream       = {BUFFER_STREAM};
      bins channel_word = {BUFFER_CHANNEL_WORD};
    }
  endgroup

  cg_parity_end   parity_end_cov = new();
  cg_parity_upset parity_upset_cov = new();

  function automatic void sample_parity_end(int code, int detail, bit run);
    int ending = -1;
    if (code == ERR_STORE_PARITY) ending = (detail >> 13) & 7;
    if (code == ERR_CONFIG_PARITY) ending = 7;
    if (code == ERR_CONFIG && (detail & 31) == CHECK_PARITY) ending = 8;
    if (ending > 0 && run) ending += PARITY_RUN;
    if (ending >= 0) parity_end_cov.sample(ending);
  endfunction

  function automatic void sample_timing_upset(int field);
    parity_upset_cov.sample(field, -1, -1);
  endfunction

  function automatic void sample_smask_point(string where, int meet);
    int point = -1;
    case (where)
      "shift":        point = 0;
      "first pulse":  point = 1;
      "second pulse": point = 2;
      "settle":       point = 3;
      "grant pause":  point = 4;
      "boundary":     point = 6;
      "pause read":   point = 7;
      default:        point = -1;
    endcase
    if (meet == 1) point = 5;
    if (meet == 3) point = 8;
    parity_upset_cov.sample(-1, point, -1);
  endfunction

  function automatic void sample_buffer_upset(buffer_e buffer);
    parity_upset_cov.sample(-1, -1, int'(buffer));
  endfunction

endmodule

// ============================================================================
// Safety-manager result outputs held between postings
// ============================================================================

module amb_result_hold_check
  import amb_pkg::REG_CTRL;
  import amb_tb_pkg::tb_error;
(
  input logic         clk_i,
  input logic         rst_ni,
  input longint       cycle_i,
  input logic         run_i,
  input logic         isolate_i,
  input logic         psel_i,
  input logic         penable_i,
  input logic         pwrite_i,
  input logic [ 15:0] paddr_i,
  input logic [ 31:0] pwdata_i,
  input logic [  3:0] pstrb_i,
  input logic         pready_i,
  input logic         tck_i,
  input logic         tdi_i,
  input logic         tdr_select_i,
  input logic         capture_dr_i,
  input logic         shift_dr_i,
  input logic         update_dr_i,
  input logic         tap_reset_i,
  input logic         ijtag_tck_i,
  input logic         ijtag_reset_ni,
  input logic         ijtag_select_i,
  input logic         ijtag_capture_en_i,
  input logic         ijtag_shift_en_i,
  input logic         ijtag_update_en_i,
  input logic         ijtag_si_i,
  input logic         sm_busy_i,
  input logic         sm_done_i,
  input logic         sm_pass_i,
  input logic         sm_fail_i,
  input logic         sm_error_i,
  input logic [  7:0] sm_fail_interval_i,
  input logic [  2:0] sm_source_i
);

  // A CTRL write acts two cycles after it is performed, and TDR and client
  // writes are performed four or five cycles after TCK falls in their
  // update. No cycle is given for a clear to reach the outputs, so the one
  // after it acts and the next are both taken.
  localparam int unsigned SCAN_ACT    = 6;
  localparam int unsigned ERROR_LIMIT = 5;

  typedef struct packed {
    logic       done;
    logic       pass;
    logic       fail;
    logic       error;
    logic [7:0] fail_interval;
    logic [2:0] source;
  } result_t;

  function automatic result_t cleared(result_t value);
    return '{done: 1'b0, pass: 1'b0, fail: 1'b0, error: 1'b0, fail_interval: 8'd0, source: value.source};
  endfunction

  function automatic string image(result_t value);
    return $sformatf("done %0b pass %0b fail %0b error %0b interval %0d source %0d", value.done, value.pass,
                     value.fail, value.error, value.fail_interval, value.source);
  endfunction

  int unsigned errors;
  int unsigned postings;
  int unsigned starts;
  int unsigned clears;

  function automatic void hold_error(string message);
    if (errors++ < ERROR_LIMIT) tb_error($sformatf("result hold, cycle %0d: %s", cycle_i, message));
  endfunction

  // ==========================================================================
  // Clear commands from the three ports
  // ==========================================================================

  function automatic bit clear_command(logic [15:0] address, logic [31:0] data, logic [3:0] strobe);
    return address[15:2] == REG_CTRL[15:2] && strobe[0] && data[2];
  endfunction

  // APB: the clear acts in the cycle after the last APB cycle
  longint apb_act = -1000;

  always @(negedge clk_i) begin
    if (rst_ni && psel_i && penable_i && pwrite_i && pready_i && clear_command(paddr_i, pwdata_i, pstrb_i)) begin
      apb_act = cycle_i + 1;
    end
  end

  // TDR updates, in the cycle in which TCK falls
  logic [49:0] tdr_shift;
  logic        tdr_captured;
  longint      tdr_update = -1000;

  always @(posedge tck_i or posedge tap_reset_i or negedge rst_ni) begin
    if (tap_reset_i || !rst_ni) begin
      tdr_captured <= 1'b0;
    end else if (tdr_select_i && capture_dr_i) begin
      tdr_captured <= 1'b1;
    end else if (tdr_select_i && shift_dr_i) begin
      tdr_shift <= {tdi_i, tdr_shift[49:1]};
    end
  end

  always @(negedge tck_i) begin
    if (rst_ni && !tap_reset_i && tdr_select_i && update_dr_i && tdr_captured && tdr_shift[48] &&
        clear_command(tdr_shift[47:32], tdr_shift[31:0], 4'b1111)) begin
      tdr_update = cycle_i;
    end
  end

  // Client updates through its SIB and command register
  logic        sib_shift;
  logic        sib_open;
  logic [31:0] status_shift;
  logic [49:0] command_shift;
  logic        client_captured;
  longint      client_update = -1000;

  always @(posedge ijtag_tck_i or negedge ijtag_reset_ni or negedge rst_ni) begin
    if (!ijtag_reset_ni || !rst_ni) begin
      sib_shift       <= 1'b0;
      command_shift   <= '0;
      client_captured <= 1'b0;
    end else if (ijtag_select_i && ijtag_capture_en_i) begin
      sib_shift       <= sib_open;
      client_captured <= 1'b1;
    end else if (ijtag_select_i && ijtag_shift_en_i && sib_open) begin
      sib_shift     <= status_shift[0];
      status_shift  <= {command_shift[0], status_shift[31:1]};
      command_shift <= {ijtag_si_i, command_shift[49:1]};
    end else if (ijtag_select_i && ijtag_shift_en_i) begin
      sib_shift <= ijtag_si_i;
    end
  end

  always @(negedge ijtag_tck_i or negedge ijtag_reset_ni or negedge rst_ni) begin
    if (!ijtag_reset_ni || !rst_ni) begin
      sib_open <= 1'b0;
    end else if (ijtag_select_i && ijtag_update_en_i && client_captured) begin
      if (sib_open && command_shift[48] && clear_command(command_shift[47:32], command_shift[31:0], 4'b1111)) begin
        client_update = cycle_i;
      end
      sib_open <= sib_shift;
    end
  end

  // A clear that acts in cycle C may show in C + 1 or C + 2
  function automatic bit shows_now(longint acting);
    return cycle_i == acting + 1 || cycle_i == acting + 2;
  endfunction

  function automatic bit scan_clear_shows(longint update);
    return cycle_i >= update + SCAN_ACT + 1 && cycle_i <= update + SCAN_ACT + 3;
  endfunction

  // ==========================================================================
  // Outputs from cycle to cycle
  // ==========================================================================

  // An rst_ni pulse between two falling edges clears the outputs unseen
  bit reset_seen = 1;

  always @(negedge rst_ni) reset_seen = 1;

  result_t    result;
  result_t    result_q;
  logic [1:0] busy_q;
  logic [2:0] run_q;
  logic [1:0] isolate_q;
  bit         start_open;

  assign result = '{
      done: sm_done_i,
      pass: sm_pass_i,
      fail: sm_fail_i,
      error: sm_error_i,
      fail_interval: sm_fail_interval_i,
      source: sm_source_i
  };

  always @(negedge clk_i) begin
    if (!rst_ni || reset_seen) begin
      if (rst_ni && result != '0) hold_error($sformatf("outputs %s in the first cycle after rst_ni", image(result)));
      reset_seen = !rst_ni;
      start_open = 0;
    end else begin
      bit started;
      bit posted;
      bit clear_shows;
      bit clear_due;
      started     = sm_busy_i && !busy_q[0];
      posted      = sm_done_i && !result_q.done;
      clear_shows = shows_now(apb_act) || scan_clear_shows(tdr_update) || scan_clear_shows(client_update);

      // An APB clear that acted two cycles ago while idle has shown by now.
      // The sequencer was idle if sm_busy_o was low in the cycle after. A
      // bisection run keeps sm_busy_o low, so isolate_o stands for it, and
      // the ends of a run, which no port shows, are left out.
      clear_due = cycle_i == apb_act + 2 && !busy_q[0] && !run_i && run_q == '0 && !isolate_q[1];

      if (started) begin
        starts++;
        if (result != cleared(result) || result.source == 0) begin
          hold_error($sformatf("accepted start shows %s as sm_busy_o rises, cleared outputs and a source expected",
                               image(result)));
        end
        if (start_open) hold_error("start accepted before the last accepted start posted its result");
        start_open = 1;
      end else if (posted) begin
        postings++;
        if (!start_open) hold_error($sformatf("result %s posted without an accepted start", image(result)));
        if (result.source != result_q.source) begin
          hold_error($sformatf("sm_source_o changed from %0d to %0d at the posting", result_q.source, result.source));
        end
        if ((result.pass && result.fail) || (result.pass && result.error) ||
            (!result.fail && result.fail_interval != 0)) begin
          hold_error($sformatf("inconsistent result posted: %s", image(result)));
        end
        start_open = 0;
      end else if (result != result_q) begin
        if (clear_shows && !sm_busy_i && !isolate_i && !isolate_q[0] && result == cleared(result_q)) begin
          clears++;
        end else begin
          hold_error($sformatf("outputs changed from %s to %s with no posting, accepted start or clear while idle",
                               image(result_q), image(result)));
        end
      end else if (clear_due && result != cleared(result)) begin
        hold_error($sformatf("CTRL clear acted in cycle %0d while idle, outputs still %s", apb_act, image(result)));
      end
    end
    result_q  = rst_ni ? result : '0;
    busy_q    = {busy_q[0], rst_ni && sm_busy_i};
    run_q     = {run_q[1:0], rst_ni && run_i};
    isolate_q = {isolate_q[0], rst_ni && isolate_i};
  end

  final begin
    $display("INFO result hold: %0d accepted starts, %0d postings and %0d clears seen, %0d violations",
             starts, postings, clears, errors);
  end

endmodule
