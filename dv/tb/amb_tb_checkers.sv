// ============================================================================
// amb_tb_checkers.sv : port-level rules and session measurements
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
