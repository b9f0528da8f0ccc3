// ============================================================================
// amb_tb_coverage.sv : functional coverage of the top level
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
