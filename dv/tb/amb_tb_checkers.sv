// ============================================================================
// amb_tb_checkers.sv : port-level rules, capture window and overhead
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
  input logic                scan_en_i,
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
  input logic [1:0]          sm_source_i,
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

  // Measurements of the current session
  int             overhead[$];
  int unsigned    boundaries;
  int unsigned    windows_checked;
  int unsigned    held_cycles;
  int             start_gap;

  // ==========================================================================
  // Concurrent rules
  // ==========================================================================

  property no_capture_in_shift;
    @(posedge clk_i) disable iff (!rst_ni) (|capture_en_i) |-> !scan_en_i;
  endproperty
  assert_no_capture_in_shift : assert property (no_capture_in_shift)
    else tb_error("capture_en_o high while scan_en_o is high");

  property shift_needs_scan_en;
    @(posedge clk_i) disable iff (!rst_ni) (|chain_shift_en_i) |-> scan_en_i;
  endproperty
  assert_shift_needs_scan_en : assert property (shift_needs_scan_en)
    else tb_error("chain_shift_en_o high while scan_en_o is low");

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
    logic  req_q;
  } hs_state_t;

  hs_state_t hs[3];

  initial begin
    hs[0].name = "pwr_req_o";
    hs[1].name = "quiesce_req_o";
    hs[2].name = "tile_reset_req_o";
  end

  function automatic void check_handshake(int index, logic req, logic ack);
    if (req && !hs[index].req_q && ack) begin
      tb_error($sformatf("%s rose while its acknowledge was still high", hs[index].name));
    end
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
      foreach (hs[i]) hs[i].req_q = 1'b0;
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
      end
      if (!sm_busy_i) quiet_from = -1;
    end
  end

  // ==========================================================================
  // Capture window
  // ==========================================================================

  // Settle after a change of scan_en_o
  int unsigned since_scan_en_change;
  logic        scan_en_q;

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      since_scan_en_change = 0;
      scan_en_q            = 1'b0;
    end else begin
      if (scan_en_i != scan_en_q) since_scan_en_change = 0;
      else if (since_scan_en_change < 1000) since_scan_en_change++;
      if ((|capture_en_i) && cfg != null && since_scan_en_change < cfg.settle) begin
        tb_error($sformatf("capture_en_o %0d cycles after a change of scan_en_o, SETTLE is %0d",
                           since_scan_en_change, cfg.settle));
      end
      if ((|capture_en_i) && cfg != null && (capture_en_i & ~cfg.group_enable[GROUPS-1:0]) != 0) begin
        tb_error($sformatf("capture_en_o %0h reaches a group that is not enabled", capture_en_i));
      end
      scan_en_q = scan_en_i;
    end
  end

  // Load boundaries and the window between them
  typedef enum {
    MON_IDLE,
    MON_LOAD,
    MON_WINDOW
  } mon_state_e;

  mon_state_e  mon_state;
  logic        scan_en_q_mon;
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
  longint      scan_en_rise;

  function automatic void start_session_monitor();
    overhead.delete();
    boundaries      = 0;
    windows_checked = 0;
    held_cycles     = 0;
    load_held       = 0;
    start_gap       = -1;
    scan_en_rise    = -1;
    mon_state       = MON_IDLE;
    load_index      = 0;
    foreach (unshifted_run[c]) unshifted_run[c] = 0;
  endfunction

  function automatic int unsigned ticks_of_load(int unsigned load);
    if (cfg.split_loads() && (load == 0 || load == cfg.patterns())) return 2 * cfg.length;
    return cfg.length;
  endfunction

  // A top-up tick waits for its channel word, and the last tick of a load
  // that ends an interval waits for room in the signature queue.
  function automatic bit hold_allowed(int unsigned load, int unsigned tick);
    if (cfg.topup) return 1;
    return cfg.sig_unload && load >= 1 && load % cfg.interval_length == 0 &&
           tick == ticks_of_load(load) - 1;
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
    bit          ok = 1;
    for (offset = 0; offset < window_seen.size(); offset++) begin
      expected = '0;
      if (offset >= cfg.settle && offset < cfg.settle + cfg.span()) begin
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
    if (window_seen.size() < cfg.settle + cfg.span() + cfg.dead) ok = 0;
    if (!ok) begin
      string seen = "";
      foreach (window_seen[i]) seen = {seen, $sformatf(" %0h", window_seen[i])};
      tb_error($sformatf("capture window after load %0d wrong: %0d low cycles, enables%s",
                         load_index, window_seen.size(), seen));
    end
    windows_checked++;
  endfunction

  always @(negedge clk_i) begin
    if (!rst_ni || cfg == null || !window_checks) begin
      mon_state = MON_IDLE;
    end else begin
      bit tick;
      tick = |chain_shift_en_i;
      case (mon_state)
        MON_IDLE: begin
          if (scan_en_i && !scan_en_q_mon && scan_en_rise < 0) scan_en_rise = cycle_i;
          if (tick) begin
            if (scan_en_rise >= 0) start_gap = int'(cycle_i - scan_en_rise) - int'(warmup_cycles(0));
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
            if (gap > cfg.shift_period() && hold_allowed(load_index, load_ticks)) begin
              load_held   += int'(gap) - cfg.shift_period();
              held_cycles += int'(gap) - cfg.shift_period();
            end else if (gap != cfg.shift_period()) begin
              tb_error($sformatf("ticks %0d cycles apart in load %0d before tick %0d, divider gives %0d",
                                 gap, load_index, load_ticks, cfg.shift_period()));
            end
            last_tick = cycle_i;
            load_ticks++;
            load_shifted |= chain_shift_en_i;
          end
          if (!scan_en_i) begin
            load_split = cfg.split_loads() && load_ticks == 2 * cfg.length;
            if (load_ticks != ticks_of_load(load_index)) begin
              tb_error($sformatf("load %0d had %0d ticks, expected %0d", load_index, load_ticks,
                                 ticks_of_load(load_index)));
            end
            if (cycle_i - last_tick != cfg.shift_period()) begin
              tb_error($sformatf("scan_en_o fell %0d cycles after the last tick of load %0d, expected %0d",
                                 cycle_i - last_tick, load_index, cfg.shift_period()));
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
          end
        end
        MON_WINDOW: begin
          if (!scan_en_i) begin
            window_seen.push_back(capture_en_i);
          end else if (rise_cycle < fall_cycle) begin
            rise_cycle = cycle_i;
            check_window();
          end
          if (tick) begin
            int unsigned scan;
            scan = (load_split ? 2 : 1) * cfg.length * cfg.shift_period();
            overhead.push_back(int'(cycle_i - load_first_tick) - int'(scan) - int'(cfg.window()) -
                               int'(load_held) - int'(warmup_cycles(load_index + 1)));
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
    scan_en_q_mon = rst_ni ? scan_en_i : 1'b0;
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

  // Load 0 takes SETTLE plus the 2-cycle overhead after scan_en_o rises, like
  // a later load, so any further cycle before its first tick was held back
  function automatic int start_stalls();
    int nominal = int'(cfg.settle) + 2;
    if (start_gap < nominal) return 0;
    return start_gap - nominal;
  endfunction

  function automatic int measured_stalls();
    return int'(held_cycles) + extra_overhead() + start_stalls();
  endfunction

endmodule
