// ============================================================================
// amb_tb_top.sv : top-level testbench of amb_top
// ============================================================================

`timescale 1ps / 1ps

`include "amb_assert.svh"

module amb_tb_top;

  import amb_pkg::*;
  import amb_tb_pkg::*;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever begin
      #(CLOCK_PS / 2 + 1) clk = 1'b1;
      #(CLOCK_PS / 2) clk = 1'b0;
    end
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // 1687 network
  // ==========================================================================

  logic ijtag_tck;
  logic ijtag_reset_n;
  logic ijtag_select;
  logic ijtag_capture_en;
  logic ijtag_shift_en;
  logic ijtag_update_en;
  logic ijtag_si;
  logic ijtag_so;
  logic ijtag_tdo;

  // The TDR takes the network's TCK in tests where its updates meet the client's
  bit   tdr_on_net = 0;

  amb_ijtag_net #(
    .CLOCK_PS(CLOCK_PS)
  ) ijtag_net (
    .tck_o       (ijtag_tck),
    .reset_no    (ijtag_reset_n),
    .select_o    (ijtag_select),
    .capture_en_o(ijtag_capture_en),
    .shift_en_o  (ijtag_shift_en),
    .update_en_o (ijtag_update_en),
    .si_o        (ijtag_si),
    .so_i        (ijtag_so),
    .tdo_o       (ijtag_tdo),
    .rst_ni      (rst_n)
  );

  // ==========================================================================
  // Block under test, CUT and tile
  // ==========================================================================

  amb_apb_if apb_bus (
    .clk  (clk),
    .rst_n(rst_n)
  );

  assign apb_bus.cycle = cycle;

  logic                tck;
  logic                tdi;
  logic                tdr_select;
  logic                capture_dr;
  logic                shift_dr;
  logic                update_dr;
  logic                tap_reset;
  logic                tdo;
  logic                quiesce_req;
  logic                quiesce_ack;
  logic                isolate;
  logic                test_mode;
  logic                tile_reset_req;
  logic                tile_reset_ack;
  logic                pwr_req;
  logic                pwr_grant;
  logic [PWR_UNITS_W-1:0] pwr_units;
  logic                pwr_active;
  logic                scan_en;
  logic                se;
  logic [CHAINS-1:0]   scan_in;
  logic [CHAINS-1:0]   scan_out;
  logic [CHAINS-1:0]   chain_shift_en;
  logic [GROUPS-1:0]   capture_en;
  logic [TP_CTRL-1:0]  tp_ctrl_en;
  logic [TP_OBS-1:0]   tp_obs_en;
  logic [CHANNELS-1:0] chan_in;
  logic                chan_in_req;
  logic [CHANNELS-1:0] chan_out;
  logic                chan_out_valid;
  logic                chan_sig;
  logic                sm_start;
  logic                sm_abort;
  logic                sm_busy;
  logic                sm_done;
  logic                sm_pass;
  logic                sm_fail;
  logic                sm_error;
  logic [7:0]          sm_fail_interval;
  logic [SOURCE_W-1:0] sm_source;
  logic                sm_refused;
  logic                irq;

  localparam int unsigned LANES     = amb_cut_pkg::lanes_for(CHAINS, MAX_LEN);
  localparam int unsigned CUT_FLOPS = amb_cut_pkg::flop_count(LANES);

  logic [CHAINS-1:0]    x_out;
  logic [CHAINS-1:0]    cut_scan_out;
  logic [CUT_FLOPS-1:0] cut_state;
  logic [CUT_FLOPS-1:0] cut_x_flag;
  logic [TP_OBS-1:0]    cut_obs_state;
  logic [TP_OBS-1:0]    cut_obs_x_flag;

  amb_tb_tile bench (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .apb_bus           (apb_bus),
    .tck_i             (tdr_on_net ? ijtag_tck : tck),
    .tdi_i             (tdi),
    .tdr_select_i      (tdr_select),
    .capture_dr_i      (capture_dr),
    .shift_dr_i        (shift_dr),
    .update_dr_i       (update_dr),
    .tap_reset_i       (tap_reset),
    .tdo_o             (tdo),
    .ijtag_tck_i       (ijtag_tck),
    .ijtag_reset_ni    (ijtag_reset_n),
    .ijtag_select_i    (ijtag_select),
    .ijtag_capture_en_i(ijtag_capture_en),
    .ijtag_shift_en_i  (ijtag_shift_en),
    .ijtag_update_en_i (ijtag_update_en),
    .ijtag_si_i        (ijtag_si),
    .ijtag_so_o        (ijtag_so),
    .quiesce_req_o     (quiesce_req),
    .quiesce_ack_o     (quiesce_ack),
    .isolate_o         (isolate),
    .test_mode_o       (test_mode),
    .tile_reset_req_o  (tile_reset_req),
    .tile_reset_ack_o  (tile_reset_ack),
    .pwr_req_o         (pwr_req),
    .pwr_grant_i       (pwr_grant),
    .pwr_units_o       (pwr_units),
    .pwr_active_o      (pwr_active),
    .scan_en_o         (scan_en),
    .se_o              (se),
    .scan_in_o         (scan_in),
    .cut_scan_out_o    (cut_scan_out),
    .scan_out_i        (scan_out),
    .chain_shift_en_o  (chain_shift_en),
    .capture_en_o      (capture_en),
    .tp_ctrl_en_o      (tp_ctrl_en),
    .tp_obs_en_o       (tp_obs_en),
    .x_out_o           (x_out),
    .cut_state_o       (cut_state),
    .cut_x_flag_o      (cut_x_flag),
    .cut_obs_state_o   (cut_obs_state),
    .cut_obs_x_flag_o  (cut_obs_x_flag),
    .chan_in_i         (chan_in),
    .chan_in_req_o     (chan_in_req),
    .chan_out_o        (chan_out),
    .chan_out_valid_o  (chan_out_valid),
    .chan_sig_o        (chan_sig),
    .sm_start_i        (sm_start),
    .sm_abort_i        (sm_abort),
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

  // ==========================================================================
  // Chain faults and PMU
  // ==========================================================================

  // Testbench faults on the way back from the chains. A planned flip inverts
  // one observed chain in one tick of one load, the same in every replay.
  logic [CHAINS-1:0] scan_out_clean;
  chain_vec_t        fault_flip   = '0;
  chain_vec_t        planned_flip = '0;
  int                flip_load    = -1;
  int                flip_index   = 0;

  assign scan_out_clean = cut_scan_out ^ fault_flip ^ planned_flip;

  amb_pmu_model pmu (
    .clk_i      (clk),
    .pwr_req_i  (pwr_req),
    .pwr_grant_o(pwr_grant)
  );

  amb_tb_checkers checkers (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .cycle_i           (cycle),
    .quiesce_req_i     (quiesce_req),
    .quiesce_ack_i     (quiesce_ack),
    .isolate_i         (isolate),
    .test_mode_i       (test_mode),
    .tile_reset_req_i  (tile_reset_req),
    .tile_reset_ack_i  (tile_reset_ack),
    .pwr_req_i         (pwr_req),
    .pwr_grant_i       (pwr_grant),
    .pwr_units_i       (pwr_units),
    .pwr_active_i      (pwr_active),
    .scan_en_i         (scan_en),
    .se_i              (se),
    .scan_in_i         (scan_in),
    .chain_shift_en_i  (chain_shift_en),
    .capture_en_i      (capture_en),
    .chan_in_req_i     (chan_in_req),
    .chan_out_i        (chan_out),
    .chan_out_valid_i  (chan_out_valid),
    .chan_sig_i        (chan_sig),
    .sm_busy_i         (block_busy),
    .sm_done_i         (sm_done),
    .sm_pass_i         (sm_pass),
    .sm_fail_i         (sm_fail),
    .sm_error_i        (sm_error),
    .sm_fail_interval_i(sm_fail_interval),
    .sm_source_i       (sm_source),
    .sm_refused_i      (sm_refused),
    .irq_i             (irq),
    .tdo_i             (tdo),
    .pready_i          (apb_bus.pready),
    .pslverr_i         (apb_bus.pslverr),
    .prdata_i          (apb_bus.prdata)
  );

  // ==========================================================================
  // Bisection run in progress
  // ==========================================================================

  // sm_busy_o stays low in a bisection run, so the testbench keeps its own
  // flag. It is set with the request and cleared in the cycle the result is
  // posted, found from irq_o with only the bisect interrupt enabled. The lag
  // from posting to irq_o is measured on a session, and the bisect bit is
  // set one cycle later than the done bit of a session.
  bit     run_busy;
  bit     run_watch_irq;
  int     post_lag = -1;
  longint run_post_cycle;
  logic   irq_q;
  logic   block_busy;

  assign block_busy = sm_busy || (run_busy && rst_n);

  always @(negedge clk) begin
    if (!rst_n) run_busy = 0;
    if (rst_n && run_busy && run_watch_irq && irq && !irq_q) begin
      run_post_cycle = cycle - post_lag - 1;
      run_busy       = 0;
    end
    irq_q = rst_n ? irq : 1'b0;
  end

  // Safety-manager outputs and tester channels held through a run
  typedef struct packed {
    logic                busy;
    logic                done;
    logic                pass;
    logic                fail;
    logic                error;
    logic [7:0]          fail_interval;
    logic [SOURCE_W-1:0] source;
  } sm_outputs_t;

  sm_outputs_t sm_outputs;
  sm_outputs_t sm_held;
  bit          sm_held_valid;
  int unsigned run_port_errors;

  assign sm_outputs = '{sm_busy, sm_done, sm_pass, sm_fail, sm_error, sm_fail_interval, sm_source};

  always @(negedge clk) begin
    if (!rst_n || !run_busy) begin
      sm_held_valid = 0;
    end else begin
      if (!sm_held_valid) begin
        sm_held       = sm_outputs;
        sm_held_valid = 1;
      end else if (sm_outputs != sm_held && run_port_errors++ < 3) begin
        tb_error($sformatf("safety-manager outputs changed in a bisection run: %0h, held %0h", sm_outputs,
                           sm_held));
      end
      if ((chan_out_valid || chan_in_req) && run_port_errors++ < 3) begin
        tb_error($sformatf("chan_out_valid_o %0b chan_in_req_o %0b in a bisection run, cycle %0d",
                           chan_out_valid, chan_in_req, cycle));
      end
    end
  end

  // ==========================================================================
  // Safety-manager pins
  // ==========================================================================

  int unsigned refused_pulses;

  always @(negedge clk) begin
    if (rst_n && sm_refused) refused_pulses++;
  end

  // ==========================================================================
  // Power cost and activity
  // ==========================================================================

  int unsigned pwr_units_changes;
  int unsigned pwr_active_rises;
  longint      pwr_active_rise_cycle = -1;
  longint      pwr_active_fall_cycle = -1;
  longint      last_tick_cycle = -1;
  logic        pwr_active_q;
  logic [PWR_UNITS_W-1:0] pwr_units_q;

  always @(negedge clk) begin
    if (!rst_n) begin
      pwr_active_q = 1'b0;
      pwr_units_q  = '0;
    end else begin
      if (|chain_shift_en) last_tick_cycle = cycle;
      if (pwr_active && !pwr_active_q) begin
        pwr_active_rises++;
        pwr_active_rise_cycle = cycle;
      end
      if (!pwr_active && pwr_active_q) pwr_active_fall_cycle = cycle;
      if (pwr_units != pwr_units_q) pwr_units_changes++;
      pwr_active_q = pwr_active;
      pwr_units_q  = pwr_units;
    end
  end

  // An rst_n pulse that spans no rising edge clears pwr_units_o, while the
  // next edge still compares with samples from before it, so that edge is
  // left out
  `AMB_RESET_PULSE(clk, rst_n)

  // The grant is seen two cycles after the port, so the handshake is
  // complete only in the second cycle with the port low
  property units_held;
    @(posedge clk) disable iff (!rst_n)
      !reset_pulse &&
      ($past(pwr_req) || $past(pwr_grant) || $past(pwr_grant, 2)) |-> $stable(pwr_units);
  endproperty

  property units_ahead_of_request;
    @(posedge clk) disable iff (!rst_n) $rose(pwr_req) |-> $past(pwr_units) == pwr_units;
  endproperty

  assert property (units_held)
  else tb_error($sformatf("pwr_units_o changed to %0d in cycle %0d before the handshake was complete",
                          pwr_units, cycle));
  assert property (units_ahead_of_request)
  else tb_error($sformatf("pwr_units_o changed in the cycle before pwr_req_o rose (cycle %0d)", cycle));

  // ==========================================================================
  // TAP side of the test-data register
  // ==========================================================================

  localparam int unsigned TDR_BITS = 50;

  // Cycles from the last tick of one replay to the first tick of the next,
  // the same at every divider, SETTLE, SE_PIPE and build
  localparam int REPLAY_GAP = 96;

  int unsigned tck_half = 5;

  // Cycles from a TCK rising edge to the TAP state change
  int unsigned tap_lag = 1;

  // ==========================================================================
  // Test infrastructure
  // ==========================================================================

  amb_rng         rng;
  amb_rng         apb_rng;
  amb_apb_master  apb;
  amb_store_image store;
  longint         max_cycles;
  bit [63:0]      seed;

  // Capture mode given to every session of a run (+CAPTURE_MODE=sa, loc or los)
  bit             mode_forced;
  capture_mode_e  forced_mode;

  // Cycle watchdog of the test itself
  initial begin
    wait (max_cycles > 0);
    wait (cycle >= max_cycles);
    tb_error($sformatf("test watchdog: still running after %0d cycles", max_cycles));
    finish_test();
  end

  function automatic void finish_test();
    tb_finish($sformatf("%0d cycles", cycle));
  endfunction

  // ==========================================================================
  // Reference model and CUT reference
  // ==========================================================================

  typedef amb_cut_pkg::amb_cut_ref#(CHAINS, GROUPS, LANES, TP_OBS) cut_ref_t;

  localparam int unsigned LONGEST = amb_cut_pkg::max_chain_length(CHAINS, LANES);
  localparam chain_vec_t  X_CHAINS = chain_vec_t'(amb_cut_pkg::x_chain_mask(CHAINS, LANES));

  function automatic chain_vec_t longest_chains();
    chain_vec_t chains = '0;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      chains[c] = amb_cut_pkg::chain_length(CHAINS, LANES, c) == LONGEST;
    end
    return chains;
  endfunction

  localparam chain_vec_t LONGEST_CHAINS = longest_chains();

  // The scoreboard's model follows the block, the golden model runs ahead
  amb_model       run_model;
  amb_model       gold_model;
  amb_session_cfg cfg;
  sig_t           golden[$];
  chain_vec_t     pmask_of[int];

  // Drop vector by the rules of the observation section
  function automatic chain_vec_t drop_vector(model_tick_t tick);
    chain_vec_t drop = ~tick.shift_en;
    if (!tick.observe) return '1;
    if (cfg.static_mask_enable) drop |= cfg.static_mask;
    if (cfg.pattern_mask_enable && pmask_of.exists(tick.load - 1)) drop |= pmask_of[tick.load - 1];
    return drop;
  endfunction

  // ==========================================================================
  // Noise on chains that must not be observed
  // ==========================================================================

  // Every chain that does not shift in a tick, every chain outside ticks, the
  // masked chains of the unload in progress and all chains in load 0 return
  // random bits instead of the CUT response. The scoreboard's model is fed the
  // CUT response, so any of these bits that reaches the MISR or the channel
  // compactor changes a signature or a slice against the model.
  bit                scan_noise_enable = 1;
  logic [CHAINS-1:0] scan_noise;
  logic [CHAINS-1:0] hidden_chains;
  chain_vec_t        unload_mask;
  int                noise_load;
  logic              noise_busy_q;
  logic              noise_se_q;
  longint            noise_ticks;
  amb_rng            noise_rng;

  assign hidden_chains = ~chain_shift_en | unload_mask;
  assign scan_out = scan_noise_enable ?
                    (scan_out_clean & ~hidden_chains) | (scan_noise & hidden_chains) :
                    scan_out_clean;

  always @(posedge clk) begin
    chain_vec_t value;
    word_t      word;
    if (noise_rng != null) begin
      for (int unsigned w = 0; w < CHAINS; w += 64) begin
        word = noise_rng.next();
        for (int unsigned b = 0; b < 64 && w + b < CHAINS; b++) value[w+b] = word[b];
      end
      scan_noise <= value;
    end
  end

  // Loads whose slices a replay compacts, set at its first tick
  int noise_first = 1;
  int noise_last  = -1;

  // Chains masked for load noise_load by the session's own configuration
  function automatic chain_vec_t masked_for_load(int load);
    chain_vec_t mask = '0;
    if (load == 0 || cfg == null) return '1;
    if (noise_last >= 0 && (load < noise_first || load > noise_last)) return '1;
    if (cfg.static_mask_enable) mask |= cfg.static_mask;
    if (cfg.pattern_mask_enable && pmask_of.exists(load - 1)) mask |= pmask_of[load-1];
    return mask;
  endfunction

  // Loads are counted from the falls of se, because committed ticks may
  // follow the fall of scan_en_o. The mask changes only while se is low.
  always @(negedge clk) begin
    if (!rst_n || (sm_busy && !noise_busy_q)) noise_load = 0;
    if (rst_n && block_busy && noise_se_q && !se) noise_load++;
    if (!se) unload_mask = masked_for_load(noise_load);
    noise_busy_q = rst_n && sm_busy;
    noise_se_q   = rst_n && se;
  end

  amb_tb_coverage #(
    .LONGEST_CHAINS(LONGEST_CHAINS)
  ) coverage (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .psel_i          (apb_bus.psel),
    .penable_i       (apb_bus.penable),
    .pwrite_i        (apb_bus.pwrite),
    .paddr_i         (apb_bus.paddr),
    .pwdata_i        (apb_bus.pwdata),
    .pstrb_i         (apb_bus.pstrb),
    .pready_i        (apb_bus.pready),
    .pslverr_i       (apb_bus.pslverr),
    .prdata_i        (apb_bus.prdata),
    .pwr_req_i       (pwr_req),
    .pwr_grant_i     (pwr_grant),
    .quiesce_req_i   (quiesce_req),
    .quiesce_ack_i   (quiesce_ack),
    .isolate_i       (isolate),
    .test_mode_i     (test_mode),
    .tile_reset_req_i(tile_reset_req),
    .scan_en_i       (scan_en),
    .se_i            (se),
    .chain_shift_en_i(chain_shift_en),
    .capture_en_i    (capture_en),
    .sm_abort_i      (sm_abort),
    .sm_busy_i       (sm_busy),
    .run_busy_i      (run_busy)
  );

  // Scan-cell activity of the software session
  bit     count_cell_toggles;
  longint gold_shift_cycles;
  longint gold_cell_toggles;
  longint gold_response_pairs;
  longint gold_response_toggles;

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  bit          sb_active;
  bit          run_started;
  int unsigned sb_ticks;
  int unsigned sb_mismatches;
  int unsigned sb_x_hits;
  bit          sb_overrun;
  int          sb_load;
  int          sb_index;
  int          sb_pass;
  int unsigned unobserved_run[CHAINS];

  // Replays of a bisection run as the scoreboard meets them
  typedef struct {
    int     prefix;
    longint first_tick;
    longint last_tick;
    int     verdict;
    sig_t   signature;
  } replay_record_t;

  int             sb_replay;
  int             bisect_length;
  replay_record_t replay_log[$];

  // Prefixes still open (hi - lo) after the verdicts of search replays 2 to n
  function automatic int search_width(int replays);
    int lo = 0;
    int hi = int'(cfg.interval_length);
    for (int r = 1; r < replays; r++) begin
      if (replay_log[r].verdict > 0) hi = replay_log[r].prefix;
      else lo = replay_log[r].prefix;
    end
    return hi - lo;
  endfunction

  // The replay just begun ends the run whatever its verdict: replay 1 when
  // I = 1, or a search replay with hi - lo = 2
  function automatic bit replay_ends_run();
    if (replay_log.size() <= 1) return cfg.interval_length == 1;
    return search_width(replay_log.size() - 1) == 2;
  endfunction

  // Whether the replay in progress ends the run, with its own verdict when
  // that is known: replay 1 passing, or a search narrowed to one prefix
  function automatic bit replay_is_last();
    foreach (replay_log[r]) if (replay_log[r].verdict < 0) return replay_ends_run();
    if (replay_log[0].verdict == 0) return 1;
    return search_width(replay_log.size()) <= 1;
  endfunction

  // Where the model's tick stream stands, for the load number of a logged
  // watchdog or grant timeout: the first tick of each load of the session
  // or replay in progress, and whether the last tick ended its load
  longint         load_first_tick[int];
  bit             sb_load_ended;

  // Shift-power statistics of the session
  longint      stat_shift_cycles;
  longint      stat_input_toggles;
  longint      stat_input_samples;
  longint      stat_held;
  longint      stat_held_loads;
  chain_vec_t  stat_prev_in;
  int          stat_load;

  // Care bits of encoded cubes, keyed by load and tick
  typedef struct {
    int unsigned chain;
    bit          value;
  } care_t;

  care_t       cares[longint][$];
  int unsigned care_checked;
  int unsigned care_errors;
  bit          trace_ticks;
  chain_vec_t  tick_trace[$];

  function automatic longint care_key(int load, int index);
    return longint'(load) * 8192 + longint'(index);
  endfunction

  function automatic void check_cares(model_tick_t tick);
    longint key = care_key(tick.load, tick.index);
    if (!cares.exists(key)) return;
    foreach (cares[key][i]) begin
      care_t care = cares[key][i];
      care_checked++;
      if (scan_in[care.chain] != care.value) begin
        care_errors++;
        if (care_errors <= 5) begin
          tb_error($sformatf("care bit of load %0d: chain %0d tick %0d expected %0b seen %0b (cycle %0d)",
                             tick.load, care.chain, tick.index, care.value, scan_in[care.chain], cycle));
        end
      end
    end
  endfunction

  function automatic void scoreboard_start();
    sb_active     = 1;
    tp_check.clear_final_tick();
    sb_ticks      = 0;
    sb_mismatches = 0;
    sb_x_hits     = 0;
    sb_overrun    = 0;
    sb_load       = -1;
    sb_index      = -1;
    sb_pass       = 0;
    sb_replay     = 0;
    sb_load_ended = 0;
    load_first_tick.delete();
    replay_log.delete();
    noise_first   = 1;
    noise_last    = -1;
    care_checked  = 0;
    care_errors   = 0;
    noise_ticks   = 0;
    interval_end_cycle.delete();
    tick_trace.delete();
    foreach (unobserved_run[c]) unobserved_run[c] = 0;
    stat_shift_cycles  = 0;
    stat_input_toggles = 0;
    stat_input_samples = 0;
    stat_held          = 0;
    stat_held_loads    = 0;
    stat_load          = -1;
  endfunction

  function automatic string chain_diff(chain_vec_t expected, chain_vec_t seen);
    for (int unsigned c = 0; c < CHAINS; c++) begin
      if (expected[c] != seen[c]) return $sformatf("first at chain %0d, expected %0b seen %0b",
                                                  c, expected[c], seen[c]);
    end
    return "";
  endfunction

  // Held chains of loads 1 to P-1 and scan-input toggles between ticks of one pass
  function automatic void account_toggles(model_tick_t tick);
    chain_vec_t in_toggle = (scan_in ^ stat_prev_in) & chain_shift_en;
    if (tick.load != stat_load) begin
      stat_load = tick.load;
      if (stat_load >= 1 && stat_load < int'(cfg.patterns())) begin
        stat_held += $countones(~chain_shift_en);
        stat_held_loads++;
      end
    end
    if (tick.index != 0) begin
      stat_shift_cycles++;
      stat_input_samples += $countones(chain_shift_en);
      stat_input_toggles += $countones(in_toggle);
    end
    stat_prev_in = scan_in;
  endfunction

  always @(negedge clk) begin
    planned_flip = '0;
    if (rst_n && sb_active && (|chain_shift_en)) begin
      model_tick_t tick;
      chain_vec_t  slice;
      chain_vec_t  drop;
      chain_vec_t  response;
      int          status;
      status = run_model.next_tick(tick);
      if (status != MODEL_OK) begin
        if (!sb_overrun && status == MODEL_NO_STREAM) begin
          tb_error($sformatf("tick at cycle %0d: the model has used all %0d channel words", cycle,
                             run_model.chan_consumed()));
        end else if (!sb_overrun) begin
          tb_error($sformatf("tick at cycle %0d after the model's last tick", cycle));
        end
        sb_overrun = 1;
      end else begin
        if (tick.replay != sb_replay) begin
          replay_record_t record;
          sb_replay          = tick.replay;
          record.prefix      = tick.prefix;
          record.first_tick  = cycle;
          record.last_tick   = -1;
          record.verdict     = -1;
          record.signature   = '0;
          replay_log.push_back(record);
          noise_first        = int'(cfg.bisect_interval * cfg.interval_length) + 1;
          noise_last         = int'(cfg.bisect_interval * cfg.interval_length) + tick.prefix;
          noise_load         = 0;
          unload_mask        = '1;
          checkers.replay_end = noise_last;
          tp_check.replay_end = noise_last;
          if (tp_check.marked_tick >= 0) begin
            tb_error($sformatf("replay %0d begins after the one taken as the last of the run",
                               replay_log.size() + 1));
          end
          tp_check.final_replay = replay_ends_run();
          tp_check.clear_final_tick();
          load_first_tick.delete();
          coverage.sample_replay(tick.prefix, bisect_length);
        end
        sb_ticks++;
        sb_load  = tick.load;
        sb_index = tick.index;
        sb_pass  = tick.pass;
        sb_load_ended = tick.last;
        if (tick.first) load_first_tick[tick.load] = cycle;
        if (tick.replay > 0) replay_log[$].last_tick = cycle;
        if (trace_ticks) tick_trace.push_back(scan_in);
        if (tick.interval_end) interval_end_cycle[tick.interval] = cycle;
        check_cares(tick);
        if (tick.shift_en != chain_shift_en || tick.scan_in != scan_in) begin
          sb_mismatches++;
          if (sb_mismatches <= 3) begin
            tb_error($sformatf("cycle %0d load %0d pass %0d tick %0d: %s%s", cycle, tick.load,
                               tick.pass, tick.index,
                               tick.shift_en != chain_shift_en ?
                                 {"chain_shift_en_o ", chain_diff(tick.shift_en, chain_shift_en)} :
                                 "",
                               tick.scan_in != scan_in ?
                                 {" scan_in_o ", chain_diff(tick.scan_in, scan_in)} : ""));
          end
        end
        drop = drop_vector(tick);
        if (((scan_out ^ scan_out_clean) & hidden_chains) != '0) noise_ticks++;
        response = cut_scan_out ^ fault_flip;
        if (tick.observe && tick.load == flip_load && tick.index == flip_index && tick.pass == 0) begin
          for (int unsigned c = 0; c < CHAINS; c++) begin
            if (!drop[c]) begin
              planned_flip[c] = 1'b1;
              response[c]     = !response[c];
              break;
            end
          end
        end
        if (tick.observe) begin
          slice = run_model.observe(response);
          if (slice != (response & ~drop) && sb_x_hits++ < 3) begin
            tb_error($sformatf("cycle %0d load %0d: model slice differs from the drop rule, %s", cycle,
                               tick.load, chain_diff(response & ~drop, slice)));
          end
          if (cfg.topup) begin
            chan_expect_cycle.push_back(cycle + CHAN_LAT);
            chan_expect_value.push_back(run_model.chan_out);
          end
          if ((x_out & ~drop) != '0) begin
            sb_x_hits++;
            if (sb_x_hits <= 3) begin
              tb_error($sformatf("cycle %0d load %0d: unknown scan_out of an observed chain, %s",
                                 cycle, tick.load, chain_diff('0, x_out & ~drop)));
            end
          end
          if (tick.replay > 0 && tick.interval_end) begin
            int   prefix;
            sig_t value;
            replay_log[$].verdict   = run_model.replay_verdict(prefix, value);
            replay_log[$].signature = value;
          end
          if (!cfg.pattern_mask_enable && tick.replay == 0) begin
            for (int unsigned c = 0; c < CHAINS; c++) begin
              if (cfg.static_mask_enable && cfg.static_mask[c]) continue;
              if (tick.last) begin
                if (unobserved_run[c] >= CHAINS) begin
                  tb_error($sformatf("chain %0d unobserved for %0d loads", c, unobserved_run[c]));
                end
              end
            end
            if (tick.first) begin
              for (int unsigned c = 0; c < CHAINS; c++) unobserved_run[c]++;
            end
            for (int unsigned c = 0; c < CHAINS; c++) if (!drop[c]) unobserved_run[c] = 0;
          end
        end
        account_toggles(tick);
        if (tick.last && tick.replay > 0 && tick.load == noise_last) begin
          tp_check.final_replay = replay_is_last();
          if (tp_check.final_replay) tp_check.mark_final_tick();
        end
        if (tick.last && tick.replay == 0 && tick.load == int'(cfg.patterns())) tp_check.mark_final_tick();
      end
    end
  end

  // ==========================================================================
  // Tester channels
  // ==========================================================================

  function automatic int unsigned deepest_channel_output();
    int unsigned fanin[CHANNELS];
    int unsigned deepest = 0;
    column_t     column;
    foreach (fanin[out]) fanin[out] = 0;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      column = compactor_column(CHANNELS, CHAINS, c);
      for (int unsigned out = 0; out < CHANNELS; out++) fanin[out] += column[out];
    end
    foreach (fanin[out]) if (fanin[out] > deepest) deepest = fanin[out];
    return deepest;
  endfunction

  localparam int unsigned CHAN_LAT = deepest_channel_output() > 256 ? 4 : 3;

  longint                chan_expect_cycle[$];
  bit [CHANNELS-1:0]     chan_expect_value[$];
  bit [CHANNELS-1:0]     chan_words[$];
  bit [CHANNELS-1:0]     preset_words[$];
  int unsigned           chan_errors;
  int unsigned           chan_slices;

  amb_tester tester (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cycle_i         (cycle),
    .chan_in_req_i   (chan_in_req),
    .isolate_i       (isolate),
    .chain_shift_en_i(chain_shift_en),
    .chan_in_o       (chan_in)
  );

  // Signature words of SIG_UNLOAD and channel slices of BIST sessions
  localparam int unsigned SIG_WORDS = (MISR_W + CHANNELS - 1) / CHANNELS;

  bit [CHANNELS-1:0] sig_words_seen[$];
  longint            sig_last_cycle;
  longint            sig_stop = -1;
  longint            chan_quiet_from = -1;
  longint            test_mode_fall;
  logic              test_mode_q;
  longint            interval_end_cycle[int];
  int unsigned       bist_chan_slices;
  int unsigned       sig_errors;

  function automatic void sig_error(string message);
    if (sig_errors++ < 3) tb_error(message);
  endfunction

  always @(negedge clk) begin
    if (rst_n && test_mode_q && !test_mode) test_mode_fall = cycle;
    test_mode_q = rst_n ? test_mode : 1'b0;
    if (rst_n && chan_quiet_from >= 0 && cycle >= chan_quiet_from && chan_out_valid) begin
      tb_error($sformatf("chan_out_valid_o high in cycle %0d, abort requested in cycle %0d", cycle,
                         chan_quiet_from - 2));
      chan_quiet_from = -1;
    end
  end

  // A signature leaves after its interval ends, in consecutive free cycles
  always @(negedge clk) begin
    if (rst_n && sb_active) begin
      int unsigned count;
      int          interval;
      count    = sig_words_seen.size();
      interval = count / SIG_WORDS;
      if (chan_out_valid && chan_sig) begin
        if (cfg != null && !cfg.sig_unload) begin
          sig_error($sformatf("signature word in cycle %0d without SIG_UNLOAD", cycle));
        end
        if (!interval_end_cycle.exists(interval)) begin
          sig_error($sformatf("word %0d of interval %0d in cycle %0d before the interval ended",
                              count % SIG_WORDS, interval, cycle));
        end else if (interval_end_cycle[interval] >= cycle) begin
          sig_error($sformatf("word %0d of interval %0d in cycle %0d, its last tick is in cycle %0d",
                              count % SIG_WORDS, interval, cycle, interval_end_cycle[interval]));
        end
        sig_words_seen.push_back(chan_out);
        sig_last_cycle = cycle;
      end else if (chan_out_valid) begin
        if (cfg != null && !cfg.topup) bist_chan_slices++;
      end else if (count % SIG_WORDS != 0 && (sig_stop < 0 || cycle < sig_stop)) begin
        sig_error($sformatf("cycle %0d free inside signature %0d after %0d of its %0d words", cycle,
                            count / SIG_WORDS, count % SIG_WORDS, SIG_WORDS));
      end
    end
  end

  // Compactor output of every observed slice of a top-up session
  always @(negedge clk) begin
    if (rst_n && sb_active && cfg != null && cfg.topup) begin
      if (chan_out_valid && !chan_sig) begin
        chan_slices++;
        if (chan_expect_cycle.size() == 0) begin
          if (chan_errors++ < 3) tb_error($sformatf("chan_out_valid_o in cycle %0d without a slice", cycle));
        end else begin
          longint            due;
          bit [CHANNELS-1:0] value;
          due   = chan_expect_cycle.pop_front();
          value = chan_expect_value.pop_front();
          if ((due != cycle || value != chan_out) && chan_errors++ < 3) begin
            tb_error($sformatf("chan_out_o %0h in cycle %0d, model %0h due in cycle %0d", chan_out,
                               cycle, value, due));
          end
        end
      end
      // Slices still in the pipeline at an abort may be cut
      if (chan_expect_cycle.size() > 0 && chan_expect_cycle[0] < cycle) begin
        if ((sig_stop < 0 || chan_expect_cycle[0] < sig_stop) && chan_errors++ < 3) begin
          tb_error($sformatf("no chan_out_o word in cycle %0d", chan_expect_cycle[0]));
        end
        void'(chan_expect_cycle.pop_front());
        void'(chan_expect_value.pop_front());
      end
    end
  end

  // ==========================================================================
  // Session steps
  // ==========================================================================

  int unsigned done_rises;
  longint      done_cycle;
  logic        done_q;

  always @(negedge clk) begin
    if (rst_n && sm_done && !done_q) begin
      done_rises++;
      done_cycle = cycle;
    end
    done_q = rst_n ? sm_done : 1'b0;
  end

  // Cycles of the last fall of sm_busy_o and the last rise of irq_o, from
  // which the posting lag of irq_o is taken
  longint busy_fall_cycle = -1;
  longint irq_rise_cycle  = -1;
  logic   edge_busy_q;
  logic   edge_irq_q;

  always @(negedge clk) begin
    if (rst_n && edge_busy_q && !sm_busy) busy_fall_cycle = cycle;
    if (rst_n && !edge_irq_q && irq) irq_rise_cycle = cycle;
    edge_busy_q = rst_n && sm_busy;
    edge_irq_q  = rst_n && irq;
  end

  // ==========================================================================
  // Result checks
  // ==========================================================================

  // What a bisection run leaves as it found it
  typedef struct {
    bit [31:0] status;
    bit [31:0] fail_interval;
    bit [31:0] fail_map[8];
    bit [31:0] stalls;
    bit [31:0] irq_status;
    int        log_count;
    bit        log_overflow;
    bit [31:0] log[ERR_DEPTH];
    word_t     words[STORE_WORDS];
  } kept_state_t;

  // STATUS done, result, both source fields and error
  localparam bit [31:0] STATUS_KEPT = 32'h0000_0F3E;

  // Error log entry a run must add; a negative detail is not compared
  typedef struct {
    int code;
    int detail;
    int source;
  } log_expect_t;

  typedef log_expect_t log_list_t[$];

  typedef struct {
    result_e     result;
    bit          error;
    int          fail_interval;
    int unsigned intervals_done;
  } outcome_t;

  // Chain that a test wants to see held
  int held_chain = -1;
  bit held_seen;

  always @(negedge clk) begin
    if (held_chain >= 0 && (|chain_shift_en) && !chain_shift_en[held_chain] && sb_load > 0) held_seen = 1;
  end

  // ==========================================================================
  // Test sequences
  // ==========================================================================

  // Sequences live in a class because Verilator inlines every module task at
  // each call site, which makes one very large coroutine of the test list.
  class amb_tb_runner;

    `include "amb_tb_session.svh"

    // Rising level in the cycle returned
    task automatic sm_pulse_start(output longint request_cycle);
      @(negedge clk);
      sm_start      <= 1'b1;
      request_cycle = cycle;
      repeat (2) @(negedge clk);
      sm_start <= 1'b0;
    endtask

    task automatic sm_pulse_abort(output longint request_cycle);
      @(negedge clk);
      sm_abort      <= 1'b1;
      request_cycle = cycle;
      repeat (2) @(negedge clk);
      sm_abort <= 1'b0;
    endtask

    task automatic tck_rise();
      repeat (tck_half) @(negedge clk);
      tck <= 1'b1;
    endtask

    task automatic tck_fall();
      repeat (tck_half) @(negedge clk);
      tck <= 1'b0;
    endtask

    // One Capture-DR, Shift-DR, Update-DR pass; returns the value shifted out
    task automatic tdr_scan(input bit [TDR_BITS-1:0] value, output bit [TDR_BITS-1:0] captured,
                            output longint update_cycle);
      // A TAP enters Capture-DR at a rising edge and stays there until the next
      tck_rise();
      repeat (tap_lag) @(negedge clk);
      tdr_select <= 1'b1;
      capture_dr <= 1'b1;
      tck_fall();
      tck_rise();
      repeat (tap_lag) @(negedge clk);
      capture_dr <= 1'b0;
      shift_dr   <= 1'b1;
      // The TAP takes tdo_o on the falling edge, as its TDO retiming flop does
      for (int unsigned i = 0; i < TDR_BITS; i++) begin
        tck_fall();
        captured[i] = tdo;
        tdi <= value[i];
        repeat (tck_half) @(negedge clk);
        tck <= 1'b1;
      end
      repeat (tap_lag) @(negedge clk);
      shift_dr <= 1'b0;
      tck_fall();
      tck_rise();
      repeat (tap_lag) @(negedge clk);
      update_dr <= 1'b1;
      tck_fall();
      update_cycle = cycle;
      if (value[47:32] >= STORE_WINDOW) store_reads.allow_port_read((value[47:32] - STORE_WINDOW) / 8, cycle + 64);
      tck_rise();
      repeat (tap_lag) @(negedge clk);
      update_dr  <= 1'b0;
      tdr_select <= 1'b0;
      tck_fall();
    endtask

    task automatic tdr_write(input bit [15:0] address, input bit [31:0] data,
                             output longint update_cycle);
      bit [TDR_BITS-1:0] captured;
      tdr_scan({1'b0, 1'b1, address, data}, captured, update_cycle);
    endtask

    // A read needs a second scan to bring its data out
    task automatic tdr_read(input bit [15:0] address, output bit [31:0] data, output bit error);
      bit [TDR_BITS-1:0] captured;
      longint            update_cycle;
      tdr_scan({1'b0, 1'b0, address, 32'd0}, captured, update_cycle);
      repeat (8) @(negedge clk);
      tdr_scan({1'b0, 1'b0, address, 32'd0}, captured, update_cycle);
      data  = captured[31:0];
      error = captured[49];
      if (captured[47:32] != address) begin
        tb_error($sformatf("TDR captured address %04h, expected %04h", captured[47:32], address));
      end
    endtask

    task automatic idle_inputs();
      sm_start   <= 1'b0;
      sm_abort   <= 1'b0;
      tck        <= 1'b0;
      tdi        <= 1'b0;
      tdr_select <= 1'b0;
      capture_dr <= 1'b0;
      shift_dr   <= 1'b0;
      update_dr  <= 1'b0;
      tap_reset  <= 1'b0;
      apb.idle();
    endtask

    // A random phase within one cycle that keeps 2 ps away from the clock edges,
    // because a reset in the same time step as an edge races the assertions
    function automatic int unsigned reset_phase();
      int unsigned phase = rng.below(CLOCK_PS - 8) + 2;
      if (phase >= CLOCK_PS / 2 - 1) phase += 4;
      return phase;
    endfunction

    // Reset asserted at a random phase and released on a falling edge, with at
    // least one rising edge inside (reset_short_pulse covers shorter pulses)
    task automatic apply_reset(int unsigned cycles);
      #(reset_phase());
      rst_n = 1'b0;
      @(posedge clk);
      repeat (cycles) @(negedge clk);
      rst_n <= 1'b1;
    endtask

    function automatic void count_shift_toggles(cut_ref_t cut_ref, model_tick_t tick);
      gold_shift_cycles++;
      for (int unsigned c = 0; c < CHAINS; c++) begin
        if (!tick.shift_en[c]) continue;
        gold_cell_toggles += longint'(tick.scan_in[c] != cut_ref.value_of(cut_ref.cells[cut_ref.first[c]]));
        for (int unsigned p = cut_ref.first[c] + 1; p < cut_ref.first[c+1]; p++) begin
          gold_cell_toggles += longint'(cut_ref.value_of(cut_ref.cells[p]) !=
                                        cut_ref.value_of(cut_ref.cells[p-1]));
        end
      end
    endfunction

    // Adjacent-cell toggle rate of the captured responses
    function automatic void count_response_toggles(cut_ref_t cut_ref);
      for (int unsigned c = 0; c < CHAINS; c++) begin
        if (cfg.static_mask[c] && cfg.static_mask_enable) continue;
        for (int unsigned p = cut_ref.first[c] + 1; p < cut_ref.first[c+1]; p++) begin
          gold_response_pairs++;
          gold_response_toggles += longint'(cut_ref.value_of(cut_ref.cells[p]) !=
                                            cut_ref.value_of(cut_ref.cells[p-1]));
        end
      end
    endfunction

    // Whole session in software: model stimulus, CUT reference responses
    task automatic compute_goldens();
      cut_ref_t    cut_ref = new(GROUP_FIRST);
      model_tick_t tick;
      chain_vec_t  scan_out;
      chain_vec_t  x_out;
      chain_vec_t  slice;
      chain_vec_t  drop;
      int          patterns;
      int unsigned x_reports = 0;

      cut_ref.set_state(cut_state, cut_x_flag, cut_obs_state, cut_obs_x_flag, 1'b1);
      golden.delete();
      gold_shift_cycles     = 0;
      gold_cell_toggles     = 0;
      gold_response_pairs   = 0;
      gold_response_toggles = 0;
      if (gold_model.start() != 0) return;
      foreach (chan_words[n]) gold_model.chan_push(32'(chan_words[n]));
      patterns = gold_model.patterns();
      while (gold_model.next_tick(tick) == MODEL_OK) begin
        for (int unsigned c = 0; c < CHAINS; c++) begin
          scan_out[c] = cut_ref.scan_out(c);
          x_out[c]    = cut_ref.x_out(c);
        end
        if (tick.observe) begin
          slice = gold_model.observe(scan_out);
          drop  = drop_vector(tick);
          if (slice != (scan_out & ~drop) && x_reports++ < 3) begin
            tb_error($sformatf("model slice of load %0d tick %0d differs from the drop rule",
                               tick.load, tick.index));
          end
          if ((x_out & ~drop) != '0 && x_reports++ < 3) begin
            tb_error($sformatf("session lets an unknown response reach the MISR in load %0d",
                               tick.load));
          end
        end
        if (count_cell_toggles && tick.load > 0) count_shift_toggles(cut_ref, tick);
        cut_ref.shift(tick.shift_en, tick.scan_in);
        if (tick.last && tick.load < patterns) begin
          reference_capture(cut_ref, gold_model.tp_ctrl(tick.load), gold_model.tp_obs(tick.load));
          if (count_cell_toggles) count_response_toggles(cut_ref);
        end
      end
      for (int k = 0; k < int'(cfg.intervals); k++) golden.push_back(gold_model.signature(k));
    endtask

    // Store contents, registers and goldens of one session
    task automatic prepare_session(amb_session_cfg session, bit with_goldens = 1);
      if (mode_forced) session.set_capture_mode(forced_mode);
      cfg = session;
      pmask_of.delete();
      foreach (cfg.pmask_pattern[i]) pmask_of[cfg.pmask_pattern[i]] = cfg.pmask_value[i];
      store_session();
      if (cfg.topup) prepare_channel_words();
      program_registers(apb, cfg);
      if (cfg.topup && cfg.channels >= 1 && cfg.channels <= CHANNEL_LIMIT &&
          gold_model.warmup() != int'(cfg.warmup())) begin
        tb_error($sformatf("WARMUP %0d in the model, %0d by the loads rule", gold_model.warmup(),
                           cfg.warmup()));
      end
      if (!with_goldens) return;
      make_cut_known();
      compute_goldens();
      store_goldens();
    endtask

    // Channel words of a top-up session, from preset_words when a test has set them
    task automatic prepare_channel_words();
      int unsigned total = cfg.topup_words();
      int unsigned per_word = cfg.words_per_store_word();
      int unsigned distinct;
      chan_words.delete();
      if (preset_words.size() > 0) begin
        chan_words = preset_words;
        preset_words.delete();
      end
      if (cfg.stream_from_store && cfg.stream_words > 0) begin
        if (cfg.stream_base + cfg.stream_words > STORE_WORDS) begin
          tb_error($sformatf("stream region of %0d words does not fit the store", cfg.stream_words));
          cfg.stream_words = STORE_WORDS - cfg.stream_base;
        end

        // The region is read cyclically, so word n repeats word n mod (per_word * STREAM_WORDS)
        distinct = per_word * cfg.stream_words;
        while (chan_words.size() < distinct) chan_words.push_back(CHANNELS'(rng.next()));
        for (int unsigned w = 0; w < cfg.stream_words; w++) begin
          word_t word = rng.next();
          for (int unsigned i = 0; i < per_word; i++) begin
            for (int unsigned b = 0; b < cfg.channels; b++) begin
              word[i*cfg.channels+b] = chan_words[w*per_word+i][b];
            end
          end
          store.words[cfg.stream_base+w] = word;
          store_put(cfg.stream_base + w);
        end
        for (int unsigned n = distinct; n < total; n++) chan_words.push_back(chan_words[n%distinct]);
      end
      while (chan_words.size() < total) chan_words.push_back(CHANNELS'(rng.next()));
    endtask

    // Results posted before the current session started
    int unsigned session_rises;
    int unsigned session_stalls;

    // Test-point enable drops that only a watchdog explains, before the
    // current session or run
    int unsigned tp_drops_before;

    function automatic void check_no_tp_drop(string what);
      if (tp_check.watchdog_drops != tp_drops_before) begin
        tb_error($sformatf("test-point enables fell before test_mode_o in a %s that ended without a watchdog",
                           what));
      end
    endfunction

    // Checkers, scoreboard and model ready for a session about to start
    function automatic void arm_session();
      checkers.cfg = cfg;
      coverage.cfg = cfg;
      tp_check.cfg = cfg;
      checkers.start_session_monitor();
      checkers.run_mode = 0;
      tp_check.replay_end = -1;
      tp_drops_before = tp_check.watchdog_drops;
      checkers.window_checks = 1;
      checkers.quiet_from = -1;
      scoreboard_start();
      chan_expect_cycle.delete();
      chan_expect_value.delete();
      chan_slices      = 0;
      chan_errors      = 0;
      bist_chan_slices = 0;
      sig_words_seen.delete();
      sig_errors       = 0;
      sig_stop         = -1;
      chan_quiet_from  = -1;
      sig_last_cycle   = -1;
      test_mode_fall   = -1;
      run_started = run_model.start() == 0 && cfg.capture_check() < 0;
      if (!run_started) sb_active = 0;
      if (cfg.topup && !cfg.stream_from_store) begin
        foreach (chan_words[n]) run_model.chan_push(32'(chan_words[n]));
        tester.arm(1, cfg.warmup(), cfg.length, cfg.patterns(), chan_words);
      end else begin
        tester.disarm();
      end
      bench.tile.clear_counts();
      session_rises = done_rises;
    endfunction

    // Code of the first failing configuration check, -1 when the session is valid
    function automatic int expected_check();
      int code = run_model.config_check();
      if (code >= 0 && code < CHECK_CAPTURE_MODE) return code;
      if (cfg.capture_check() >= 0) return cfg.capture_check();
      return code;
    endfunction

    // Session start from one source; the request cycle is returned
    task automatic start_session(source_e source, output longint request_cycle);
      arm_session();
      case (source)
        SRC_SM:  sm_pulse_start(request_cycle);
        SRC_TDR: tdr_write(REG_CTRL, 32'h1, request_cycle);
        default: begin
          apb.write_ok(REG_CTRL, 32'h1);
          request_cycle = apb.last_cycle;
        end
      endcase

      // Accepted once busy or a result shows up
      for (int unsigned n = 0; n < 64 && !sm_busy && done_rises == session_rises; n++) @(negedge clk);
    endtask

    // Waits for the session's result and a few cycles more
    task automatic wait_result(longint limit, output bit posted);
      longint deadline = cycle + limit;
      posted = 0;
      while (cycle < deadline && !posted) begin
        @(negedge clk);
        posted = done_rises > session_rises;
      end
      if (!posted) tb_error($sformatf("no result posted within %0d cycles", limit));
      repeat (4) @(negedge clk);
    endtask

    // Posted result against the model's view of the session
    task automatic finish_session(source_e source, bit ended_early = 0);
      bit posted;
      wait_result(session_limit(cfg), posted);
      check_result(expected_result(ended_early), source);
    endtask

    // Abort at a known cycle, with the enables checked from two cycles later
    task automatic abort_session(source_e source, output longint request_cycle);
      longint update_cycle;
      checkers.window_checks = 0;
      case (source)
        SRC_SM: begin
          fork
            sm_pulse_abort(request_cycle);
            begin
              @(negedge clk);
              checkers.quiet_from = cycle + 2;
              tester.quiet_from   = cycle + 2;
              chan_quiet_from     = cycle + 2;
              sig_stop            = cycle;
            end
          join
        end
        SRC_TDR: begin
          tdr_write(REG_CTRL, 32'h2, update_cycle);
          request_cycle = update_cycle;
          sig_stop      = request_cycle;
        end
        default: begin
          apb.write_ok(REG_CTRL, 32'h2);
          request_cycle = apb.last_cycle;
          quiet_after(request_cycle);
        end
      endcase
    endtask


    // What the block must report, from the model's view of the session
    function automatic outcome_t expected_result(bit ended_early);
      outcome_t outcome;
      int      done = run_started ? run_model.intervals_done() : 0;
      outcome.intervals_done = done;
      outcome.fail_interval  = -1;
      outcome.error          = ended_early;
      for (int k = 0; k < done; k++) begin
        if (run_model.signature(k) != golden[k] && outcome.fail_interval < 0) outcome.fail_interval = k;
      end
      if (outcome.fail_interval >= 0) outcome.result = RESULT_FAIL;
      else if (!ended_early && done == int'(cfg.intervals)) outcome.result = RESULT_PASS;
      else outcome.result = RESULT_INCOMPLETE;
      return outcome;
    endfunction

    function automatic string result_name(result_e result);
      case (result)
        RESULT_PASS:       return "pass";
        RESULT_FAIL:       return "fail";
        RESULT_INCOMPLETE: return "incomplete";
        default:           return "none";
      endcase
    endfunction

    // Posted result, registers, fail map and dumped signatures
    task automatic check_result(outcome_t outcome, source_e source);
      bit [31:0] status;
      bit [31:0] value;
      result_e   result;
      int        done = outcome.intervals_done;
      sig_t      dumped;
      word_t     word;

      apb.read_ok(REG_STATUS, status);
      result = result_e'(status[3:2]);
      if (result != outcome.result || !status[1]) begin
        tb_error($sformatf("[%s] result %s (done %0b), expected %s after %0d of %0d intervals",
                           cfg.describe(), result_name(result), status[1], result_name(outcome.result),
                           done, cfg.intervals));
      end
      if (sm_pass != (outcome.result == RESULT_PASS) || sm_fail != (outcome.result == RESULT_FAIL) ||
          !sm_done) begin
        tb_error($sformatf("sm_done_o %0b sm_pass_o %0b sm_fail_o %0b, expected %s", sm_done, sm_pass,
                           sm_fail, result_name(outcome.result)));
      end
      if (sm_error != outcome.error || status[8] != outcome.error) begin
        tb_error($sformatf("sm_error_o %0b STATUS.error %0b, expected %0b", sm_error, status[8],
                           outcome.error));
      end
      if (sm_source != source || status[11:9] != source ||
          status[5:4] != (source == SRC_IJTAG ? 2'd0 : source[1:0])) begin
        tb_error($sformatf("source %0d (STATUS.source %0d, bits 5:4 %0d), expected %0d", sm_source,
                           status[11:9], status[5:4], source));
      end

      // First failing interval and fail map
      apb.read_ok(REG_FAIL_INTERVAL, value);
      if (outcome.fail_interval >= 0) begin
        if (!value[31] || value[7:0] != outcome.fail_interval || sm_fail_interval != outcome.fail_interval) begin
          tb_error($sformatf("first failing interval %0d (valid %0b, pin %0d), expected %0d",
                             value[7:0], value[31], sm_fail_interval, outcome.fail_interval));
        end
      end else if (value[31] || sm_fail_interval != 0) begin
        tb_error($sformatf("failing interval %0d reported, none expected", value[7:0]));
      end
      for (int unsigned n = 0; n < (cfg.intervals + 31) / 32 && n < 8; n++) begin
        bit [31:0] map = '0;
        apb.read_ok(16'(REG_FAIL_MAP0 + 4 * n), value);
        for (int unsigned b = 0; b < 32; b++) begin
          int k = 32 * n + b;
          if (k < done) map[b] = run_model.signature(k) != golden[k];
        end
        if (value != map) begin
          tb_error($sformatf("FAIL_MAP%0d %08h, expected %08h", n, value, map));
        end
      end

      // Signature words on the channels, a prefix of them after an early end
      if (cfg.sig_unload) begin
        bit [CHANNELS-1:0] expected_words[$];
        int                differ;
        for (int k = 0; k < done; k++) begin
          for (int i = 0; i < int'(SIG_WORDS); i++) expected_words.push_back(run_model.sig_word(k, i));
        end
        differ = first_difference(sig_words_seen, expected_words);
        if (outcome.error ? differ < sig_words_seen.size() : sig_words_seen != expected_words) begin
          tb_error($sformatf("%0d signature words on chan_out_o, expected %0d, first differs at word %0d",
                             sig_words_seen.size(), expected_words.size(), differ));
        end
        if (sig_words_seen.size() > 0 && test_mode_fall >= 0 && sig_last_cycle >= test_mode_fall) begin
          tb_error($sformatf("test_mode_o fell in cycle %0d, the last signature word left in cycle %0d",
                             test_mode_fall, sig_last_cycle));
        end
      end else if (sig_words_seen.size() > 0) begin
        tb_error($sformatf("%0d signature words on chan_out_o without SIG_UNLOAD", sig_words_seen.size()));
      end

      // Dumped signatures against the model, the region untouched without DUMP_ENABLE
      if (!cfg.dump_enable) begin
        for (int unsigned w = 0; w < cfg.intervals * MW && w < 4; w++) begin
          apb.store_read(cfg.dump_base + w, word);
          if (word != dump_marker(w)) tb_error("signature dumped without DUMP_ENABLE");
        end
      end
      if (cfg.dump_enable) begin
        for (int k = 0; k < done; k++) begin
          read_dump(k, dumped);
          if (dumped != run_model.signature(k)) begin
            tb_error($sformatf("[%s] seed %0d interval %0d: dumped signature %0h, model %0h",
                               cfg.describe(), seed, k, dumped, run_model.signature(k)));
          end
        end
      end
    endtask

    function automatic int first_difference(bit [CHANNELS-1:0] seen[$], bit [CHANNELS-1:0] expected[$]);
      foreach (seen[i]) if (i >= expected.size() || seen[i] != expected[i]) return i;
      return seen.size();
    endfunction

    // Checks that only hold for a session that ran to its end
    task automatic check_complete_session();
      model_tick_t tick;
      bit [31:0]   stalls;
      if (sb_active && run_model.next_tick(tick) == MODEL_OK) begin
        tb_error($sformatf("session ended after %0d ticks, the model has more (load %0d)", sb_ticks,
                           tick.load));
      end
      if (sb_mismatches > 0) tb_error($sformatf("%0d ticks differ from the model", sb_mismatches));
      apb.read_ok(REG_STALLS, stalls);
      session_stalls = stalls[15:0];
      if (cfg.topup) begin
        if (chan_expect_cycle.size() > 0) tb_error("chan_out_o words missing at the end");
        if (!cfg.stream_from_store) tester.check_complete();
      end
      if (int'(stalls[15:0]) != checkers.measured_stalls()) begin
        tb_error($sformatf("STALLS %0d, measured %0d (%0d held inside loads, %0d beyond the 2-cycle boundary overhead, %0d at the start)",
                           stalls[15:0], checkers.measured_stalls(), checkers.held_cycles,
                           checkers.extra_overhead(), checkers.start_stalls()));
      end
      if (checkers.windows_checked != cfg.patterns()) begin
        tb_error($sformatf("%0d capture windows checked, expected %0d", checkers.windows_checked,
                           cfg.patterns()));
      end
      if (checkers.boundaries != cfg.patterns()) begin
        tb_error($sformatf("%0d load boundaries seen, expected %0d", checkers.boundaries,
                           cfg.patterns()));
      end
      if (bench.tile.reset_requests != 1 || bench.tile.isolations != 1) begin
        tb_error($sformatf("%0d tile resets and %0d isolations in one session", bench.tile.reset_requests,
                           bench.tile.isolations));
      end
      if (isolate || tile_reset_req || quiesce_req || test_mode || scan_en || se) begin
        tb_error("tile outputs still asserted after the result");
      end
      if (scan_noise_enable && sb_ticks > 0 && noise_ticks == 0) begin
        tb_error("no tick carried noise on an unobserved chain");
      end
      check_no_tp_drop("session");
    endtask

    // A whole session from start to checked result
    task automatic run_session(amb_session_cfg session, source_e source = SRC_APB);
      prepare_session(session);
      run_prepared(source);
    endtask

    task automatic run_prepared(source_e source = SRC_APB);
      longint   request_cycle;
      bit       posted;
      outcome_t outcome;
      start_session(source, request_cycle);
      wait_result(session_limit(cfg), posted);
      if (!posted) return;
      outcome = expected_result(0);
      tb_note($sformatf("[%s] %s after %0d ticks, %0d of %0d intervals, %0d BIST slices on chan_out_o, first tick %0d cycles after se rose",
                        cfg.describe(), result_name(outcome.result), sb_ticks, outcome.intervals_done,
                        cfg.intervals, bist_chan_slices, checkers.start_gap));
      check_result(outcome, source);
      check_complete_session();
    endtask

    // Cycle bound of one session, well above its nominal length
    function automatic longint session_limit(amb_session_cfg session);
      longint per_load = longint'(2 * session.length * session.shift_period() + session.window() + 40);
      return 4000 + 2 * (session.patterns() + 2) * per_load;
    endfunction



    // Load numbers of the error-log details, counted in the session or in
    // the replay in progress from the model's ticks so far. A grant timeout
    // names the load that waited, which after the last load of a replay is
    // load 0 of the next.
    function automatic int grant_load();
      if (sb_load < 0 || (sb_replay > 0 && sb_load_ended && sb_load == noise_last)) return 0;
      return (sb_load + 1) & 16'hFFFF;
    endfunction

    // Zero low-order bytes of a WATCHDOG value
    function automatic int unsigned watchdog_zero_bytes(int unsigned units);
      int unsigned zero_bytes = 0;
      while (zero_bytes < 3 && units[8*zero_bytes+:8] == 8'd0) zero_bytes++;
      return zero_bytes;
    endfunction

    // Cycle in which a watchdog of the given units acts, from the cycle in
    // which the request acted. Each low-order byte of the count that is zero
    // adds one cycle.
    function automatic longint watchdog_cycle(longint acted, int unsigned units);
      return acted + longint'(units) * WATCHDOG_UNIT + 2 + watchdog_zero_bytes(units);
    endfunction

    // A watchdog that acts in some cycle from lo to hi names the load of the
    // last tick before it, so a load whose first tick falls in that window
    // allows two numbers. A replay is in progress from its ISOLATE cycle, so
    // when a test gives that cycle of a replay that has not ticked, a
    // watchdog from then on names load 0.
    function automatic void watchdog_loads(longint lo, longint hi, output int low, output int high,
                                           input longint replay_from = -1);
      low  = 0;
      high = 0;
      foreach (load_first_tick[p]) begin
        if (load_first_tick[p] < lo) low = p & 16'hFFFF;
        if (load_first_tick[p] <= hi) high = p & 16'hFFFF;
      end
      if (replay_from >= 0 && last_tick_cycle < replay_from) begin
        if (lo >= replay_from) low = 0;
        if (hi >= replay_from) high = 0;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Bisection runs
    // ------------------------------------------------------------------------

    // Session with the done interrupt enabled, which also measures the lag
    // from the fall of sm_busy_o to the rise of irq_o
    task automatic run_prepared_measured(source_e source = SRC_APB);
      apb.write_ok(REG_IRQ_STATUS, 32'h1);
      apb.write_ok(REG_IRQ_ENABLE, 32'h1);
      busy_fall_cycle = -1;
      irq_rise_cycle  = -1;
      run_prepared(source);
      if (busy_fall_cycle < 0 || irq_rise_cycle < busy_fall_cycle) begin
        tb_error($sformatf("irq_o rose in cycle %0d, sm_busy_o fell in cycle %0d", irq_rise_cycle,
                           busy_fall_cycle));
      end else begin
        post_lag = int'(irq_rise_cycle - busy_fall_cycle);
      end
      apb.write_ok(REG_IRQ_ENABLE, 32'h0);
    endtask

    task automatic read_kept(output kept_state_t kept, input bit with_store = 1);
      bit [31:0] value;
      apb.read_ok(REG_STATUS, kept.status);
      apb.read_ok(REG_FAIL_INTERVAL, kept.fail_interval);
      for (int unsigned n = 0; n < 8; n++) apb.read_ok(16'(REG_FAIL_MAP0 + 4 * n), kept.fail_map[n]);
      apb.read_ok(REG_STALLS, kept.stalls);
      apb.read_ok(REG_IRQ_STATUS, kept.irq_status);
      apb.read_ok(REG_ERR_STATUS, value);
      kept.log_count    = int'(value[3:0]);
      kept.log_overflow = value[4];
      for (int unsigned i = 0; i < ERR_DEPTH; i++) apb.read_ok(16'(REG_ERR_LOG0 + 4 * i), kept.log[i]);
      foreach (kept.words[w]) kept.words[w] = '0;
      if (with_store) for (int unsigned w = 0; w < STORE_WORDS; w++) apb.store_read(w, kept.words[w]);
    endtask

    function automatic log_list_t log_entry(int code, int detail, source_e source);
      log_list_t entries;
      if (code >= 0) entries.push_back('{code, detail, int'(source)});
      return entries;
    endfunction

    // Session results, interrupt bits, STALLS and store as before the run,
    // and the error log grown by the entries given. The bisect interrupt bit
    // is expected set unless a test has cleared it after the posting.
    task automatic check_kept(kept_state_t earlier, log_list_t entries, bit with_store = 1,
                              bit bisect_bit = 1);
      kept_state_t after;
      int          added;
      read_kept(after, with_store);
      if ((after.status & STATUS_KEPT) != (earlier.status & STATUS_KEPT) || after.status[0]) begin
        tb_error($sformatf("STATUS %08h after the run, %08h before", after.status, earlier.status));
      end
      if (after.fail_interval != earlier.fail_interval || after.fail_map != earlier.fail_map) begin
        tb_error($sformatf("FAIL_INTERVAL %08h FAIL_MAP0 %08h after the run, %08h and %08h before",
                           after.fail_interval, after.fail_map[0], earlier.fail_interval,
                           earlier.fail_map[0]));
      end
      if (after.stalls != earlier.stalls) tb_error($sformatf("STALLS %0d after the run, %0d before",
                                                            after.stalls, earlier.stalls));
      if (after.irq_status[1:0] != earlier.irq_status[1:0] || after.irq_status[4] != bisect_bit) begin
        tb_error($sformatf("IRQ_STATUS %02h after the run, %02h before, bisect bit %0b expected",
                           after.irq_status, earlier.irq_status, bisect_bit));
      end
      foreach (after.words[w]) begin
        if (after.words[w] != earlier.words[w]) begin
          tb_error($sformatf("store word %0d is %016h after the run, %016h before", w, after.words[w],
                             earlier.words[w]));
          break;
        end
      end

      // Errors past the eighth entry since the last clear are not stored.
      // They set the overflow flag and the error interrupt bit.
      added = earlier.log_count + entries.size() > ERR_DEPTH ? ERR_DEPTH - earlier.log_count : entries.size();
      if (entries.size() > 0 && !after.irq_status[IRQ_ERROR]) tb_error("error interrupt bit not set by an error");
      for (int unsigned i = 0; i < earlier.log_count && i < ERR_DEPTH; i++) begin
        if (after.log[i] != earlier.log[i]) begin
          tb_error($sformatf("error log entry %0d is %08h after the run, %08h before", i, after.log[i],
                             earlier.log[i]));
        end
      end
      if (after.log_count != earlier.log_count + added ||
          after.log_overflow != (earlier.log_overflow || added < entries.size())) begin
        tb_error($sformatf("error log of %0d entries (overflow %0b) after the run, %0d (overflow %0b) before, %0d errors expected",
                           after.log_count, after.log_overflow, earlier.log_count, earlier.log_overflow,
                           entries.size()));
      end else begin
        foreach (entries[i]) begin
          bit [31:0] entry;
          if (earlier.log_count + i >= ERR_DEPTH) break;
          entry = after.log[earlier.log_count+i];
          if (entry[7:0] != entries[i].code || entry[10:8] != entries[i].source ||
              (entries[i].detail >= 0 && int'(entry[31:16]) != entries[i].detail)) begin
            tb_error($sformatf("error log entry %08h, expected code %02h source %0d detail %0d", entry,
                               entries[i].code, entries[i].source, entries[i].detail));
          end
        end
      end
    endtask

    // Table of interval k from the golden model's session, after the mask
    // list unless a base is given, and the two run registers
    task automatic prepare_bisect(int unsigned interval, int base = -1, bit with_table = 1);
      cfg.bisect_interval = interval;
      if (base >= 0) cfg.bisect_base = base;
      else if (!cfg.place_bisect_table()) tb_error($sformatf("bisection table of %0d words does not fit",
                                                             cfg.interval_length * MW));
      if (with_table && interval < cfg.intervals) begin
        for (int unsigned m = 1; m <= cfg.interval_length; m++) begin
          sig_t value = gold_model.prefix_signature(interval, m);
          if (cfg.bisect_base + m * MW > STORE_WORDS) break;
          if (m == cfg.interval_length && value != golden[interval]) begin
            tb_error($sformatf("golden %0d of the table differs from the golden of interval %0d", m,
                               interval));
          end
          store.put_sig(cfg.bisect_base, m - 1, value);
          for (int unsigned w = 0; w < MW; w++) store_put(cfg.bisect_base + (m - 1) * MW + w);
        end
      end
      apb.write_ok(REG_BISECT, cfg.bisect_word());
      apb.write_ok(REG_BISECT_BASE, 32'(cfg.bisect_base));
    endtask

    // Checkers, scoreboard and model ready for a run about to be requested
    function automatic void arm_bisect();
      checkers.cfg = cfg;
      coverage.cfg = cfg;
      tp_check.cfg = cfg;
      checkers.start_session_monitor();
      checkers.run_mode      = 1;
      checkers.window_checks = 1;
      checkers.quiet_from    = -1;
      scoreboard_start();
      chan_expect_cycle.delete();
      chan_expect_value.delete();
      sig_words_seen.delete();
      sig_errors      = 0;
      sig_stop        = -1;
      chan_quiet_from = -1;
      bisect_length   = int'(cfg.interval_length);
      run_started     = run_model.bisect_start() == 0 && cfg.capture_check() < 0;
      if (!run_started) sb_active = 0;
      tester.disarm();
      bench.tile.clear_counts();
      pmu.requests    = 0;
      session_rises   = done_rises;
      tp_drops_before = tp_check.watchdog_drops;
      run_port_errors = 0;
      run_post_cycle  = -1;
    endfunction

    // Run request from APB, the TDR or the 1687 client; the request cycle is
    // the last cycle of the write as far as the testbench sees it
    task automatic request_bisect(source_e source, output longint request_cycle);
      case (source)
        SRC_TDR: tdr_write(REG_CTRL, 32'h8, request_cycle);
        SRC_IJTAG: begin
          ijtag_write(REG_CTRL, 32'h8);
          request_cycle = cycle;
        end
        default: begin
          apb.write_ok(REG_CTRL, 32'h8);
          request_cycle = apb.last_cycle;
        end
      endcase
    endtask

    task automatic start_bisect(source_e source, output longint request_cycle);
      apb.write_ok(REG_IRQ_STATUS, 32'h10);
      apb.write_ok(REG_IRQ_ENABLE, 32'h10);
      arm_bisect();
      run_busy      = 1;
      run_watch_irq = 1;
      request_bisect(source, request_cycle);
    endtask

    task automatic wait_bisect(longint limit, output bit posted);
      longint deadline = cycle + limit;
      while (run_busy && cycle < deadline) @(negedge clk);
      posted = !run_busy;
      if (!posted) begin
        bit [31:0] status;
        bit [31:0] result;
        bit [31:0] progress;
        run_busy = 0;
        apb.read_ok(REG_STATUS, status);
        apb.read_ok(REG_BISECT_STATUS, result);
        apb.read_ok(REG_PROGRESS, progress);
        tb_error($sformatf("no bisection result posted within %0d cycles: STATUS %08h BISECT_STATUS %08h PROGRESS %08h, %0d ticks in %0d replays",
                           limit, status, result, progress, sb_ticks, replay_log.size()));
      end
      repeat (4) @(negedge clk);
    endtask

    // Cycle bound of a run of full replays
    function automatic longint run_limit(amb_session_cfg session);
      int unsigned replays = 1;
      while ((1 << (replays - 1)) < session.interval_length) replays++;
      return longint'(replays) * session_limit(session);
    endfunction

    // Result registers against the expected outcome
    task automatic check_bisect_registers(bisect_outcome_t expected);
      bit [31:0] value;
      bit [31:0] words[4];
      sig_t      seen = '0;
      bit        found = expected.cause == BISECT_FOUND;
      apb.read_ok(REG_BISECT_STATUS, value);
      if (value[0] || !value[1] || value[4:2] != expected.cause || int'(value[12:8]) != expected.replays) begin
        tb_error($sformatf("[%s] BISECT_STATUS %08h: busy %0b done %0b cause %0d replays %0d, expected cause %0d after %0d replays",
                           cfg.describe(), value, value[0], value[1], value[4:2], value[12:8],
                           expected.cause, expected.replays));
      end
      apb.read_ok(REG_BISECT_PATTERN, value);
      if (value != (found ? {1'b1, 7'd0, 24'(expected.pattern)} : 32'd0)) begin
        tb_error($sformatf("BISECT_PATTERN %08h, expected pattern %0d (valid %0b)", value,
                           expected.pattern, found));
      end
      for (int unsigned w = 0; w < 4; w++) apb.read_ok(16'(REG_BISECT_SIG0 + 4 * w), words[w]);
      for (int unsigned b = 0; b < 128; b++) begin
        if (b < MISR_W) seen[b] = words[b/32][b%32];
        else if (words[b/32][b%32]) begin
          tb_error($sformatf("BISECT_SIG%0d bit %0d set, at or above MISR_W", b / 32, b % 32));
          break;
        end
      end
      if (seen != (found ? expected.signature : '0)) begin
        tb_error($sformatf("BISECT_SIG %0h, expected %0h", seen, found ? expected.signature : '0));
      end
      coverage.sample_run(expected.cause, cfg.capture_mode(), int'(cfg.interval_length),
                          found ? expected.pattern - int'(cfg.bisect_interval * cfg.interval_length) + 1 : 0);
    endtask

    // Nominal cycles from the first tick of load 0 to the last tick of load E
    function automatic longint replay_cycles(int unsigned last_load);
      longint total = 0;
      int unsigned ticks;
      for (int unsigned p = 0; p < last_load; p++) begin
        total += cfg.scan_cycles(cfg.split_loads() && p == 0) + cfg.window() + 2;
      end
      ticks = cfg.split_loads() && last_load == cfg.patterns() ? 2 * cfg.length : cfg.length;
      return total + longint'(ticks - 1) * cfg.shift_period();
    endfunction

    // Checks of a run that went to its end: scan-in of every replay, one
    // handshake of each kind, loads and windows, and the run length
    task automatic check_complete_run(bit timed = 1);
      model_tick_t tick;
      longint      nominal = 0;
      longint      measured;
      int unsigned windows = 0;
      if (sb_active && run_model.next_tick(tick) == MODEL_OK) begin
        tb_error($sformatf("run ended after %0d ticks, the model has more (replay %0d load %0d)", sb_ticks,
                           tick.replay, tick.load));
      end
      if (sb_mismatches > 0) tb_error($sformatf("%0d ticks differ from the model", sb_mismatches));
      if (replay_log.size() != run_model.bisect_result().replays) begin
        tb_error($sformatf("%0d replays seen, the model ran %0d", replay_log.size(),
                           run_model.bisect_result().replays));
      end
      if (sb_active && replay_log.size() > 0 && tp_check.marked_tick < 0) begin
        tb_error($sformatf("replay %0d ended the run without being taken as the last", replay_log.size()));
      end
      foreach (replay_log[r]) begin
        int unsigned last_load = cfg.bisect_interval * cfg.interval_length + replay_log[r].prefix;
        windows += last_load;
        nominal += replay_cycles(last_load);
        if (replay_log[r].verdict < 0) tb_error($sformatf("replay %0d was never compared", r + 1));
      end
      if (checkers.windows_checked != windows) begin
        tb_error($sformatf("%0d capture windows checked in the run, expected %0d", checkers.windows_checked,
                           windows));
      end
      if (checkers.replay_gaps.size() != replay_log.size() - 1) begin
        tb_error($sformatf("%0d gaps between %0d replays", checkers.replay_gaps.size(), replay_log.size()));
      end
      foreach (checkers.replay_gaps[g]) begin
        nominal += REPLAY_GAP;
        if (timed && checkers.replay_gaps[g] != REPLAY_GAP) begin
          tb_error($sformatf("gap %0d between replays %0d and %0d cycles, expected %0d", g + 1,
                             checkers.replay_gaps[g], g + 2, REPLAY_GAP));
        end
      end
      if (pmu.requests != 1 || bench.tile.quiesce_requests != 1 || bench.tile.isolations != 1 || bench.tile.reset_requests != 1) begin
        tb_error($sformatf("%0d power, %0d quiesce, %0d isolation and %0d tile-reset requests in one run",
                           pmu.requests, bench.tile.quiesce_requests, bench.tile.isolations, bench.tile.reset_requests));
      end
      if (isolate || tile_reset_req || quiesce_req || test_mode || scan_en || se) begin
        tb_error("tile outputs still asserted after the run");
      end
      if (scan_noise_enable && sb_ticks > 0 && noise_ticks == 0) tb_error("no tick carried noise on a hidden chain");
      check_no_tp_drop("run");
      if (replay_log.size() > 0) begin
        measured = replay_log[$].last_tick - replay_log[0].first_tick;
        tb_note($sformatf("run of %0d replays: %0d cycles from the first tick to the last, %0d by the formula, gap %0d",
                          replay_log.size(), measured, nominal,
                          checkers.replay_gaps.size() > 0 ? checkers.replay_gaps[0] : -1));
        if (timed && measured != nominal) tb_error($sformatf("run length %0d cycles, formula gives %0d", measured,
                                                             nominal));
      end
    endtask

    // Whole run from request to checked result, on whatever the CUT answers
    task automatic run_bisect(source_e source, bisect_outcome_t expected, output bisect_outcome_t seen);
      longint      request_cycle;
      bit          posted;
      kept_state_t earlier;
      read_kept(earlier);
      start_bisect(source, request_cycle);
      wait_bisect(run_limit(cfg), posted);
      seen = run_model.bisect_result();
      if (!posted) return;
      if (seen.cause != expected.cause || seen.replays != expected.replays || seen.pattern != expected.pattern ||
          seen.signature != expected.signature) begin
        tb_error($sformatf("model run gives cause %0d pattern %0d after %0d replays, expected cause %0d pattern %0d after %0d",
                           seen.cause, seen.pattern, seen.replays, expected.cause, expected.pattern,
                           expected.replays));
      end
      tb_note($sformatf("[%s] k=%0d: cause %0d, pattern %0d after %0d replays (m %s)", cfg.describe(),
                        cfg.bisect_interval, seen.cause, seen.pattern, seen.replays, prefix_list()));
      check_bisect_registers(seen);
      check_kept(earlier, log_entry(-1, 0, source));
      check_complete_run();
    endtask

    function automatic string prefix_list();
      string text = "";
      foreach (replay_log[r]) text = {text, r == 0 ? "" : ",", $sformatf("%0d%s", replay_log[r].prefix,
                                                                         replay_log[r].verdict > 0 ? "f" : "p")};
      return text;
    endfunction

    `include "amb_shared_steps.sv"
    `include "amb_top_tests.sv"
    `include "amb_diag_tests.sv"
    `include "amb_cov_tests.sv"
    `include "amb_los_tests.sv"
    `include "amb_tp_tests.sv"
    `include "amb_ijtag_tests.sv"
    `include "amb_map_tests.sv"
    `include "amb_bisect_tests.sv"
    `include "amb_watchdog_tests.sv"
    `include "amb_pwr_tests.sv"
    `include "amb_regs_tests.sv"
    `include "amb_meet_tests.sv"
    `include "amb_parity_tests.sv"
    `include "amb_rule_tests.sv"
  endclass

  amb_tb_runner runner;

  initial begin
    string name;
    string mode_name;
    rst_n      = 1'b0;
    max_cycles = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("TAP_LAG=%d", tap_lag));
    if ($value$plusargs("CAPTURE_MODE=%s", mode_name)) begin
      mode_forced = 1;
      case (mode_name)
        "sa":    forced_mode = STUCK_AT;
        "loc":   forced_mode = LAUNCH_ON_CAPTURE;
        "los":   forced_mode = LAUNCH_ON_SHIFT;
        default: $fatal(1, "CAPTURE_MODE %s is not sa, loc or los", mode_name);
      endcase
    end
    test_name = name;
    rng   = new(seed);
    apb_rng = new(seed ^ 64'h5a5a);
    apb   = new(apb_bus, apb_rng);
    tester.rng = new(seed ^ 64'h3c3c);
    noise_rng  = new(seed ^ 64'h6d6d);
    tester.disarm();
    apb.idle_max = rng.below(3);
    store = new();
    run_model  = new();
    gold_model = new();
    apb.mirrors.push_back(run_model);
    apb.mirrors.push_back(gold_model);
    store_reads.model = run_model;
    store_reads.image = store;
    runner = new();
    runner.idle_inputs();
    $display("[%0t] %s: seed %0d, build CHAINS=%0d MAX_LEN=%0d PRPG_W=%0d MISR_W=%0d GROUPS=%0d CHANNELS=%0d SE_PIPE=%0d PHASES=%0d TP_CTRL=%0d TP_OBS=%0d%s",
             $time, test_name, seed, CHAINS, MAX_LEN, PRPG_W, MISR_W, GROUPS, CHANNELS, SE_PIPE,
             PHASES, TP_CTRL, TP_OBS,
             mode_forced ? {", every session ", capture_mode_name(forced_mode)} : "");
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);
    runner.run_test(name);
    finish_test();
  end


  // ==========================================================================
  // Port checkers of every test
  // ==========================================================================

  amb_abort_check #(
    .CHAINS (CHAINS),
    .GROUPS (GROUPS),
    .SE_PIPE(SE_PIPE)
  ) abort_check (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .psel_i          (apb_bus.psel),
    .penable_i       (apb_bus.penable),
    .pwrite_i        (apb_bus.pwrite),
    .paddr_i         (apb_bus.paddr),
    .pwdata_i        (apb_bus.pwdata),
    .pstrb_i         (apb_bus.pstrb),
    .pready_i        (apb_bus.pready),
    .pslverr_i       (apb_bus.pslverr),
    .quiesce_ack_i   (quiesce_ack),
    .test_mode_i     (test_mode),
    .tile_reset_req_i(tile_reset_req),
    .tile_reset_ack_i(tile_reset_ack),
    .pwr_grant_i     (pwr_grant),
    .scan_en_i       (scan_en),
    .se_i            (se),
    .chain_shift_en_i(chain_shift_en),
    .capture_en_i    (capture_en),
    .sm_abort_i      (sm_abort),
    .sm_busy_i       (sm_busy)
  );

  amb_tp_check #(
    .CHAINS (CHAINS),
    .GROUPS (GROUPS),
    .PHASES (PHASES),
    .TP_CTRL(TP_CTRL),
    .TP_OBS (TP_OBS)
  ) tp_check (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .psel_i          (apb_bus.psel),
    .penable_i       (apb_bus.penable),
    .pwrite_i        (apb_bus.pwrite),
    .paddr_i         (apb_bus.paddr),
    .pwdata_i        (apb_bus.pwdata),
    .pstrb_i         (apb_bus.pstrb),
    .pready_i        (apb_bus.pready),
    .pslverr_i       (apb_bus.pslverr),
    .sm_abort_i      (sm_abort),
    .test_mode_i     (test_mode),
    .scan_en_i       (scan_en),
    .se_i            (se),
    .chain_shift_en_i(chain_shift_en),
    .capture_en_i    (capture_en),
    .tp_ctrl_en_i    (tp_ctrl_en),
    .tp_obs_en_i     (tp_obs_en)
  );

  // TDR and client commands, as both checkers below see them
  scan_command_t scan_command[SCAN_PORTS];
  int unsigned   scan_count  [SCAN_PORTS];

  amb_cmd_snoop cmd_snoop (
    .rst_ni            (rst_n),
    .cycle_i           (cycle),
    .tck_i             (tdr_on_net ? ijtag_tck : tck),
    .tdi_i             (tdi),
    .tdr_select_i      (tdr_select),
    .capture_dr_i      (capture_dr),
    .shift_dr_i        (shift_dr),
    .update_dr_i       (update_dr),
    .tap_reset_i       (tap_reset),
    .ijtag_tck_i       (ijtag_tck),
    .ijtag_reset_ni    (ijtag_reset_n),
    .ijtag_select_i    (ijtag_select),
    .ijtag_capture_en_i(ijtag_capture_en),
    .ijtag_shift_en_i  (ijtag_shift_en),
    .ijtag_update_en_i (ijtag_update_en),
    .ijtag_si_i        (ijtag_si),
    .command_o         (scan_command),
    .count_o           (scan_count)
  );

  amb_invariant_check #(
    .CHAINS (CHAINS),
    .GROUPS (GROUPS),
    .SE_PIPE(SE_PIPE)
  ) invariant_check (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .psel_i            (apb_bus.psel),
    .penable_i         (apb_bus.penable),
    .pwrite_i          (apb_bus.pwrite),
    .paddr_i           (apb_bus.paddr),
    .pwdata_i          (apb_bus.pwdata),
    .pstrb_i           (apb_bus.pstrb),
    .pready_i          (apb_bus.pready),
    .pslverr_i         (apb_bus.pslverr),
    .scan_command_i    (scan_command),
    .scan_count_i      (scan_count),
    .scan_en_i         (scan_en),
    .se_i              (se),
    .chain_shift_en_i  (chain_shift_en),
    .capture_en_i      (capture_en),
    .sm_busy_i         (block_busy)
  );

  amb_result_hold_check result_hold (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .cycle_i           (cycle),
    .run_i             (run_busy && rst_n),
    .isolate_i         (isolate),
    .psel_i            (apb_bus.psel),
    .penable_i         (apb_bus.penable),
    .pwrite_i          (apb_bus.pwrite),
    .paddr_i           (apb_bus.paddr),
    .pwdata_i          (apb_bus.pwdata),
    .pstrb_i           (apb_bus.pstrb),
    .pready_i          (apb_bus.pready),
    .scan_command_i    (scan_command),
    .scan_count_i      (scan_count),
    .sm_busy_i         (sm_busy),
    .sm_done_i         (sm_done),
    .sm_pass_i         (sm_pass),
    .sm_fail_i         (sm_fail),
    .sm_error_i        (sm_error),
    .sm_fail_interval_i(sm_fail_interval),
    .sm_source_i       (sm_source)
  );

  // ==========================================================================
  // Store reads and parity endings
  // ==========================================================================

  logic [1:0][1:0]       sram_read;
  logic [1:0][1:0]       sram_access;
  logic [1:0][1:0][15:0] sram_index;
  logic [1:0][1:0]       grant_read;
  logic [1:0][1:0]       grant_access;
  logic [1:0][1:0][15:0] grant_index;
  logic [READERS-1:0]    store_err_valid;
  logic                  config_err;
  logic                  parity_stop;

  amb_parity_probes probes (
    .sram_read_o   (sram_read),
    .sram_access_o (sram_access),
    .sram_index_o  (sram_index),
    .grant_read_o  (grant_read),
    .grant_access_o(grant_access),
    .grant_index_o (grant_index),
    .store_err_o   (store_err_valid),
    .config_err_o  (config_err),
    .parity_stop_o (parity_stop)
  );

  amb_store_read_check store_reads (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cycle_i      (cycle),
    .session_i    (sm_busy),
    .run_i        (run_busy && rst_n),
    .psel_i       (apb_bus.psel),
    .penable_i    (apb_bus.penable),
    .pwrite_i     (apb_bus.pwrite),
    .paddr_i      (apb_bus.paddr),
    .pwdata_i     (apb_bus.pwdata),
    .pstrb_i      (apb_bus.pstrb),
    .pready_i     (apb_bus.pready),
    .pslverr_i    (apb_bus.pslverr),
    .sm_start_i   (sm_start),
    .sm_abort_i   (sm_abort),
    .store_err_i  (store_err_valid),
    .config_err_i (config_err),
    .parity_stop_i(parity_stop),
    .read_i       (grant_read),
    .access_i     (grant_access),
    .index_i      (grant_index)
  );

  // A parity ending cuts a signature unload and the slices in flight, as an
  // abort does
  always @(negedge clk) begin
    if (parity_end.ending && parity_end.acted && sig_stop < 0) begin
      sig_stop        = parity_end.detected;
      chan_quiet_from = parity_end.detected + 1;
    end
  end

  amb_parity_end_check #(
    .CHAINS (CHAINS),
    .GROUPS (GROUPS),
    .TP_CTRL(TP_CTRL),
    .TP_OBS (TP_OBS)
  ) parity_end (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cycle_i         (cycle),
    .busy_i          (block_busy),
    .run_i           (run_busy),
    .probes_i        (probes.available),
    .store_err_i     (store_err_valid),
    .config_err_i    (config_err),
    .parity_stop_i   (parity_stop),
    .scan_en_i       (scan_en),
    .chain_shift_en_i(chain_shift_en),
    .capture_en_i    (capture_en),
    .tp_ctrl_en_i    (tp_ctrl_en),
    .tp_obs_en_i     (tp_obs_en),
    .chan_in_req_i   (chan_in_req),
    .chan_out_valid_i(chan_out_valid),
    .pwr_grant_i     (pwr_grant),
    .quiesce_ack_i   (quiesce_ack),
    .tile_reset_req_i(tile_reset_req),
    .tile_reset_ack_i(tile_reset_ack),
    .sm_done_i       (sm_done),
    .sm_pass_i       (sm_pass),
    .sm_error_i      (sm_error)
  );

endmodule
