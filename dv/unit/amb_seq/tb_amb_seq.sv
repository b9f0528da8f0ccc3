// ============================================================================
// tb_amb_seq.sv : session sequencer unit testbench
// ============================================================================

module tb_amb_seq
  import amb_pkg::*;
#(
    parameter int unsigned CHAINS      = 256,
    parameter int unsigned MAX_LEN     = 512,
    parameter int unsigned PRPG_W      = 64,
    parameter int unsigned MISR_W      = 64,
    parameter int unsigned GROUPS      = 8,
    parameter int unsigned CHANNELS    = 8,
    parameter int unsigned SEEDS       = 64,
    parameter int unsigned INTERVALS   = 64,
    parameter int unsigned STORE_WORDS = 512,
    parameter int unsigned SE_PIPE     = 2,
    parameter int unsigned PHASES      = 4,
    parameter int unsigned PWR_LIMIT   = 255,
    parameter int unsigned SESSIONS    = 400
);

  // ==========================================================================
  // Scenario kinds
  // ==========================================================================

  typedef enum int {
    K_PASS,
    K_CONFIG,
    K_PWR_TO,
    K_QUIESCE_TO,
    K_HS_BUSY,
    K_ABORT,
    K_START_ABORT,
    K_WD_PRE,
    K_WD_LOOP,
    K_GRANT_PAUSE,
    K_GRANT_TO,
    K_RESET_TO,
    K_RST,
    K_PARITY,
    K_KINDS
  } kind_e;

  // Where an abort command landed
  typedef enum int {
    AB_IDLE,
    AB_PRE,
    AB_LOOP,
    AB_STEPS,
    AB_POST,
    AB_KINDS
  } abort_phase_e;

  // Where a parity report landed
  typedef enum int {
    PA_IGNORED,
    PA_CHECK,
    PA_PRE,
    PA_LOOP,
    PA_DRAIN,
    PA_KINDS
  } parity_phase_e;

  typedef struct {
    err_code_e code;
    int        detail;
  } err_exp_t;

  // Capture modes
  localparam int MODE_SA = 0;
  localparam int MODE_LOC = 1;
  localparam int MODE_LOS = 2;
  localparam int MODES = 3;

  localparam int HS_PWR = 0;
  localparam int HS_QUIESCE = 1;
  localparam int HS_RESET = 2;
  localparam int NEVER = -1;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  int   cyc = 0;
  int   errors = 0;
  bit   verbose = 1'b0;
  int   trace_from = 0;
  int   trace_to = -1;

  always #5 clk = ~clk;

  cfg_t                         cfg_i;
  cmd_t                         cmd_i;
  logic                         pwr_req_o;
  logic                         pwr_grant_i;
  logic                         quiesce_req_o;
  logic                         quiesce_ack_i;
  logic                         tile_reset_req_o;
  logic                         tile_reset_ack_i;
  logic                         isolate_o;
  logic                         test_mode_o;
  logic                         test_mode_next_o;
  logic                         busy_o;
  logic                         shadow_load_o;
  load_ctl_t                    load_ctl_o;
  tick_t                        tick_o;
  logic                         abort_o;
  logic                         scan_on_o;
  logic                         loop_run_o;
  logic                         occ_start_o;
  logic                         occ_done_i;
  logic                         prpg_ready_i;
  logic                         xmask_ready_i;
  logic                         word_ready_i;
  logic         [          3:0] word_count_i;
  logic                         sig_room_i;
  logic                         misr_idle_i;
  sig_report_t                  sig_report_i;
  logic                         start_accepted_o;
  source_e                      start_source_o;
  logic                         refused_o;
  logic                         refused_sm_o;
  err_report_t                  err_report_o;
  result_post_t                 result_post_o;
  logic                         stall_o;
  logic                         halted_o;
  logic                         paused_o;
  seq_state_e                   state_o;
  logic         [PATTERN_W-1:0] pattern_o;
  logic         [  INDEX_W-1:0] interval_o;
  replay_sig_t                  replay_sig_i;
  parity_err_t  [  READERS-1:0] store_err_i;
  logic                         shadow_timing_fail_i;
  logic         [          7:0] shadow_timing_index_i;
  reg_parity_t                  shadow_parity_i;
  logic                         parity_stop_o;
  logic                         bisect_run_o;
  bisect_result_t               bisect_result_o;
  logic                         bisect_post_o;

  amb_seq #(
      .CHAINS     (CHAINS),
      .MAX_LEN    (MAX_LEN),
      .PRPG_W     (PRPG_W),
      .MISR_W     (MISR_W),
      .GROUPS     (GROUPS),
      .CHANNELS   (CHANNELS),
      .SEEDS      (SEEDS),
      .INTERVALS  (INTERVALS),
      .STORE_WORDS(STORE_WORDS),
      .SE_PIPE    (SE_PIPE),
      .PHASES     (PHASES),
      .PWR_LIMIT  (PWR_LIMIT)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .cmd_i           (cmd_i),
      .program_parity_i('0),
      .pwr_req_o       (pwr_req_o),
      .pwr_grant_i     (pwr_grant_i),
      .quiesce_req_o   (quiesce_req_o),
      .quiesce_ack_i   (quiesce_ack_i),
      .tile_reset_req_o(tile_reset_req_o),
      .tile_reset_ack_i(tile_reset_ack_i),
      .isolate_o       (isolate_o),
      .test_mode_o     (test_mode_o),
      .test_mode_next_o(test_mode_next_o),
      .busy_o          (busy_o),
      .shadow_load_o   (shadow_load_o),
      .load_ctl_o      (load_ctl_o),
      .tick_o          (tick_o),
      .abort_o         (abort_o),
      .scan_on_o       (scan_on_o),
      .loop_run_o      (loop_run_o),
      .occ_start_o     (occ_start_o),
      .occ_done_i      (occ_done_i),
      .prpg_ready_i    (prpg_ready_i),
      .xmask_ready_i   (xmask_ready_i),
      .word_ready_i    (word_ready_i),
      .word_count_i    (word_count_i),
      .sig_room_i      (sig_room_i),
      .misr_idle_i     (misr_idle_i),
      .sig_report_i    (sig_report_i),
      .replay_sig_i    (replay_sig_i),
      .store_err_i          (store_err_i),
      .shadow_timing_fail_i (shadow_timing_fail_i),
      .shadow_timing_index_i(shadow_timing_index_i),
      .shadow_parity_i      (shadow_parity_i),
      .parity_stop_o        (parity_stop_o),
      .start_accepted_o(start_accepted_o),
      .start_source_o  (start_source_o),
      .refused_o       (refused_o),
      .refused_sm_o    (refused_sm_o),
      .err_report_o    (err_report_o),
      .result_post_o   (result_post_o),
      .stall_o         (stall_o),
      .halted_o        (halted_o),
      .paused_o        (paused_o),
      .state_o         (state_o),
      .pattern_o       (pattern_o),
      .interval_o      (interval_o),
      .bisect_run_o    (bisect_run_o),
      .bisect_result_o (bisect_result_o),
      .bisect_post_o   (bisect_post_o)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================

  `include "amb_unit_rand.svh"

  function automatic int imin(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int imax(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic source_e rand_source();
    case (rnd_between(
        0, 2
    ))
      0:       return SRC_SM;
      1:       return SRC_APB;
      default: return SRC_TDR;
    endcase
  endfunction

  function automatic int source_rank(source_e src);
    case (src)
      SRC_SM:  return 0;
      SRC_APB: return 1;
      SRC_TDR: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cyc, msg);
    if (errors >= 20) begin
      $display("FAIL amb_seq (too many errors)");
      $fflush();
      $fatal(1);
    end
  endfunction

  // ==========================================================================
  // Configuration reference
  // ==========================================================================

  localparam int SW = (PRPG_W + 63) / 64;
  localparam int MW = (MISR_W + 63) / 64;
  localparam int CW = (CHAINS + 63) / 64;
  localparam int CHAN_MAX = (CHANNELS < PRPG_W - 16) ? CHANNELS : PRPG_W - 16;

  // First failing check of the configuration table, or -1
  function automatic int cfg_first_fail(cfg_t c);
    int present = (1 << GROUPS) - 1;
    if (int'(c.length) < 16 || int'(c.length) > MAX_LEN) return 0;
    if (int'(c.hold) > CHAINS / 2) return 1;
    if (c.hold != 0 && (int'(c.stride) < 1 || int'(c.stride) > CHAINS - 1)) return 2;
    for (int g = 0; g < GROUPS; g++) begin
      if (int'(c.k[g]) > 4) return 3;
    end
    if (int'(c.interval_length) < 1) return 4;
    if (int'(c.intervals) < 1 || int'(c.intervals) > INTERVALS) return 5;
    if (int'(c.seed_count) < 1 || int'(c.seed_count) > SEEDS) return 6;
    if (int'(c.seed_base) + int'(c.seed_count) * SW > STORE_WORDS) return 7;
    if (int'(c.gold_base) + int'(c.intervals) * MW > STORE_WORDS) return 8;
    if (c.dump_enable && int'(c.dump_base) + int'(c.intervals) * MW > STORE_WORDS) return 9;
    if (c.static_mask_enable && int'(c.smask_base) + CW > STORE_WORDS) return 10;
    if (c.pattern_mask_enable && int'(c.pmask_base) + int'(c.pmask_count) * (CW + 1) > STORE_WORDS)
      return 11;
    if (int'(c.settle) < 1) return 12;
    if ((int'(c.group_enable) & present) == 0) return 13;
    if (!c.poly[PRPG_W-1]) return 14;
    if (c.topup && (int'(c.channels) < 1 || int'(c.channels) > CHAN_MAX)) return 15;
    if (c.topup && c.stream_from_store &&
        (int'(c.stream_words) < 1 || int'(c.stream_base) + int'(c.stream_words) > STORE_WORDS))
      return 16;
    if (c.topup && c.stream_from_store && c.dump_enable && stream_meets_dump(c)) return 17;
    if (c.double_pulse && c.launch_on_shift) return 18;
    if (c.launch_on_shift && SE_PIPE < 1) return 19;
    if (c.launch_on_shift && int'(c.settle) > int'(SE_PIPE)) return 20;
    if (c.launch_on_shift && c.stagger) return 21;
    if (tp_table_bad(c)) return 22;
    if (!(int'(c.pwr_units) inside {[1:PWR_LIMIT]})) return 23;
    return -1;
  endfunction

  function automatic bit tp_table_bad(cfg_t c);
    int phases = int'(c.tp.phases);
    int total = int'(c.interval_length) * int'(c.intervals);
    if (phases < 1 || phases > PHASES || c.tp.start[0] != 0) return 1'b1;
    for (int j = 1; j < phases; j++) begin
      if (c.tp.start[j-1] >= c.tp.start[j] || int'(c.tp.start[j]) >= total) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Ascending starts from pattern 0, all below P
  function automatic void rand_tp_table(ref cfg_t c);
    int total = int'(c.interval_length) * int'(c.intervals);
    int phases = rnd_between(1, imin(PHASES, total));
    c.tp = '0;
    c.tp.phases = TP_PHASE_W'(phases);
    for (int j = 1; j < phases; j++) begin
      c.tp.start[j] = PATTERN_W'(rnd_between(int'(c.tp.start[j-1]) + 1, total - phases + j));
    end
    for (int j = 0; j < MAX_PHASES; j++) begin
      c.tp.ctrl[j] = {rnd64()};
      c.tp.obs[j]  = {rnd64()};
    end
  endfunction

  function automatic bit stream_meets_dump(cfg_t c);
    int dump_end = int'(c.dump_base) + int'(c.intervals) * MW;
    int stream_end = int'(c.stream_base) + int'(c.stream_words);
    return int'(c.stream_base) < dump_end && int'(c.dump_base) < stream_end;
  endfunction

  function automatic cfg_t rand_cfg(bit long_session);
    cfg_t c = '0;
    int   present = (1 << GROUPS) - 1;
    int   max_n = imin(INTERVALS, 5);
    c.topup        = chance(20);
    c.divider      = 2'(rnd_between(0, 3));
    c.double_pulse = chance(50);
    c.stagger      = chance(50);
    c.launch_on_shift = SE_PIPE >= 1 && chance(35);
    do begin
      c.group_enable = MAX_GROUPS'(rnd64());
    end while ((int'(c.group_enable) & present) == 0);
    c.static_mask_enable = chance(30);
    c.pattern_mask_enable = chance(30);
    c.dump_enable = chance(50);
    c.length = LEN_W'(chance(85) ? rnd_between(16, imin(MAX_LEN, 40)) : rnd_between(16, imin(MAX_LEN, 160)));
    c.settle = 4'(rnd_between(1, 15));
    if (c.launch_on_shift) begin
      c.double_pulse = 1'b0;
      c.stagger      = 1'b0;
      c.settle       = 4'(rnd_between(1, SE_PIPE));
    end
    c.dead = 4'(rnd_between(0, 15));
    c.gap = 4'(rnd_between(0, 15));
    for (int g = 0; g < MAX_GROUPS; g++) begin
      c.k[g] = (g < GROUPS) ? K_W'(rnd_between(0, 4)) : K_W'(rnd_between(0, 7));
    end
    if (chance(50)) begin
      c.hold   = CHAIN_W'(rnd_between(1, CHAINS / 2));
      c.stride = CHAIN_W'(rnd_between(1, CHAINS - 1));
    end else begin
      c.hold   = '0;
      c.stride = CHAIN_W'(rnd_between(0, 2047));
    end
    c.interval_length = 16'(rnd_between(1, 4));
    c.intervals       = COUNT_W'(rnd_between(1, max_n));
    if (long_session) begin
      c.length          = LEN_W'(imin(MAX_LEN, 64));
      c.divider         = 2'd3;
      c.interval_length = 16'(2);
      c.intervals       = COUNT_W'(imin(INTERVALS, 4));
      if (INTERVALS == 1) c.interval_length = 16'(8);
    end
    c.reseed_period     = 16'(rnd_between(0, 5));
    c.seed_count        = COUNT_W'(rnd_between(1, imin(SEEDS, 5)));
    c.channels          = CHANNEL_W'(rnd_between(1, CHAN_MAX));
    c.stream_from_store = chance(50);
    c.sig_unload        = chance(50);
    c.stream_words      = STORE_AW'(rnd_between(1, 16));
    c.stream_base       = STORE_AW'(rnd_between(0, STORE_WORDS - 16));
    c.pwr_timeout       = chance(20) ? '0 : TIMEOUT_W'(rnd_between(64, 256));
    c.quiesce_timeout   = chance(20) ? '0 : TIMEOUT_W'(rnd_between(64, 256));
    c.reset_timeout     = chance(20) ? '0 : TIMEOUT_W'(rnd_between(64, 256));
    c.watchdog          = '0;
    c.seed_base         = STORE_AW'(rnd_between(0, STORE_WORDS - int'(c.seed_count) * SW));
    c.gold_base         = STORE_AW'(rnd_between(0, STORE_WORDS - int'(c.intervals) * MW));
    c.dump_base         = STORE_AW'(rnd_between(0, STORE_WORDS - int'(c.intervals) * MW));
    c.smask_base        = STORE_AW'(rnd_between(0, STORE_WORDS - CW));
    c.pmask_count       = STORE_AW'(rnd_between(0, 8));
    c.pmask_base        = STORE_AW'(rnd_between(0, STORE_WORDS - int'(c.pmask_count) * (CW + 1)));
    c.poly              = '0;
    for (int i = 0; i < PRPG_W; i++) c.poly[i] = 1'(rnd64());
    c.poly[PRPG_W-1] = 1'b1;

    // Keep the stream region clear of the dump region
    for (int tries = 0; tries < 20 && stream_meets_dump(c); tries++) begin
      c.stream_base = STORE_AW'(rnd_between(0, STORE_WORDS - int'(c.stream_words)));
    end
    if (stream_meets_dump(c)) c.dump_enable = 1'b0;
    rand_tp_table(c);
    c.pwr_units = PWR_UNITS_W'(rnd_between(1, PWR_LIMIT));
    return c;
  endfunction

  // Base that puts a region of this size past the end of the store. The
  // field is 12 bits, so a one-word region cannot overflow a 4,096-word store.
  function automatic logic [STORE_AW-1:0] past_end(int size, int beyond);
    return STORE_AW'(imin(STORE_WORDS - size + beyond, (1 << STORE_AW) - 1));
  endfunction

  // Break one check of a valid configuration
  function automatic void break_check(ref cfg_t c, input int check);
    case (check)
      0:  c.length = (MAX_LEN < 8191 && chance(50)) ? LEN_W'(MAX_LEN + 1) : LEN_W'(rnd_between(0, 15));
      1:  c.hold = CHAIN_W'(rnd_between(CHAINS / 2 + 1, imin(2047, CHAINS + 5)));
      2: begin
        if (c.hold == 0) c.hold = CHAIN_W'(1);
        c.stride = chance(50) ? '0 : CHAIN_W'(rnd_between(CHAINS, imin(2047, CHAINS + 10)));
      end
      3:  c.k[rnd_between(0, GROUPS-1)] = K_W'(rnd_between(5, 7));
      4:  c.interval_length = '0;
      5:  c.intervals = (INTERVALS < 511 && chance(50)) ? COUNT_W'(INTERVALS + 1) : '0;
      6:  c.seed_count = (SEEDS < 511 && chance(50)) ? COUNT_W'(SEEDS + 1) : '0;
      7:  c.seed_base = past_end(int'(c.seed_count) * SW, 1);
      8:  c.gold_base = past_end(int'(c.intervals) * MW, 1);
      9: begin
        c.dump_enable = 1'b1;
        c.dump_base   = past_end(int'(c.intervals) * MW, rnd_between(1, 3));
      end
      10: begin
        c.static_mask_enable = 1'b1;
        c.smask_base         = past_end(CW, 1);
      end
      11: begin
        c.pattern_mask_enable = 1'b1;
        c.pmask_count         = STORE_AW'(rnd_between(1, 4));
        c.pmask_base          = past_end(int'(c.pmask_count) * (CW + 1), 1);
      end
      12: c.settle = '0;
      13: c.group_enable = (GROUPS < MAX_GROUPS) ? ~MAX_GROUPS'((1 << GROUPS) - 1) : '0;
      14: c.poly[PRPG_W-1] = 1'b0;
      15: begin
        c.topup    = 1'b1;
        c.channels = chance(50) ? '0 : CHANNEL_W'(rnd_between(CHAN_MAX + 1, 31));
      end
      18: begin
        c.double_pulse    = 1'b1;
        c.launch_on_shift = 1'b1;
      end
      19: c.launch_on_shift = 1'b1;
      20: begin
        c.launch_on_shift = 1'b1;
        c.settle          = 4'(rnd_between(imin(SE_PIPE + 1, 15), 15));
      end
      21: begin
        c.launch_on_shift = 1'b1;
        c.stagger         = 1'b1;
      end
      22: begin
        int total = int'(c.interval_length) * int'(c.intervals);
        case (rnd_between(0, 4))
          0: c.tp.phases = '0;
          1: c.tp.phases = TP_PHASE_W'(rnd_between(PHASES + 1, 15));
          2: c.tp.start[0] = PATTERN_W'(rnd_between(1, 1000));
          3: begin
            // Two phases or more, one start not above the one before
            int j = rnd_between(1, PHASES - 1);
            if (PHASES < 2) begin
              c.tp.phases = '0;
            end else begin
              c.tp.phases   = TP_PHASE_W'(rnd_between(j + 1, PHASES));
              c.tp.start[0] = '0;
              c.tp.start[j] = c.tp.start[j-1];
            end
          end
          default: begin
            if (PHASES < 2) begin
              c.tp.phases = TP_PHASE_W'(PHASES + 1);
            end else begin
              c.tp.phases   = TP_PHASE_W'(PHASES);
              c.tp.start[0] = '0;
              for (int j = 1; j < PHASES; j++) c.tp.start[j] = PATTERN_W'(total + j - 1);
            end
          end
        endcase
      end
      23: begin
        if (PWR_LIMIT < 255 && chance(50)) begin
          c.pwr_units = PWR_UNITS_W'(rnd_between(PWR_LIMIT + 1, 255));
        end else begin
          c.pwr_units = '0;
        end
      end
      16: begin
        c.topup             = 1'b1;
        c.stream_from_store = 1'b1;
        if (chance(50)) begin
          c.stream_words = '0;
        end else begin
          c.stream_words = STORE_AW'(rnd_between(2, 16));
          c.stream_base  = past_end(int'(c.stream_words), 1);
        end
      end
      default: begin
        // Stream region overlapping a dump region, both inside the store. A
        // region already broken for check 9 or 16 is left as it is.
        int dump_words = int'(c.intervals) * MW;
        int words;
        bit dump_bad = c.dump_enable && int'(c.dump_base) + dump_words > STORE_WORDS;
        bit stream_bad = c.topup && c.stream_from_store &&
                         (int'(c.stream_words) < 1 ||
                          int'(c.stream_base) + int'(c.stream_words) > STORE_WORDS);
        c.topup             = 1'b1;
        c.stream_from_store = 1'b1;
        c.dump_enable       = 1'b1;
        if (dump_bad || stream_bad) return;
        c.dump_base = STORE_AW'(rnd_between(0, STORE_WORDS - dump_words));
        words = rnd_between(1, 16);
        c.stream_words = STORE_AW'(words);
        c.stream_base = STORE_AW'(rnd_between(
            imax(
                0, int'(c.dump_base) - words + 1
            ),
            imin(
                STORE_WORDS - words, int'(c.dump_base) + dump_words - 1)
        ));
      end
    endcase
  endfunction

  // ==========================================================================
  // Pattern loop reference
  // ==========================================================================

  cfg_t s_cfg;

  // Bisection run of one replay, which ends at load E
  bit                    s_run;
  int                    s_run_end;
  bit                    s_run_fail;
  int                    s_verdict_at;
  logic [MAX_MISR_W-1:0] s_run_sig;
  int                    cov_replay_end [4];

  function automatic int n_patterns();
    return int'(s_cfg.interval_length) * int'(s_cfg.intervals);
  endfunction

  // Load that ends the session, or load E of the replay of a run
  function automatic int end_load();
    return s_run ? s_run_end : n_patterns();
  endfunction

  function automatic int div_cycles();
    return 1 << s_cfg.divider;
  endfunction

  `include "amb_unit_span.svh"

  function automatic int warmup_ticks();
    return (visible_span() + int'(s_cfg.channels) - 1) / int'(s_cfg.channels);
  endfunction

  function automatic int pulse_span();
    int n = 0;
    int pulses = s_cfg.double_pulse ? 2 : 1;
    for (int g = 0; g < GROUPS; g++) begin
      if (s_cfg.group_enable[g]) n++;
    end
    if (!s_cfg.stagger) return pulses;
    return n * pulses + (n - 1) * int'(s_cfg.gap);
  endfunction

  function automatic int capture_mode();
    if (s_cfg.launch_on_shift) return MODE_LOS;
    return s_cfg.double_pulse ? MODE_LOC : MODE_SA;
  endfunction

  // Capture window from the fall of se to the end of the settle after its
  // rise (interface specification 4.3)
  function automatic int capture_cycles();
    if (s_cfg.launch_on_shift) return 1 + int'(s_cfg.dead) + int'(s_cfg.settle);
    return 2 * int'(s_cfg.settle) + int'(s_cfg.dead) + pulse_span();
  endfunction

  // Cycles from the first tick of a load of n ticks to the fall of se
  function automatic int load_span(int n, bit final_unload);
    if (s_cfg.launch_on_shift && !final_unload) return (n - 1) * div_cycles() + 1;
    return n * div_cycles();
  endfunction

  // Committed ticks of a load (interface specification 4.2)
  function automatic int committed_ticks(bit final_unload);
    if (s_cfg.launch_on_shift && !final_unload) return (int'(SE_PIPE) - 1) / div_cycles() + 1;
    return int'(SE_PIPE) / div_cycles();
  endfunction

  // Cycles from the last tick on tick_o to occ_start_o or to the fall of
  // scan_on_o, negative when they come first
  function automatic int close_lead(bit final_unload);
    return ((s_cfg.launch_on_shift && !final_unload) ? 1 : div_cycles()) - int'(SE_PIPE);
  endfunction

  function automatic bit reseed_at(int q);
    int r = int'(s_cfg.reseed_period);
    return !s_cfg.topup && r != 0 && q > 0 && q < n_patterns() && (q % r) == 0;
  endfunction

  function automatic int seed_of(int q);
    int r = int'(s_cfg.reseed_period);
    if (r == 0) return 0;
    return (q / r) % int'(s_cfg.seed_count);
  endfunction

  function automatic bit split_at(int p);
    return s_cfg.hold != 0 && !s_cfg.topup && (p == 0 || p == n_patterns());
  endfunction

  function automatic int load_ticks(int p);
    int warm = (s_cfg.topup && p < n_patterns()) ? warmup_ticks() : 0;
    return warm + int'(s_cfg.length) * (split_at(p) ? 2 : 1);
  endfunction

  function automatic void check_fields(load_ctl_t f, int p);
    int ilen = int'(s_cfg.interval_length);
    int big_p = n_patterns();
    if (!f.load_start || f.session_start) fail("load_start pulse malformed");
    if (int'(f.pattern) != p) fail($sformatf("pattern %0d, expected %0d", f.pattern, p));
    if (f.first_load != (p == 0)) fail($sformatf("first_load wrong at load %0d", p));
    if (f.final_unload != (p == big_p)) fail($sformatf("final_unload wrong at load %0d", p));
    if (f.reseed != reseed_at(p)) fail($sformatf("reseed %0b at load %0d", f.reseed, p));
    if (f.reseed && int'(f.seed_index) != seed_of(p)) begin
      fail($sformatf("seed_index %0d at load %0d, expected %0d", f.seed_index, p, seed_of(p)));
    end
    if (f.interval_end != (!s_run && p > 0 && p % ilen == 0)) begin
      fail($sformatf("interval_end %0b at load %0d", f.interval_end, p));
    end
    if (f.replay != s_run || f.replay_last != (s_run && p == s_run_end)) begin
      fail($sformatf("replay %0b, replay_last %0b at load %0d", f.replay, f.replay_last, p));
    end
    if (int'(f.interval) != ((p == 0) ? 0 : (p - 1) / ilen)) begin
      fail($sformatf("interval %0d at load %0d", f.interval, p));
    end
    if (f.next_reseed != reseed_at(p + 1)) begin
      fail($sformatf("next_reseed %0b at load %0d", f.next_reseed, p));
    end
    if (f.next_reseed && int'(f.next_seed_index) != seed_of(p + 1)) begin
      fail($sformatf("next_seed_index %0d at load %0d", f.next_seed_index, p));
    end
    if (f.split != split_at(p)) fail($sformatf("split %0b at load %0d", f.split, p));
  endfunction

  // ==========================================================================
  // Stimulus requests, set at the falling edge
  // ==========================================================================

  bit      rq_start;
  source_e rq_start_src;
  bit      rq_injected;
  bit      rq_abort;

  // Parity reports to present, a store pulse and shadow levels
  parity_err_t [READERS-1:0] rq_store;
  bit                        rq_timing;
  logic        [        7:0] rq_timing_index;
  reg_parity_t               rq_shadow;
  source_e rq_abort_src;
  bit      rq_clear;
  bit      rq_bisect;
  source_e rq_bisect_src;
  cfg_t    prog;

  function automatic void request_start(source_e src, bit injected);
    if (!rq_start || source_rank(src) < source_rank(rq_start_src)) rq_start_src = src;
    rq_start    = 1'b1;
    rq_injected = rq_injected || injected;
  endfunction

  function automatic void request_abort(source_e src);
    rq_abort     = 1'b1;
    rq_abort_src = src;
  endfunction

  // ==========================================================================
  // Knobs of the behavioural responders
  // ==========================================================================

  int       rise_min           [       3];
  int       rise_max           [       3];
  int       fall_min           [       3];
  int       fall_max           [       3];
  bit       withhold           [       3];
  int       refuse_percent;
  int       ready_max;
  int       ready_long_percent;
  int       misr_fail_percent;
  int       misr_late_max;
  int       withdraw_tick;
  int       withdraw_cycle;
  int       withdraw_len;
  int       late_offset;
  int       ready_percent;
  int       room_percent;

  // ==========================================================================
  // Session model
  // ==========================================================================

  bit       s_active;
  bit       s_posted;
  bit       s_done;
  bit       s_killed;
  int       s_accept;
  source_e  s_source;
  err_exp_t s_errs             [       $];
  err_exp_t nx_errs            [       $];
  bit       s_early;
  bit       s_aborting;
  bit       s_abort_timed;
  int       s_abort_req;
  bit       s_iso_seen;
  bit       s_tm_seen;
  bit       s_tm_fell;
  bit       s_pre_end;
  bit       s_tile_req_seen;
  bit       s_pwr_acked_seen;
  bit       s_halted_seen;
  int       s_reports;
  bit       s_fail;
  int       s_pwr_rise;
  int       s_quiesce_rise;
  int       s_tile_rise;
  int       s_pause_rise;
  int       s_clear_cyc;
  int       s_ticks;
  int       s_last_report;
  int       s_stalls;
  int       s_kind;
  source_e  refusals           [       $];
  int       exp_accept_at;
  int       exp_refuse_at;
  bit       exp_refuse_sm;
  int       abort_rise_check;

  // Loop model
  int       lp_next_load;
  bit       lp_issue_wait;
  int       lp_issue_from;
  int       lp_issue_exp;
  int       lp_issued;
  int       lp_load;
  int       lp_shifted;
  int       lp_idx;
  int       lp_n;
  int       lp_warm;
  bit       lp_split;
  int       lp_first;
  int       lp_prev_first;
  int       lp_prev_n;
  bit       lp_tick_wait;
  int       lp_tick_from;
  int       lp_tick_exp;
  int       lp_occ_exp;
  int       lp_scan_off_exp;
  int       lp_final_end;
  int       lp_commit;
  bit       lp_final_done;
  int       lp_stalls_exp;
  int       lp_pause_exp;
  bit       lp_scan_on_seen;
  int       lp_next_at;
  int       lp_held;
  int       lp_prev_held;
  bit       ready_last;
  int       count_last;
  bit       room_last;

  // Coverage of the checks that ran
  int       cov_kind           [ K_KINDS];
  int       cov_abort          [AB_KINDS];
  int       cov_refused        [1<<SOURCE_W];
  int       cov_overhead       [   MODES] [4];
  int       cov_split;
  int       cov_warm;
  int       cov_reseed_last;
  int       cov_pause;
  int       cov_stall;
  int       cov_hold_word;
  int       cov_hold_room;
  int       cov_hold_first;
  int       cov_commit_word;
  int       cov_commit_room;
  int       cov_halt_variant   [       3];
  int       cov_timed_abort;
  int       cov_result         [       4];
  int       cov_config         [      24];
  int       cov_hs_waited;
  int       cov_abort_drain;
  int       cov_collide;
  int       cov_late_withdraw;
  int       cov_late_regrant;
  int       cov_stop_closing   [       2] [4];
  int       config_turn;
  int       config_alone;
  int       abort_turn;
  int       halt_turn;
  int       last_refuse_cmd;

  // Parity ending
  bit            pa_seen;
  parity_phase_e pa_phase;
  int            pa_log_at;
  bit            pa_acted;
  int            cov_parity         [PA_KINDS];
  int            cov_parity_capture;
  int            parity_turn;

  function automatic void loop_clear();
    lp_next_load    = 0;
    lp_issue_wait   = 1'b0;
    lp_issue_from   = NEVER;
    lp_issue_exp    = NEVER;
    lp_issued       = NEVER;
    lp_load         = NEVER;
    lp_idx          = 0;
    lp_n            = 0;
    lp_tick_wait    = 1'b0;
    lp_tick_from    = NEVER;
    lp_tick_exp     = NEVER;
    lp_next_at      = NEVER;
    lp_held         = 0;
    lp_occ_exp      = NEVER;
    lp_scan_off_exp = NEVER;
    lp_final_end    = NEVER;
    lp_commit       = 0;
    lp_pause_exp    = NEVER;
  endfunction

  function automatic void session_clear();
    s_active = 1'b0;
    s_posted = 1'b0;
    s_errs.delete();
    s_early          = 1'b0;
    s_aborting       = 1'b0;
    s_abort_timed    = 1'b0;
    s_iso_seen       = 1'b0;
    s_tm_seen        = 1'b0;
    s_tm_fell        = 1'b0;
    s_pre_end        = 1'b0;
    s_tile_req_seen  = 1'b0;
    s_pwr_acked_seen = 1'b0;
    s_halted_seen    = 1'b0;
    s_reports        = 0;
    s_fail           = 1'b0;
    s_ticks          = 0;
    s_last_report    = NEVER;
    s_stalls         = 0;
    s_pwr_rise       = NEVER;
    s_quiesce_rise   = NEVER;
    s_tile_rise      = NEVER;
    s_pause_rise     = NEVER;
    s_clear_cyc      = NEVER;
    lp_final_done    = 1'b0;
    lp_stalls_exp    = 0;
    lp_scan_on_seen  = 1'b0;
    lp_shifted       = NEVER;
    pa_seen          = 1'b0;
    pa_phase         = PA_IGNORED;
    pa_log_at        = NEVER;
    pa_acted         = 1'b0;
    s_run            = 1'b0;
    s_run_end        = NEVER;
    s_verdict_at     = NEVER;
    loop_clear();
  endfunction

  // ==========================================================================
  // Behavioural responders and models
  // ==========================================================================

  logic [2:0] hs_req;
  logic [2:0] ack_port;
  logic [2:0] ack_meta;
  logic [2:0] ack_dut;
  int         hs_count        [3];
  int         hs_rise_lat     [3];
  int         hs_fall_lat     [3];
  bit         hs_complete     [3];
  bit         hs_seen_high    [3];
  bit         withdrawn;
  int         withdrawn_until;

  assign hs_req           = {tile_reset_req_o, quiesce_req_o, pwr_req_o};
  assign pwr_grant_i      = ack_dut[HS_PWR];
  assign quiesce_ack_i    = ack_dut[HS_QUIESCE];
  assign tile_reset_ack_i = ack_dut[HS_RESET];

  // Capture window model
  int occ_due;

  // Channel word buffer model: the words buffered and one landing now, less
  // the word of the tick on tick_o, with the accounting of amb_decomp
  logic [3:0] buffer_words_q;
  logic       buffer_landing_q;

  assign word_count_i = buffer_words_q + 4'(buffer_landing_q) - 4'(tick_o.tick && cfg_i.topup);
  assign word_ready_i = word_count_i != '0;

  // Prefetch and signature queue models
  int prpg_until;
  int xmask_until;
  int room_until;

  // The prefetch for load 2 is held from the issue of load 1 until
  // LATE_READY cycles after the capture of load 1 ends, and the grant falls
  // late_offset cycles after that capture end, for LATE_GRANT cycles.
  // ack_port reaches pwr_grant_i three cycles after it is driven.
  localparam int LATE_READY = 8;
  localparam int LATE_GRANT = 3;
  localparam int GRANT_LAG = 3;
  bit prpg_late;
  bit prev_pwr_acked;

  // MISR model
  // A slice reaches the MISR a few cycles after its tick, so the MISR is
  // still idle in those cycles
  typedef struct {
    int arrive;
    int due;
    int interval;
    bit fail;
  } report_t;

  report_t                 misr_queue        [$];
  int                      misr_busy_until;

  // Previous-cycle samples
  logic                    prev_isolate;
  logic                    prev_test_mode;
  logic                    prev_test_mode_next;
  logic                    prev_scan_on;
  logic                    prev_abort;
  logic    [          2:0] prev_req;
  logic    [          2:0] prev_ack_dut;
  logic                    prev_paused;
  logic                    prev_halted;
  logic                    prev_busy;
  bit                      cmd_injected;
  bit                      first_after_reset;

  function automatic bit pwr_acked_now();
    return pwr_req_o && pwr_grant_i;
  endfunction

  // ==========================================================================
  // Error and result checks
  // ==========================================================================

  function automatic void check_window(string what, int at, int anchor, int lo, int hi);
    if (anchor == NEVER) begin
      fail($sformatf("%s without its start event", what));
    end else if (at - anchor < lo || at - anchor > hi) begin
      fail($sformatf("%s %0d cycles after its start, expected %0d to %0d", what, at - anchor, lo, hi
           ));
    end
  endfunction

  function automatic void take_error(err_report_t e);
    err_exp_t x;
    int unit_pwr = 16 * int'(s_cfg.pwr_timeout);
    if (e.code == ERR_START_REFUSED) begin
      if (refusals.size() == 0) begin
        fail("unexpected ERR_START_REFUSED");
      end else begin
        if (e.source != refusals[0]) begin
          fail($sformatf("refusal source %0d, expected %0d", e.source, refusals[0]));
        end
        void'(refusals.pop_front());
      end
      if (e.detail != 0) fail("refusal detail not zero");
      return;
    end
    if (!s_active) begin
      fail($sformatf("error %s outside a session", e.code.name()));
      return;
    end
    if (e.source != s_source) fail($sformatf("error source %0d", e.source));
    if (last_refuse_cmd == cyc - 1) cov_collide++;
    if (s_errs.size() == 0) begin
      fail($sformatf("unexpected error %s detail %0d", e.code.name(), e.detail));
      return;
    end
    x = s_errs.pop_front();
    if (e.code != x.code) begin
      fail($sformatf("error %s, expected %s", e.code.name(), x.code.name()));
      return;
    end
    s_early = 1'b1;
    case (e.code)
      ERR_CONFIG, ERR_ABORT, ERR_STORE_PARITY, ERR_CONFIG_PARITY: begin
        if (int'(e.detail) != x.detail) begin
          fail($sformatf("%s detail %0d, expected %0d", e.code.name(), e.detail, x.detail));
        end
      end
      // Load of the last shifting tick, or the load after it for the grant
      ERR_WATCHDOG: begin
        if (int'(e.detail) != (lp_shifted == NEVER ? 0 : lp_shifted % 65536)) begin
          fail($sformatf("%s detail %0d, last tick in load %0d", e.code.name(), e.detail,
                         lp_shifted));
        end
      end
      ERR_GRANT_TIMEOUT: begin
        if (int'(e.detail) != (lp_shifted == NEVER ? 0 : (lp_shifted + 1) % 65536)) begin
          fail($sformatf("%s detail %0d, last tick in load %0d", e.code.name(), e.detail,
                         lp_shifted));
        end
      end
      default: begin
        if (e.detail != 0) fail($sformatf("%s detail not zero", e.code.name()));
      end
    endcase
    case (e.code)
      ERR_PWR_TIMEOUT: begin
        check_window("power timeout", cyc, s_pwr_rise, unit_pwr - 1, unit_pwr + 3);
        s_pre_end = 1'b1;
      end
      ERR_QUIESCE_TIMEOUT: begin
        check_window("quiesce timeout", cyc, s_quiesce_rise, 16 * int'(s_cfg.quiesce_timeout) - 1,
                     16 * int'(s_cfg.quiesce_timeout) + 3);
        s_pre_end = 1'b1;
      end
      ERR_HANDSHAKE_BUSY: begin
        check_window("handshake busy", cyc, s_accept, unit_pwr + 2, unit_pwr + 14);
        s_pre_end = 1'b1;
      end
      ERR_GRANT_TIMEOUT: begin
        check_window("grant timeout", cyc, s_pause_rise, unit_pwr, unit_pwr + 4);
      end
      ERR_WATCHDOG: begin
        check_window("watchdog", cyc, s_accept, 1024 * int'(s_cfg.watchdog),
                     1024 * int'(s_cfg.watchdog) + 8);
        if (!isolate_o) s_pre_end = 1'b1;
      end
      ERR_RESET_TIMEOUT: begin
        if (s_clear_cyc == NEVER) begin
          check_window("reset timeout", cyc, s_tile_rise, 16 * int'(s_cfg.reset_timeout) - 1,
                       16 * int'(s_cfg.reset_timeout) + 4);
        end else begin
          check_window("reset timeout after clear", cyc, s_clear_cyc,
                       16 * int'(s_cfg.reset_timeout), 16 * int'(s_cfg.reset_timeout) + 6);
        end
        if (!halted_o) fail("reset timeout without halting");
      end
      ERR_CONFIG, ERR_ABORT: begin
        if (!isolate_o && !s_tm_seen) s_pre_end = 1'b1;
      end
      ERR_STORE_PARITY, ERR_CONFIG_PARITY: begin
        if (!isolate_o && !s_tm_seen) s_pre_end = 1'b1;
        if (pa_phase == PA_CHECK && s_pwr_rise != NEVER) fail("shadow failing at load raised pwr_req_o");
        if (pa_log_at != NEVER && cyc != pa_log_at) begin
          fail($sformatf("%s logged at %0d, expected %0d", e.code.name(), cyc, pa_log_at));
        end
        pa_log_at = NEVER;
      end
      default: ;
    endcase
  endfunction

  // Parity report of this cycle: the lowest reader of a store report wins
  // over every shadow mismatch, and among shadow mismatches the lowest index
  function automatic err_exp_t parity_expected(bit with_store);
    err_exp_t x;
    int       index = 256;
    x.code   = ERR_CONFIG_PARITY;
    x.detail = 0;
    for (int r = READERS - 1; r >= 0; r--) begin
      if (with_store && store_err_i[r].valid) begin
        x.code   = ERR_STORE_PARITY;
        x.detail = int'(store_err_i[r].detail);
      end
    end
    if (x.code == ERR_CONFIG_PARITY) begin
      if (shadow_timing_fail_i) index = int'(shadow_timing_index_i);
      if (shadow_parity_i.fail) index = imin(index, int'(shadow_parity_i.index));
      x.detail = index;
    end
    return x;
  endfunction

  // Classify the first cycle of a parity report. A report is acted on from
  // the end of the configuration check until the last interval compare,
  // and a shadow level seen during the check acts once the check passes.
  function automatic void take_parity(int reports_now);
    err_exp_t x;
    bit       store = store_err_i != '0;
    bit       level = shadow_timing_fail_i || shadow_parity_i.fail;
    if (!(store || level) || pa_seen) return;
    pa_seen = 1'b1;
    if (!s_active || s_posted || result_post_o.valid || s_aborting || s_tm_fell || halted_o) begin
      pa_phase = PA_IGNORED;
    end else if (lp_final_done && cyc >= lp_final_end) begin
      pa_phase = (reports_now == int'(s_cfg.intervals)) ? PA_IGNORED : PA_DRAIN;
    end else if (isolate_o) begin
      pa_phase = PA_LOOP;
    end else if (cyc <= s_accept + 5) begin
      pa_phase = level ? PA_CHECK : PA_IGNORED;
    end else begin
      pa_phase = PA_PRE;
    end
    cov_parity[pa_phase]++;
    if (pa_phase == PA_IGNORED) begin
      if (parity_stop_o && !pa_acted) fail("parity_stop_o for an ignored parity report");
      return;
    end

    x = parity_expected(pa_phase != PA_CHECK);
    s_errs.push_back(x);
    s_aborting = 1'b1;
    pa_acted   = 1'b1;
    if (pa_phase != PA_CHECK) begin
      pa_log_at = cyc + 1;
      if (!parity_stop_o) fail("parity_stop_o low in the acting cycle");
      s_abort_timed = 1'b1;
      s_abort_req   = cyc - 1;
    end
    if (pa_phase == PA_LOOP) begin
      if (!abort_o) fail("abort_o low in the acting cycle of a parity report");
      if (occ_due != NEVER) cov_parity_capture++;
      loop_clear();
    end
    if (pa_phase == PA_DRAIN && abort_o) fail("abort_o in the drain");
  endfunction

  function automatic void take_result(result_post_t r);
    result_e expected;
    if (s_run) begin
      fail("bisection run posted a session result");
      return;
    end
    if (!s_active || s_posted) begin
      fail("result posted outside a session or twice");
      return;
    end
    s_posted = 1'b1;
    if (s_errs.size() != 0) fail($sformatf("result posted before %s", s_errs[0].code.name()));
    if (s_fail) begin
      expected = RESULT_FAIL;
    end else if (s_early || s_reports != int'(s_cfg.intervals)) begin
      expected = RESULT_INCOMPLETE;
    end else begin
      expected = RESULT_PASS;
    end
    if (!s_early && !s_fail && s_reports != int'(s_cfg.intervals)) begin
      fail($sformatf("normal end with %0d of %0d intervals", s_reports, s_cfg.intervals));
    end
    if (r.result != expected) begin
      fail($sformatf("result %s, expected %s", r.result.name(), expected.name()));
    end
    if (r.early != s_early) fail($sformatf("early %0b, expected %0b", r.early, s_early));
    if (r.source != s_source) fail("result source wrong");
    if (!s_early && s_stalls != lp_stalls_exp) begin
      fail($sformatf("%0d stall pulses, expected %0d", s_stalls, lp_stalls_exp));
    end
    cov_result[r.result]++;
  endfunction

  // One replay: found with pattern kI + I - 1 when it failed, else not
  // reproduced
  function automatic void take_bisect(bisect_result_t r);
    bisect_cause_e expected = s_run_fail ? BISECT_FOUND : BISECT_NOT_REPRODUCED;
    int            pattern = s_run_fail ? s_run_end - 1 : 0;
    if (!s_run || s_posted) begin
      fail("bisection result posted outside a run or twice");
      return;
    end
    s_posted = 1'b1;
    if (s_errs.size() != 0) fail($sformatf("run posted before %s", s_errs[0].code.name()));
    if (r.busy || !r.done || r.cause != expected || int'(r.replays) != 1 ||
        int'(r.pattern) != pattern || r.signature != (s_run_fail ? s_run_sig : '0)) begin
      fail($sformatf("bisection result %s, %0d replays, pattern %0d, expected %s, 1, %0d",
                     r.cause.name(), r.replays, r.pattern, expected.name(), pattern));
    end
    if (!lp_final_done || s_verdict_at == NEVER) fail("run posted before load E and its verdict");
  endfunction

  // ==========================================================================
  // Cycle monitor, models and drivers
  // ==========================================================================

  always @(posedge clk) begin : monitor
    automatic bit waiting_tick;
    automatic bit ready_now;
    automatic bit pause_due;
    automatic bit was_aborting;
    automatic int d;
    automatic int stall;
    automatic int overhead;
    automatic bit last;
    automatic bit gate;
    automatic bit iend;
    automatic bit short_word;
    automatic bit short_room;
    automatic bit final_unload;
    automatic bit held;
    automatic abort_phase_e phase;
    automatic err_exp_t x;
    automatic report_t rep;
    automatic sig_report_t sr;

    if (!rst_ni) begin
      // Every output low in reset
      if (pwr_req_o || quiesce_req_o || tile_reset_req_o || isolate_o || test_mode_o || busy_o ||
          scan_on_o || occ_start_o || abort_o || tick_o != '0 || load_ctl_o != '0 ||
          err_report_o != '0 || result_post_o != '0 || refused_o || start_accepted_o ||
          shadow_load_o || stall_o || halted_o || paused_o) begin
        fail("output not at its reset value");
      end
      if (s_active) s_killed = 1'b1;
      session_clear();
      refusals.delete();
      exp_accept_at    = NEVER;
      exp_refuse_at    = NEVER;
      abort_rise_check = NEVER;
      cmd_i      <= '0;
      ack_meta   <= '0;
      ack_dut    <= '0;
      occ_done_i <= 1'b0;
      occ_due = NEVER;
      prpg_ready_i  <= 1'b1;
      xmask_ready_i <= 1'b1;
      buffer_words_q   <= '0;
      buffer_landing_q <= 1'b0;
      sig_room_i    <= 1'b0;
      ready_last  = 1'b0;
      count_last  = 0;
      room_last   = 1'b0;
      prpg_until  = NEVER;
      xmask_until = NEVER;
      room_until  = NEVER;
      prpg_late   = 1'b0;
      sig_report_i <= '0;
      replay_sig_i <= '0;
      store_err_i           <= '0;
      shadow_timing_fail_i  <= 1'b0;
      shadow_timing_index_i <= '0;
      shadow_parity_i       <= '0;
      rq_store  = '0;
      rq_timing = 1'b0;
      rq_shadow = '0;
      misr_idle_i  <= 1'b1;
      misr_queue.delete();
      misr_busy_until = NEVER;
      first_after_reset = 1'b1;
      rq_abort = 1'b0;
      rq_clear = 1'b0;
      rq_bisect = 1'b0;
      rq_start = 1'b0;
      rq_injected = 1'b0;
      // The responders are outside the reset domain
      for (int h = 0; h < 3; h++) begin
        if (!hs_req[h] && ack_port[h]) begin
          if (hs_count[h] >= hs_fall_lat[h]) begin
            ack_port[h] <= 1'b0;
            hs_count[h] = 0;
          end else begin
            hs_count[h]++;
          end
        end
        hs_complete[h] = 1'b0;
      end
      withdrawn = 1'b0;
    end else begin
      pause_due = lp_pause_exp == cyc;
      was_aborting = s_aborting;
      if (verbose && cyc >= trace_from && cyc <= trace_to) begin
        $display(
            "@%0d st %s cmd %b%b iso %b tm %b scan %b abort %b ls %b ss %b tick %b issued %0d abrt %b",
            cyc, state_o.name(), cmd_i.start, cmd_i.abort, isolate_o, test_mode_o, scan_on_o,
            abort_o, load_ctl_o.load_start, load_ctl_o.session_start, tick_o.tick, lp_issued,
            s_aborting);
      end

      // --------------------------------------------------------------------
      // Phase tracking from the outputs of this cycle
      // --------------------------------------------------------------------
      if (isolate_o && !prev_isolate) begin
        if (!s_active || s_aborting || s_iso_seen) fail("isolate_o rose outside step 4");
        if (!(prev_req[HS_QUIESCE] && prev_ack_dut[HS_QUIESCE])) begin
          fail("isolate_o rose before the quiesce acknowledge");
        end
        if (!pwr_req_o || !quiesce_req_o) fail("isolate_o without power and quiesce requests");
        s_iso_seen = 1'b1;
      end
      if (test_mode_o && !prev_test_mode) begin
        if (!(prev_isolate && isolate_o) || s_tm_seen) fail("test_mode_o rose out of order");
        if (prev_test_mode == 1'b0 && !s_iso_seen) fail("test_mode_o before isolate_o");
        s_tm_seen = 1'b1;
      end
      if (test_mode_o && !isolate_o) fail("test_mode_o without isolate_o");
      if (test_mode_o != prev_test_mode_next) fail("test_mode_next_o does not lead test_mode_o");
      if (!test_mode_o && prev_test_mode) begin
        s_tm_fell = 1'b1;
        if (!isolate_o) fail("test_mode_o fell after isolate_o");
        if (!s_aborting && s_run) begin
          if (!lp_final_done || s_verdict_at == NEVER || cyc <= s_verdict_at) begin
            fail("test_mode_o fell before the end of load E and its verdict");
          end
        end else if (!s_aborting) begin
          if (!lp_final_done) fail("test_mode_o fell before the final unload");
          if (s_reports != int'(s_cfg.intervals)) begin
            fail($sformatf("test_mode_o fell after %0d of %0d intervals", s_reports, s_cfg.intervals
                 ));
          end
          if (cyc - imax(s_last_report, imax(lp_final_end, misr_busy_until)) > 4) begin
            fail("test_mode_o fell late after the last interval");
          end
        end
      end

      // --------------------------------------------------------------------
      // Registered responses
      // --------------------------------------------------------------------
      if (start_accepted_o != (exp_accept_at == cyc)) fail("start_accepted_o timing");
      if (shadow_load_o != (exp_accept_at == cyc)) fail("shadow_load_o timing");
      if (start_accepted_o && start_source_o != s_source) fail("start_source_o wrong");
      if (refused_o != (exp_refuse_at == cyc)) fail("refused_o timing");
      if (refused_sm_o != (refused_o && exp_refuse_sm)) fail("refused_sm_o wrong");
      if (shadow_load_o) begin
        cfg_i <= prog;
        s_cfg = prog;
        if (verbose) begin
          $display(
              "@%0d session kind %0d: L %0d d %0d I %0d N %0d R %0d SC %0d hold %0d topup %0b C %0d S %0d D %0d span %0d mode %0d",
              cyc, s_kind, prog.length, 1 << prog.divider, prog.interval_length, prog.intervals,
              prog.reseed_period, prog.seed_count, prog.hold, prog.topup, prog.channels,
              prog.settle, prog.dead, pulse_span(), capture_mode());
        end
      end

      if (err_report_o.valid) take_error(err_report_o);
      if (abort_rise_check == cyc) begin
        if (!err_report_o.valid ||
            !(err_report_o.code inside {ERR_ABORT, ERR_WATCHDOG, ERR_GRANT_TIMEOUT,
                                        ERR_STORE_PARITY, ERR_CONFIG_PARITY})) begin
          fail("abort_o rose without an abort, watchdog, grant timeout or parity error");
        end
        abort_rise_check = NEVER;
      end
      if (pa_log_at != NEVER && cyc > pa_log_at) fail("parity error not logged");
      if (result_post_o.valid) take_result(result_post_o);
      if (bisect_post_o) take_bisect(bisect_result_o);

      if (halted_o && !prev_halted) begin
        if (!(err_report_o.valid && err_report_o.code == ERR_RESET_TIMEOUT)) begin
          fail("halted_o rose without a reset timeout");
        end
        s_halted_seen = 1'b1;
      end
      if (halted_o && !isolate_o) fail("halted with isolation released");

      // --------------------------------------------------------------------
      // Commands of this cycle
      // --------------------------------------------------------------------
      if (cmd_i.start) begin
        if (!busy_o) begin
          if (cmd_injected) fail("injected start landed on an idle sequencer");
          session_clear();
          s_active = 1'b1;
          s_done   = 1'b0;
          s_killed = 1'b0;
          s_accept = cyc;
          s_source = cmd_i.start_source;
          s_errs   = nx_errs;
          nx_errs.delete();
          exp_accept_at = cyc + 1;
        end else begin
          refusals.push_back(cmd_i.start_source);
          last_refuse_cmd = cyc;
          exp_refuse_at   = cyc + 1;
          exp_refuse_sm   = cmd_i.start_source == SRC_SM;
          cov_refused[cmd_i.start_source]++;
        end
      end
      if (cmd_i.bisect) begin
        if (busy_o || cmd_i.start) begin
          fail("bisect request while busy");
        end else begin
          session_clear();
          s_active      = 1'b1;
          s_done        = 1'b0;
          s_killed      = 1'b0;
          s_accept      = cyc;
          s_source      = cmd_i.bisect_source;
          s_errs        = nx_errs;
          nx_errs.delete();
          exp_accept_at = cyc + 1;
          s_run         = 1'b1;
          s_run_end     = (int'(prog.bisect_interval) + 1) * int'(prog.interval_length);
        end
      end
      take_parity(s_reports + int'(sig_report_i.valid && s_active));
      if (pa_acted && pa_phase != PA_CHECK && !parity_stop_o && busy_o) fail("parity_stop_o fell before idle");
      if (cmd_i.abort) begin
        if (!s_active) begin
          phase = AB_IDLE;
        end else if (result_post_o.valid) begin
          phase = AB_POST;
        end else if (s_aborting || s_tm_fell || (s_posted && !isolate_o) ||
                     (lp_final_done && cyc >= lp_final_end)) begin
          // The drain after the final unload is part of the closing steps
          if (lp_final_done && cyc >= lp_final_end && !s_aborting && !s_tm_fell) cov_abort_drain++;
          phase = AB_STEPS;
        end else if (isolate_o) begin
          phase = AB_LOOP;
        end else begin
          phase = AB_PRE;
        end
        cov_abort[phase]++;
        if (phase == AB_PRE || phase == AB_LOOP) begin
          x.code   = ERR_ABORT;
          x.detail = int'(cmd_i.abort_source);
          s_errs.push_front(x);
        end
        if (phase == AB_LOOP) begin
          if (!abort_o) fail("abort_o not high in the abort command cycle");
          s_abort_timed = s_kind == K_ABORT;
          s_abort_req   = cyc - 1;
        end
        if (phase == AB_PRE) s_aborting = 1'b1;
      end
      if (abort_o && !prev_abort) begin
        if (!s_active || !isolate_o || s_tm_fell) fail("abort_o rose outside the loop steps");
        abort_rise_check = cyc + 1;
      end
      if (abort_o) begin
        if (!s_aborting) loop_clear();
        s_aborting = 1'b1;
        if (tick_o.tick || occ_start_o || load_ctl_o.load_start || load_ctl_o.session_start) begin
          fail("loop pulse while abort_o is high");
        end
      end
      if (!abort_o && prev_abort && busy_o) fail("abort_o fell before idle");
      if (cmd_i.clear && halted_o) s_clear_cyc = cyc;

      // --------------------------------------------------------------------
      // Handshake protocol and session steps
      // --------------------------------------------------------------------
      for (int h = 0; h < 3; h++) begin
        if (hs_req[h] && !prev_req[h]) begin
          if (!first_after_reset && !hs_complete[h]) begin
            fail($sformatf("request %0d rose before the previous handshake completed", h));
          end
          if (prev_ack_dut[h]) fail($sformatf("request %0d rose with its acknowledge high", h));
          hs_seen_high[h] = 1'b0;
          hs_complete[h]  = 1'b0;
        end
        if (!hs_req[h] && prev_req[h] && !hs_seen_high[h]) begin
          fail($sformatf("request %0d withdrawn before its acknowledge", h));
        end
        if (hs_req[h] && ack_dut[h]) hs_seen_high[h] = 1'b1;
      end
      if (pwr_req_o && !prev_req[HS_PWR]) begin
        if (!s_active || s_pwr_rise != NEVER) fail("pwr_req_o rose outside step 3");
        if (!first_after_reset && !(hs_complete[HS_QUIESCE] && hs_complete[HS_RESET])) begin
          fail("pwr_req_o rose with a handshake still completing");
        end
        if (cyc - s_accept > 8) cov_hs_waited++;
        s_pwr_rise = cyc;
      end
      if (pwr_acked_now()) s_pwr_acked_seen = 1'b1;
      if (quiesce_req_o && !prev_req[HS_QUIESCE]) begin
        if (!s_pwr_acked_seen || !pwr_req_o) fail("quiesce_req_o rose before the grant");
        s_quiesce_rise = cyc;
      end
      if (tile_reset_req_o && !prev_req[HS_RESET]) begin
        // An abort in the isolation cycle skips test mode altogether
        if (!(s_tm_fell || (s_aborting && !s_tm_seen)) || !isolate_o || s_tile_req_seen) begin
          fail("tile_reset_req_o rose out of order");
        end
        s_tile_req_seen = 1'b1;
        s_tile_rise = cyc;
      end
      if (!isolate_o && prev_isolate) begin
        if (!(prev_req[HS_RESET] && !tile_reset_req_o)) begin
          fail("isolate_o and tile_reset_req_o did not fall together");
        end
        if (!prev_ack_dut[HS_RESET]) fail("isolate_o fell before the reset acknowledge");
      end
      if ((!pwr_req_o && prev_req[HS_PWR]) || (!quiesce_req_o && prev_req[HS_QUIESCE])) begin
        if (isolate_o) fail("power or quiesce request dropped under isolation");
      end
      if (busy_o && !prev_busy && cyc != s_accept + 1) fail("busy_o rose without a start");
      if (!busy_o && prev_busy) begin
        if (!s_active || !s_posted) fail("idle without a posted result");
      end

      // --------------------------------------------------------------------
      // Pattern loop
      // --------------------------------------------------------------------
      if (load_ctl_o.session_start) begin
        room_until = NEVER;
        if (!isolate_o || !test_mode_o) fail("session_start before isolate_o and test_mode_o");
        if (!load_ctl_o.next_reseed || load_ctl_o.next_seed_index != 0) begin
          fail("session_start without the seed 0 prefetch");
        end
        lp_next_load  = 0;
        lp_issue_wait = 1'b1;
        lp_issue_from = cyc + 1;
        lp_issue_exp  = NEVER;
      end

      if (load_ctl_o.load_start) begin
        if (!lp_issue_wait || cyc != lp_issue_exp) begin
          fail($sformatf(
               "load_start of load %0d at %0d, expected %0d", lp_next_load, cyc, lp_issue_exp));
        end
        check_fields(load_ctl_o, lp_next_load);
        if (load_ctl_o.split) cov_split++;
        if (load_ctl_o.reseed &&
            (lp_next_load % int'(s_cfg.interval_length)) == int'(s_cfg.interval_length) - 1) begin
          cov_reseed_last++;
        end
        lp_issued = lp_next_load;
        lp_next_load++;
        lp_issue_wait = 1'b0;
        lp_issue_exp  = NEVER;
      end else if (lp_issue_exp == cyc) begin
        fail($sformatf("load_start of load %0d missing", lp_next_load));
      end


      // Scan enable
      if (scan_on_o && !prev_scan_on) begin
        if (lp_scan_on_seen || (lp_issued != 0 && !s_aborting) || was_aborting) begin
          fail("scan_on_o rose out of order");
        end
        lp_scan_on_seen = 1'b1;
      end
      if (!scan_on_o && prev_scan_on && !s_aborting && cyc != lp_scan_off_exp) begin
        fail($sformatf("scan_on_o fell at %0d, expected %0d", cyc, lp_scan_off_exp));
      end
      if (scan_on_o && lp_scan_off_exp != NEVER && cyc >= lp_scan_off_exp) begin
        fail("scan_on_o still high after the final unload");
      end
      if (scan_on_o && prev_abort) fail("scan_on_o high after an abort");

      // Channel source enable: from the isolation step to the end of the final unload
      if (isolate_o && !prev_isolate && !loop_run_o) fail("loop_run_o low when isolate_o rose");
      if (loop_run_o && !isolate_o) fail("loop_run_o high without isolate_o");
      if (tick_o.tick && !loop_run_o) fail("tick with loop_run_o low");
      if (loop_run_o && prev_abort) fail("loop_run_o high after an abort");
      if (loop_run_o && lp_final_end != NEVER && cyc >= lp_final_end) begin
        fail("loop_run_o high after the final unload");
      end
      if (!loop_run_o && isolate_o && !s_aborting && lp_scan_on_seen && !lp_final_done) begin
        fail("loop_run_o low inside the pattern loop");
      end

      // Capture start
      if (occ_start_o) begin
        if (cyc != lp_occ_exp) fail($sformatf("occ_start at %0d, expected %0d", cyc, lp_occ_exp));
        if (occ_due != NEVER) fail("occ_start during a capture window");
        lp_occ_exp = NEVER;
      end else if (lp_occ_exp == cyc) begin
        fail("occ_start missing");
      end

      // The loop's close is read directly, because one outside a load has
      // no effect at the ports
      if (u_dut.load_close && state_o != SEQ_LOAD) begin
        fail($sformatf("pattern loop closed a load in state %s", state_o.name()));
      end

      // First tick of a load: the earliest cycle after occ_done with the load
      // issued and the grant present
      if (paused_o != pause_due) begin
        fail($sformatf("paused_o %0b, expected %0b", paused_o, pause_due));
      end
      if (paused_o && !prev_paused) begin
        s_pause_rise = cyc;
        cov_pause++;
      end

      d = div_cycles();

      // A due tick whose word or signature room was missing in its fire
      // cycle is held back by one cycle
      held = 1'b0;
      if (lp_tick_wait && lp_tick_exp == cyc && s_cfg.topup && !ready_last) begin
        lp_tick_exp = cyc + 1;
        held = 1'b1;
        cov_hold_first++;
      end
      // The tick before the committed ones needs their words and room, and
      // the committed ticks are never held back
      if (lp_load != NEVER && lp_next_at == cyc && lp_idx <= lp_n - 1 - lp_commit) begin
        gate = lp_idx == lp_n - 1 - lp_commit;
        iend = gate && !s_run && lp_load > 0 && (lp_load % int'(s_cfg.interval_length)) == 0;
        short_word = s_cfg.topup && (gate ? count_last <= lp_commit : !ready_last);
        short_room = s_cfg.sig_unload && iend && !room_last;
        if (short_word || short_room) begin
          if (short_word) cov_hold_word++;
          else cov_hold_room++;
          if (gate && lp_commit > 0 && short_word && ready_last) cov_commit_word++;
          if (gate && lp_commit > 0 && short_room) cov_commit_room++;
          lp_next_at = cyc + 1;
          lp_held++;
          lp_stalls_exp++;
          held = 1'b1;
        end
      end
      if (held && tick_o.tick) fail("tick issued while it was held back");
      if (held && !stall_o) fail("held tick without stall_o");

      if (tick_o.tick) begin
        s_ticks++;
        if (lp_load == NEVER) begin
          if (!lp_tick_wait || cyc != lp_tick_exp) begin
            fail($sformatf("first tick at %0d, expected %0d", cyc, lp_tick_exp));
          end
          if (lp_issued == NEVER) fail("tick of a load without load_start");
          lp_load   = lp_issued;
          lp_issued = NEVER;
          lp_idx    = 0;
          lp_split  = split_at(lp_load);
          lp_warm   = (s_cfg.topup && lp_load < n_patterns()) ? warmup_ticks() : 0;
          lp_n      = load_ticks(lp_load);
          lp_commit = committed_ticks(lp_load == end_load());
          stall     = cyc - lp_tick_from - 1;
          lp_stalls_exp += stall;
          if (stall > 0) cov_stall++;
          lp_held = 0;
          if (lp_load > 0) begin
            overhead = cyc - lp_prev_first - load_span(lp_prev_n, 1'b0) - lp_prev_held -
                       capture_cycles();
            if (overhead != 2 + stall) begin
              fail($sformatf("overhead %0d at load %0d with %0d stalls", overhead, lp_load, stall));
            end
            if (stall == 0) cov_overhead[capture_mode()][s_cfg.divider]++;
          end
          lp_first     = cyc;
          lp_tick_wait = 1'b0;
          lp_tick_exp  = NEVER;
          if (lp_split) cov_split++;
          if (lp_warm > 0) cov_warm++;
        end else if (cyc != lp_next_at) begin
          fail($sformatf(
               "tick %0d of load %0d at %0d, expected %0d", lp_idx, lp_load, cyc, lp_next_at));
        end
        lp_next_at = cyc + d;
        if (lp_load != NEVER) begin
          if (!tick_o.warmup) lp_shifted = lp_load;
          last = lp_idx == lp_n - 1;
          if (s_run) iend = last && lp_load == s_run_end;
          else iend = last && lp_load > 0 && (lp_load % int'(s_cfg.interval_length)) == 0;
          if (tick_o.warmup != (lp_idx < lp_warm))
            fail($sformatf("warmup flag at tick %0d", lp_idx));
          if (tick_o.force_gate != (lp_load == 0 && lp_idx == lp_warm)) fail("force_gate flag");
          if (tick_o.inner_pass != (lp_split && lp_idx >= int'(s_cfg.length))) begin
            fail($sformatf("inner_pass flag at tick %0d of load %0d", lp_idx, lp_load));
          end
          if (tick_o.last != last) fail($sformatf("last flag at tick %0d of %0d", lp_idx, lp_n));
          if (tick_o.observe != (lp_load > 0 && lp_idx >= lp_warm &&
                                 (!s_run || (lp_load - 1) / int'(s_cfg.interval_length) ==
                                            int'(s_cfg.bisect_interval)))) begin
            fail("observe flag");
          end
          if (tick_o.interval_end != iend) fail("interval_end flag");
          final_unload = lp_load == end_load();
          if (lp_idx == lp_n - 1 - lp_commit) begin
            if (final_unload) begin
              lp_scan_off_exp = cyc + lp_commit * d + close_lead(1'b1);
            end else begin
              lp_occ_exp = cyc + lp_commit * d + close_lead(1'b0);
            end
          end
          lp_idx++;
          if (last) begin
            if (final_unload) begin
              lp_final_end  = cyc + d;
              lp_final_done = 1'b1;
              if (s_run) cov_replay_end[s_cfg.divider]++;
            end else begin
              lp_issue_wait = 1'b1;
              lp_issue_from = s_cfg.launch_on_shift ? cyc : cyc + d - 1;
              lp_issue_exp  = NEVER;
            end
            lp_prev_first = lp_first;
            lp_prev_n     = lp_n;
            lp_prev_held  = lp_held;
            lp_load       = NEVER;
            lp_next_at    = NEVER;
          end
        end
      end else if (lp_load != NEVER && cyc == lp_next_at) begin
        fail($sformatf("tick %0d of load %0d missing", lp_idx, lp_load));
      end else if (lp_tick_exp == cyc) begin
        fail("first tick of a load missing");
      end

      // Earliest load_start: the cycle after both ready signals are seen
      ready_now = prpg_ready_i && xmask_ready_i;
      if (lp_issue_wait && lp_issue_exp == NEVER && cyc >= lp_issue_from && ready_now) begin
        lp_issue_exp = cyc + 1;
      end

      if (occ_done_i && !s_aborting) begin
        if (!scan_on_o) fail("occ_done with scan_on_o low");
        lp_tick_wait = 1'b1;
        lp_tick_from = cyc;
        lp_tick_exp  = NEVER;
      end
      waiting_tick = lp_tick_wait && lp_tick_exp == NEVER && cyc >= lp_tick_from;
      if (waiting_tick && !pwr_acked_now()) lp_pause_exp = cyc + 1;
      if (waiting_tick && pwr_acked_now() && lp_issued != NEVER) lp_tick_exp = cyc + 1;
      if (waiting_tick && cyc > lp_tick_from && lp_issued == NEVER &&
          pwr_acked_now() != prev_pwr_acked) begin
        if (prev_pwr_acked) cov_late_withdraw++;
        else cov_late_regrant++;
      end

      if (stall_o && s_active && !s_posted) s_stalls++;
      if (stall_o && !s_active) fail("stall_o outside a session");

      // --------------------------------------------------------------------
      // MISR model
      // --------------------------------------------------------------------
      if (sig_report_i.valid && s_active) begin
        s_reports++;
        s_last_report = cyc;
        if (sig_report_i.fail) s_fail = 1'b1;
      end
      sig_report_i <= '0;
      replay_sig_i <= '0;
      if (s_run && tick_o.tick && tick_o.interval_end) begin
        s_verdict_at = cyc + rnd_between(3, 8);
      end else if (tick_o.tick && tick_o.interval_end) begin
        rep.arrive   = cyc + rnd_between(2, 4);
        rep.due      = rep.arrive + rnd_between(1, misr_late_max);
        rep.interval = int'(load_ctl_o.interval);
        rep.fail     = chance(misr_fail_percent);
        if (misr_queue.size() > 0) rep.due = imax(rep.due, misr_queue[$].due + 1);
        misr_queue.push_back(rep);
      end
      // A stopped compare leaves only the dump to wait for
      if (misr_queue.size() > 0 && (misr_queue[0].due == cyc + 1 ||
                                    (parity_stop_o && misr_queue[0].arrive <= cyc + 1))) begin
        // No compare from the acting cycle of a parity error on
        sr.valid    = !parity_stop_o;
        sr.interval = INDEX_W'(misr_queue[0].interval);
        sr.fail     = misr_queue[0].fail;
        sig_report_i <= sr;
        void'(misr_queue.pop_front());
        misr_busy_until = cyc + 1 + (s_cfg.dump_enable ? rnd_between(1, 8) : 0);
      end
      if (s_run && s_verdict_at == cyc + 1) begin
        replay_sig_i.valid     <= 1'b1;
        replay_sig_i.signature <= s_run_sig;
        replay_sig_i.golden    <= s_run_fail ? ~s_run_sig : s_run_sig;
      end
      misr_idle_i <= (misr_queue.size() == 0 || misr_queue[0].arrive > cyc + 1) &&
                     (misr_busy_until <= cyc + 1);

      // --------------------------------------------------------------------
      // Capture window model
      // --------------------------------------------------------------------
      if (abort_o || !scan_on_o) begin
        occ_due = NEVER;
      end
      // amb_occ delays occ_done by SE_PIPE, like the capture enables
      if (!abort_o && scan_on_o && !prev_scan_on) begin
        occ_due = cyc + int'(SE_PIPE) + int'(s_cfg.settle) + 1;
      end
      if (occ_start_o) occ_due = cyc + int'(SE_PIPE) + capture_cycles() + 1;
      occ_done_i <= (occ_due == cyc + 1) && !abort_o;
      if (occ_due == cyc + 1) occ_due = NEVER;

      // --------------------------------------------------------------------
      // Prefetch ready models
      // --------------------------------------------------------------------
      if (load_ctl_o.load_start || load_ctl_o.session_start) begin
        prpg_until = cyc + (chance(50) ? 0 : (chance(ready_long_percent) ?
                                              rnd_between(1, 4 * ready_max) : rnd_between(1, ready_max)));
        xmask_until = cyc + (chance(50) ? 0 : rnd_between(1, ready_max));
      end
      if (late_offset != NEVER && load_ctl_o.load_start && int'(load_ctl_o.pattern) == 1) begin
        prpg_late   = 1'b1;
        xmask_until = cyc;
      end
      if (prpg_late && occ_start_o && lp_shifted == 1) begin
        prpg_late      = 1'b0;
        prpg_until     = occ_due + LATE_READY;
        withdraw_cycle = occ_due + late_offset - GRANT_LAG;
        withdraw_len   = LATE_GRANT;
      end
      prpg_ready_i  <= !prpg_late && ((prpg_until == NEVER) || (cyc + 1 > prpg_until));
      xmask_ready_i <= (xmask_until == NEVER) || (cyc + 1 > xmask_until);
      ready_last = word_ready_i;
      count_last = int'(word_count_i);
      room_last  = sig_room_i;
      // The signature queue loses room only to the interval-end tick that
      // takes it, and gets it back once a signature has left
      if (tick_o.tick && tick_o.interval_end && !chance(room_percent)) begin
        room_until = cyc + rnd_between(1, 3 * int'(s_cfg.length) * d);
      end
      sig_room_i <= cyc + 1 >= room_until;
      if (!loop_run_o || abort_o) begin
        buffer_words_q   <= '0;
        buffer_landing_q <= 1'b0;
      end else begin
        buffer_words_q   <= word_count_i;
        buffer_landing_q <= (word_count_i < 4'd8) && chance(ready_percent);
      end

      // --------------------------------------------------------------------
      // Handshake responders and synchronizer
      // --------------------------------------------------------------------
      if (((withdraw_tick != NEVER && s_ticks >= withdraw_tick) ||
           (withdraw_cycle != NEVER && cyc >= withdraw_cycle)) && pwr_req_o && ack_port[HS_PWR] &&
          !withdrawn && !s_posted) begin
        withdrawn       = 1'b1;
        withdrawn_until = (withdraw_len == NEVER) ? NEVER : cyc + withdraw_len;
        withdraw_tick   = NEVER;
        withdraw_cycle  = NEVER;
        ack_port[HS_PWR] <= 1'b0;
      end else if (withdrawn && (!pwr_req_o || s_posted ||
                                 (withdrawn_until != NEVER && cyc >= withdrawn_until))) begin
        withdrawn = 1'b0;
        hs_count[HS_PWR] = 0;
      end
      for (int h = 0; h < 3; h++) begin
        if (hs_req[h] && !ack_port[h]) begin
          if (!(withhold[h] || (h == HS_PWR && withdrawn))) begin
            if (hs_count[h] == 0) hs_rise_lat[h] = rnd_between(rise_min[h], rise_max[h]);
            if (hs_count[h] >= hs_rise_lat[h]) begin
              ack_port[h] <= 1'b1;
              hs_count[h] = 0;
            end else begin
              hs_count[h]++;
            end
          end
        end else if (!hs_req[h] && ack_port[h]) begin
          if (hs_count[h] == 0) hs_fall_lat[h] = rnd_between(fall_min[h], fall_max[h]);
          if (hs_count[h] >= hs_fall_lat[h]) begin
            ack_port[h] <= 1'b0;
            hs_count[h] = 0;
          end else begin
            hs_count[h]++;
          end
        end else if (!(h == HS_PWR && withdrawn)) begin
          hs_count[h] = 0;
        end
        if (!hs_req[h] && !ack_dut[h]) hs_complete[h] = 1'b1;
      end
      ack_meta           <= ack_port;
      ack_dut            <= ack_meta;

      // --------------------------------------------------------------------
      // Command driver and session end
      // --------------------------------------------------------------------
      cmd_i.start        <= rq_start;
      cmd_i.start_source <= rq_start ? rq_start_src : SRC_NONE;
      cmd_i.abort        <= rq_abort;
      cmd_i.abort_source <= rq_abort ? rq_abort_src : SRC_NONE;
      cmd_i.clear        <= rq_clear;
      cmd_i.bisect       <= rq_bisect;
      cmd_i.bisect_source <= rq_bisect ? rq_bisect_src : SRC_NONE;
      cmd_injected = rq_injected;

      // Store reports last one cycle, shadow mismatches hold until idle
      store_err_i <= rq_store;
      if (rq_timing) begin
        shadow_timing_fail_i  <= 1'b1;
        shadow_timing_index_i <= rq_timing_index;
      end else if (!busy_o) begin
        shadow_timing_fail_i  <= 1'b0;
        shadow_timing_index_i <= '0;
      end
      if (rq_shadow.fail) begin
        shadow_parity_i <= rq_shadow;
      end else if (!busy_o) begin
        shadow_parity_i <= '0;
      end
      rq_store  = '0;
      rq_timing = 1'b0;
      rq_shadow = '0;

      rq_start    = 1'b0;
      rq_injected = 1'b0;
      rq_abort    = 1'b0;
      rq_clear    = 1'b0;
      rq_bisect   = 1'b0;

      if (s_active && s_posted && !busy_o) begin
        if (s_errs.size() != 0) fail($sformatf("missing error %s", s_errs[0].code.name()));
        if (s_pre_end && (s_iso_seen || s_tile_req_seen)) begin
          fail("isolation or tile reset in a session that ended before isolation");
        end
        if (s_abort_timed) begin
          cov_timed_abort++;
          if (cyc - s_abort_req > 64) begin
            fail($sformatf("abort took %0d cycles to idle", cyc - s_abort_req));
          end
        end
        if (lp_load != NEVER || occ_due != NEVER) fail("loop still active at idle");
        if (s_kind == K_RESET_TO && !s_halted_seen) fail("reset timeout without a halt");
        s_active = 1'b0;
        s_done   = 1'b1;
      end
      first_after_reset = 1'b0;
    end

    prev_isolate   = isolate_o;
    prev_test_mode = test_mode_o;
    prev_test_mode_next = test_mode_next_o;
    prev_scan_on   = scan_on_o;
    prev_abort     = abort_o;
    prev_req       = hs_req;
    prev_ack_dut   = ack_dut;
    prev_paused    = paused_o;
    prev_pwr_acked = pwr_acked_now();
    prev_halted    = halted_o;
    prev_busy      = busy_o;
    cyc++;
  end

  // ==========================================================================
  // Start injector, starts that must be refused
  // ==========================================================================

  always @(negedge clk) begin
    if (rst_ni && refuse_percent > 0 && busy_o && !result_post_o.valid &&
        !(s_posted && !isolate_o) && s_active && chance(
            refuse_percent
        )) begin
      request_start(rand_source(), 1'b1);
    end
  end

  // ==========================================================================
  // Scenario driver
  // ==========================================================================

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Without back_to_back, also until every handshake has completed
  task automatic wait_idle(bit back_to_back);
    int start = cyc;
    while (!rst_ni || busy_o) begin
      @(negedge clk);
      if (cyc - start > 200000) begin
        fail("sequencer never returned to idle");
        finish_test();
      end
    end
    if (!back_to_back) begin
      while (!(hs_complete[0] && hs_complete[1] && hs_complete[2] && ack_port == '0)) begin
        @(negedge clk);
      end
      cycles(rnd_between(0, 40));
    end
  endtask

  task automatic default_knobs();
    for (int h = 0; h < 3; h++) begin
      rise_min[h] = 0;
      rise_max[h] = (h == HS_RESET) ? 16 : rnd_between(0, 20);
      fall_min[h] = 0;
      fall_max[h] = rnd_between(0, 40);
      withhold[h] = 1'b0;
    end
    refuse_percent     = chance(40) ? rnd_between(1, 5) : 0;
    ready_max          = rnd_between(1, 30);
    ready_long_percent = chance(30) ? 30 : 0;
    misr_fail_percent  = chance(30) ? rnd_between(10, 50) : 0;
    misr_late_max      = 8;
    withdraw_tick      = NEVER;
    withdraw_cycle     = NEVER;
    withdraw_len       = NEVER;
    late_offset        = NEVER;
    case (rnd_between(
        0, 5
    ))
      0, 1:    ready_percent = 100;
      2:       ready_percent = 90;
      3:       ready_percent = 60;
      4:       ready_percent = 25;
      default: ready_percent = 5;
    endcase
    case (rnd_between(
        0, 3
    ))
      0:       room_percent = 100;
      1:       room_percent = 80;
      2:       room_percent = 30;
      default: room_percent = 0;
    endcase
  endtask

  // Duration of a session without faults, for placing events
  function automatic int session_estimate(cfg_t c);
    int loads = int'(c.interval_length) * int'(c.intervals) + 1;
    int slow = (ready_percent < 10) ? 25 : ((ready_percent < 50) ? 5 : 2);
    int per_load = int'(c.length) * slow * (1 << c.divider) + 2 * 15 + 15 + 8 * 17 + 40 +
                   (c.topup ? 128 * slow * (1 << c.divider) : 0);
    return 100 + loads * per_load;
  endfunction

  task automatic wait_session_end(int limit);
    int start = cyc;
    while (!s_done && !s_killed) begin
      @(negedge clk);
      if (cyc - start > limit) begin
        fail($sformatf("session did not end within %0d cycles", limit));
        return;
      end
    end
  endtask

  task automatic issue_start(source_e src, bit with_abort, source_e abort_src);
    s_done = 1'b0;
    request_start(src, 1'b0);
    if (with_abort) request_abort(abort_src);
    @(negedge clk);
    @(negedge clk);
    if (!s_active && !s_done) fail("start was not accepted");
  endtask

  // Points of a session at which an abort or a parity report lands: 1 any
  // cycle, 2 a tick, 3 a capture window, 4 after test mode falls, 7 after the
  // session, and otherwise after isolation
  task automatic wait_session_point(cfg_t c, int point);
    int target;
    case (point)
      1: cycles(rnd_between(0, session_estimate(c) + 50));
      2: begin
        target = rnd_between(1, 3 * int'(c.length));
        while (s_ticks < target && !s_done) @(negedge clk);
      end
      3: begin
        while (!occ_start_o && !s_done && !s_tm_fell) @(negedge clk);
        cycles(rnd_between(0, capture_cycles_of(c) + 3));
      end
      4: begin
        while (!s_tm_fell && !s_done) @(negedge clk);
        cycles(rnd_between(0, 12));
      end
      7: begin
        while (!s_done) @(negedge clk);
        cycles(rnd_between(0, 3));
      end
      default: begin
        while (!s_iso_seen && !s_done) @(negedge clk);
        cycles(rnd_between(0, 4));
      end
    endcase
  endtask

  task automatic run_session(kind_e kind, bit back_to_back);
    cfg_t     c;
    err_exp_t x;
    int       limit;
    int       check;
    source_e  src = rand_source();

    default_knobs();
    wait_idle(back_to_back && !(kind inside {K_PWR_TO, K_QUIESCE_TO, K_GRANT_PAUSE, K_GRANT_TO}));
    s_kind = kind;
    cov_kind[kind]++;
    c = rand_cfg(kind == K_WD_LOOP);
    nx_errs.delete();

    case (kind)
      K_CONFIG: begin
        // One check in turn, sometimes with later ones broken too
        int first = (config_alone >= 0) ? config_alone : config_turn % 24;
        if (config_alone < 0) config_turn++;
        // A double pulse would hide the launch-on-shift checks behind check
        // 18, and a long settle check 21 behind check 20
        if (first > 18) c.double_pulse = 1'b0;
        if (first == 21 && SE_PIPE >= 1) c.settle = 4'(rnd_between(1, SE_PIPE));
        break_check(c, first);
        if (config_alone < 0) repeat (rnd_between(0, 2)) break_check(c, rnd_between(first, 23));
        check = cfg_first_fail(c);
        if (check < 0) begin
          break_check(c, 12);
          check = cfg_first_fail(c);
        end
        cov_config[check]++;
        x.code   = ERR_CONFIG;
        x.detail = check;
        nx_errs.push_back(x);
      end
      K_PWR_TO: begin
        withhold[HS_PWR] = 1'b1;
        c.pwr_timeout    = TIMEOUT_W'(rnd_between(1, 4));
        x.code = ERR_PWR_TIMEOUT;
        nx_errs.push_back(x);
      end
      K_QUIESCE_TO: begin
        withhold[HS_QUIESCE] = 1'b1;
        c.quiesce_timeout    = TIMEOUT_W'(rnd_between(1, 4));
        x.code = ERR_QUIESCE_TIMEOUT;
        nx_errs.push_back(x);
      end
      K_HS_BUSY: begin
        c.pwr_timeout = TIMEOUT_W'(rnd_between(1, 3));
        x.code = ERR_HANDSHAKE_BUSY;
        nx_errs.push_back(x);
      end
      K_WD_PRE: begin
        withhold[HS_PWR] = 1'b1;
        c.pwr_timeout    = '0;
        c.watchdog       = 32'd1;
        x.code           = ERR_WATCHDOG;
        nx_errs.push_back(x);
      end
      K_WD_LOOP: begin
        c.watchdog = 32'(rnd_between(1, 2));
        while (loop_floor(
            c
        ) < 2560 * int'(c.watchdog)) begin
          c.interval_length = c.interval_length + 16'd2;
        end
        c.pwr_timeout = '0;
        x.code = ERR_WATCHDOG;
        nx_errs.push_back(x);
      end
      K_GRANT_PAUSE: begin
        c.pwr_timeout = TIMEOUT_W'(rnd_between(8, 16));
        withdraw_tick = rnd_between(1, 200);
        withdraw_len  = rnd_between(1, 16 * int'(c.pwr_timeout) - 40);
      end
      K_GRANT_TO: begin
        c.pwr_timeout = TIMEOUT_W'(rnd_between(2, 4));
        rise_max[HS_PWR] = 8;
        if (int'(c.interval_length) * int'(c.intervals) < 2) c.interval_length = 16'(2);
        withdraw_tick = rnd_between(1, int'(c.length));
        withdraw_len = NEVER;
        x.code = ERR_GRANT_TIMEOUT;
        nx_errs.push_back(x);
      end
      K_RESET_TO: begin
        withhold[HS_RESET] = 1'b1;
        c.reset_timeout    = TIMEOUT_W'(rnd_between(2, 3));
        x.code = ERR_RESET_TIMEOUT;
        nx_errs.push_back(x);
      end
      default: ;
    endcase
    if (kind inside {K_ABORT, K_START_ABORT, K_RST, K_PARITY}) begin
      c.pwr_timeout   = '0;
      c.reset_timeout = '0;
    end
    prog  = c;
    limit = session_estimate(c) * 3 + 20000;

    case (kind)
      K_START_ABORT: begin
        issue_start(src, 1'b1, rand_source());
      end
      K_ABORT: begin
        // Abort positions in turn
        int mode = abort_turn % 9;
        abort_turn++;
        issue_start(src, 1'b0, SRC_NONE);
        case (mode)
          0: cycles(rnd_between(0, 12));
          5: begin
            while ((isolate_o || !s_iso_seen) && !s_done && !s_posted) @(negedge clk);
          end
          6: begin
            // Final unload over, last interval still being compared
            while (!(lp_final_done && cyc >= lp_final_end) && !s_done) @(negedge clk);
            cycles(rnd_between(0, 2));
          end
          default: wait_session_point(c, mode);
        endcase
        request_abort(rand_source());
        @(negedge clk);
      end
      K_PARITY: begin
        // Report positions in turn, as for the aborts
        int mode = parity_turn % 10;
        parity_turn++;
        issue_start(src, 1'b0, SRC_NONE);
        case (mode)
          // Mostly while the configuration check runs
          0: cycles(rnd_between(0, 4));
          1, 2, 3, 4: wait_session_point(c, mode);
          5: begin
            while (s_pwr_rise == NEVER && !s_done) @(negedge clk);
            cycles(rnd_between(0, 6));
          end
          6: begin
            // The last compare comes late, so the report lands before it
            misr_late_max = 30;
            while (!(lp_final_done && cyc >= lp_final_end) && !s_done) @(negedge clk);
            cycles(rnd_between(0, 8));
          end
          7, 8: wait_session_point(c, mode);
          default: begin
            // With an abort in the same cycle, which the parity error hides
            while (!s_iso_seen && !s_done) @(negedge clk);
            cycles(rnd_between(0, 2 * int'(c.length)));
            request_abort(rand_source());
          end
        endcase
        // Store reports only once the store can be read
        case ((mode == 0) ? rnd_between(1, 3) : rnd_between(0, 4))
          0, 4: begin
            for (int r = 0; r < int'(READERS); r++) begin
              if (r == rnd_between(0, READERS - 1) || (r == READERS - 1 && rq_store == '0)) begin
                rq_store[r].valid  = 1'b1;
                rq_store[r].detail = {3'(r + 1), 1'(rnd64()), 12'(rnd64())};
              end
            end
          end
          default: ;
        endcase
        if (mode == 0 || rq_store == '0 || chance(25)) begin
          if (chance(60)) begin
            rq_timing = 1'b1;
            case (rnd_between(0, 2))
              0:       rq_timing_index = 8'h20;
              1:       rq_timing_index = 8'h22;
              default: rq_timing_index = 8'h2E;
            endcase
          end
          if (!rq_timing || chance(40)) begin
            rq_shadow.fail  = 1'b1;
            rq_shadow.index = 8'(rnd_between(8'h21, 8'hAF));
          end
        end
        @(negedge clk);
      end
      K_RESET_TO: begin
        int variant = halt_turn % 3;
        halt_turn++;
        issue_start(src, 1'b0, SRC_NONE);
        while (!halted_o && !s_done) @(negedge clk);
        cov_halt_variant[variant]++;
        cycles(rnd_between(1, 60));
        if (chance(50)) request_abort(rand_source());
        case (variant)
          0: withhold[HS_RESET] = 1'b0;
          1: begin
            withhold[HS_RESET] = 1'b0;
            rq_clear = 1'b1;
          end
          default: begin
            x.code = ERR_RESET_TIMEOUT;
            s_errs.push_back(x);
            rq_clear = 1'b1;
            cycles(2);
            while (!halted_o && !s_done) @(negedge clk);
            cycles(rnd_between(1, 30));
            rq_clear = 1'b1;
            cycles(rnd_between(1, 10));
            withhold[HS_RESET] = 1'b0;
          end
        endcase
      end
      K_RST: begin
        issue_start(src, 1'b0, SRC_NONE);
        cycles(rnd_between(0, session_estimate(c)));
        if (!s_done) begin
          rst_ni = 1'b0;
          cycles(rnd_between(1, 4));
          check_reset_state();
          rst_ni = 1'b1;
          // Next session in the first cycle after reset
          run_after_reset();
          return;
        end
      end
      K_PWR_TO: begin
        // Refused starts around the timeout, so one meets the session error
        int unit = 16 * int'(c.pwr_timeout);
        issue_start(src, 1'b0, SRC_NONE);
        while (s_pwr_rise == NEVER && !s_done) @(negedge clk);
        while (cyc < s_pwr_rise + unit - 2 && !s_done) @(negedge clk);
        for (int i = 0; i < 3; i++) begin
          if (busy_o && !result_post_o.valid && !s_done) request_start(source_e'(i + 1), 1'b1);
          @(negedge clk);
        end
      end
      default: begin
        issue_start(src, 1'b0, SRC_NONE);
      end
    endcase

    wait_session_end(limit);
    if (kind inside {K_PWR_TO, K_QUIESCE_TO, K_WD_PRE}) begin
      // The withheld acknowledge arrives after the session
      cycles(rnd_between(0, 80));
      withhold[HS_PWR]     = 1'b0;
      withhold[HS_QUIESCE] = 1'b0;
    end
  endtask

  // A passing session in which the grant falls at a set cycle around the
  // boundary before load 2, whose prefetch is late. The sequencer must pause
  // at that boundary, resume on the re-grant and wait for the prefetch when
  // it is still late, as the checks of every session state.
  task automatic run_grant_late(int offset);
    cfg_t c;
    default_knobs();
    wait_idle(1'b0);
    s_kind = K_GRANT_PAUSE;
    c = rand_cfg(1'b0);
    nx_errs.delete();
    if (int'(c.interval_length) * int'(c.intervals) < 2) c.interval_length = 16'(2);
    c.pwr_timeout    = TIMEOUT_W'(8);
    rise_min[HS_PWR] = 0;
    rise_max[HS_PWR] = 0;
    late_offset      = offset;
    prog             = c;
    issue_start(rand_source(), 1'b0, SRC_NONE);
    wait_session_end(session_estimate(c) * 3 + 20000);
    late_offset    = NEVER;
    withdraw_cycle = NEVER;
  endtask

  // Aborts at every cycle from two ticks before the last uncommitted tick of
  // load 0 or of the final unload to a few cycles past its close. Each
  // session also follows the previous abort, so a close that the stop left
  // pending shows in its load 0 as an occ_start_o out of time or as a close
  // outside a load.
  task automatic run_stop_sweep();
    for (int final_unload = 0; final_unload < 2; final_unload++) begin
      for (int div = 0; div < 4; div++) begin
        for (int offset = 0; offset < int'(SE_PIPE) + 4 * (1 << div) + 4; offset++) begin
          run_stop_at(final_unload, div, offset);
          if (errors != 0) return;
        end
        if (cov_stop_closing[final_unload][div] == 0) begin
          fail($sformatf("no abort with a close pending, final unload %0d, divider %0d",
                         final_unload, div));
        end
      end
    end
    run_session(K_PASS, 1'b1);
  endtask

  // No top-up and no signature unload, so no tick is held back and the abort
  // lands at the same point of the load in every session
  task automatic run_stop_at(int final_unload, int div, int offset);
    cfg_t c;
    int   target;
    default_knobs();
    wait_idle(1'b1);
    s_kind = K_ABORT;
    c = rand_cfg(1'b0);
    c.divider       = 2'(div);
    c.topup         = 1'b0;
    c.sig_unload    = 1'b0;
    c.pwr_timeout   = '0;
    c.reset_timeout = '0;
    nx_errs.delete();
    prog = c;
    issue_start(rand_source(), 1'b0, SRC_NONE);

    // Abort point
    target = (final_unload != 0) ? int'(c.interval_length) * int'(c.intervals) : 0;
    while (!(lp_load == target && lp_idx == lp_n - 3 - lp_commit) && !s_done) @(negedge clk);
    cycles(offset);
    request_abort(rand_source());

    // Close pending when the loop stops
    while (!u_dut.u_loop.stop_i && !s_done) @(negedge clk);
    if (u_dut.u_loop.stop_i && u_dut.u_loop.closing_q) cov_stop_closing[final_unload][div]++;
    wait_session_end(session_estimate(c) * 3 + 20000);
  endtask

  // A passing launch-on-shift session of one-pattern intervals at each
  // divider, then a bisection run with the same programming whose one
  // replay ends at load E below P. Load E ends as a final unload does, so
  // the loop checks of scan_on_o and occ_start_o apply to it unchanged.
  task automatic run_replay_sweep();
    if (SE_PIPE < 1 || INTERVALS < 2) return;
    for (int div = 0; div < 4; div++) begin
      run_replay_end(div);
      if (errors != 0) return;
      if (cov_replay_end[div] == 0) fail($sformatf("no replay ended below P at divider %0d", div));
    end
  endtask

  task automatic run_replay_end(int div);
    cfg_t c;
    int   limit;
    default_knobs();
    refuse_percent    = 0;
    misr_fail_percent = 0;
    wait_idle(1'b0);
    s_kind = K_PASS;
    c = rand_cfg(1'b0);
    c.topup               = 1'b0;
    c.launch_on_shift     = 1'b1;
    c.double_pulse        = 1'b0;
    c.stagger             = 1'b0;
    c.settle              = 4'(rnd_between(1, SE_PIPE));
    c.divider             = 2'(div);
    c.hold                = '0;
    c.interval_length     = 16'(1);
    c.intervals           = COUNT_W'(imin(INTERVALS, 3));
    c.sig_unload          = 1'b0;
    c.dump_enable         = 1'b0;
    c.static_mask_enable  = 1'b0;
    c.pattern_mask_enable = 1'b0;
    c.seed_base           = '0;
    c.gold_base           = STORE_AW'(int'(c.seed_count) * SW);
    c.bisect_base         = STORE_AW'(int'(c.gold_base) + int'(c.intervals) * MW);
    c.bisect_interval     = INDEX_W'(rnd_between(0, int'(c.intervals) - 2));
    rand_tp_table(c);
    if (cfg_first_fail(c) >= 0) begin
      fail($sformatf("replay configuration fails check %0d", cfg_first_fail(c)));
    end
    nx_errs.delete();
    prog  = c;
    limit = session_estimate(c) * 3 + 20000;
    issue_start(rand_source(), 1'b0, SRC_NONE);
    wait_session_end(limit);

    // The run, with a replay that fails or passes
    wait_idle(1'b0);
    s_run_fail = chance(50);
    s_run_sig  = '0;
    for (int b = 0; b < MISR_W; b++) s_run_sig[b] = 1'(rnd64());
    s_done        = 1'b0;
    rq_bisect     = 1'b1;
    rq_bisect_src = source_e'(rnd_between(int'(SRC_APB), int'(SRC_IJTAG)));
    @(negedge clk);
    @(negedge clk);
    if (!s_active || !s_run) fail("bisect request was not accepted");
    wait_session_end(limit);
  endtask

  // Shortest possible pattern loop of a configuration
  function automatic int loop_floor(cfg_t c);
    int loads = int'(c.interval_length) * int'(c.intervals) + 1;
    if (c.launch_on_shift) return loads * ((int'(c.length) - 1) * (1 << c.divider) + int'(c.settle) + 4);
    return loads * (int'(c.length) * (1 << c.divider) + 2 * int'(c.settle) + 3);
  endfunction

  function automatic int capture_cycles_of(cfg_t c);
    cfg_t keep = s_cfg;
    int   value;
    s_cfg = c;
    value = capture_cycles();
    s_cfg = keep;
    return value;
  endfunction

  task automatic run_after_reset();
    cfg_t c = rand_cfg(1'b0);
    default_knobs();
    c.pwr_timeout = '0;
    prog = c;
    s_kind = K_PASS;
    nx_errs.delete();
    s_done = 1'b0;
    request_start(rand_source(), 1'b0);
    @(negedge clk);
    @(negedge clk);
    if (!s_active && !s_done) fail("start in the first cycle after reset was not accepted");
    wait_session_end(session_estimate(c) * 3 + 20000);
  endtask

  // Each configuration check broken on its own. The random sessions reach a
  // given check only a few times, and a later break can repair it (the
  // check 20 break rewrites the settle field that check 12 cleared).
  task automatic run_config_sweep();
    for (int k = 0; k < 24; k++) begin
      int reported = cov_config[k];
      config_alone = k;
      run_session(K_CONFIG, 1'b0);
      config_alone = -1;
      if (errors != 0) return;
      if (cov_config[k] == reported && config_reachable(k)) begin
        fail($sformatf("configuration check %0d not reported when broken alone", k));
      end
    end
  endtask

  // Check 19 hides 20 and 21 without scan-enable stages and can never fail
  // with them
  function automatic bit config_reachable(int k);
    return k < 19 || k == 23 || (k == 19) == (SE_PIPE == 0);
  endfunction

  // A session whose handshake completes slowly, then one that finds it busy
  task automatic run_hs_busy();
    int h = rnd_between(0, 2);
    int slow;
    default_knobs();
    wait_idle(1'b0);
    prog = rand_cfg(1'b0);
    prog.pwr_timeout = '0;
    s_kind = K_PASS;
    nx_errs.delete();
    slow = 16 * 3 + 80;
    issue_start(rand_source(), 1'b0, SRC_NONE);
    fall_min[h] = slow;
    fall_max[h] = slow + 40;
    wait_session_end(session_estimate(prog) * 3 + 20000);
    run_session_keep(K_HS_BUSY, h);
  endtask

  task automatic run_session_keep(kind_e kind, int h);
    int fmin = fall_min[h];
    int fmax = fall_max[h];
    cfg_t c;
    err_exp_t x;
    while (!rst_ni || busy_o) @(negedge clk);
    cov_kind[kind]++;
    s_kind = kind;
    c = rand_cfg(1'b0);
    c.pwr_timeout = TIMEOUT_W'(rnd_between(1, 3));
    prog = c;
    nx_errs.delete();
    x.code = ERR_HANDSHAKE_BUSY;
    nx_errs.push_back(x);
    refuse_percent = 0;
    issue_start(rand_source(), 1'b0, SRC_NONE);
    wait_session_end(20000);
    fall_min[h] = fmin;
    fall_max[h] = fmax;
  endtask

  function automatic kind_e pick_kind(int n);
    // Every kind early on, then weighted at random
    if (n < int'(K_KINDS)) return kind_e'(n);
    case (rnd_between(
        0, 21
    ))
      0, 1, 2, 3, 4: return K_PASS;
      5, 6:          return K_CONFIG;
      7:             return K_PWR_TO;
      8:             return K_QUIESCE_TO;
      9:             return K_HS_BUSY;
      10, 11, 12:    return K_ABORT;
      13:            return K_START_ABORT;
      14:            return K_WD_PRE;
      15:            return K_GRANT_PAUSE;
      16:            return K_GRANT_TO;
      17:            return K_RESET_TO;
      18:            return K_RST;
      19, 20:        return K_PARITY;
      default:       return chance(20) ? K_WD_LOOP : K_PASS;
    endcase
  endfunction

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    static int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    rnd_seed(64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hD1B5_4A32_D192_ED03));
    $display("tb_amb_seq: seed %0d, CHAINS %0d, PRPG_W %0d, INTERVALS %0d, SE_PIPE %0d", seed, CHAINS,
             PRPG_W, INTERVALS, SE_PIPE);

    cfg_i = '0;
    cmd_i = '0;
    prog = '0;
    s_cfg = '0;
    ack_port = '0;
    for (int h = 0; h < 3; h++) begin
      hs_count[h] = 0;
      hs_complete[h] = 1'b1;
      hs_seen_high[h] = 1'b0;
    end
    refuse_percent = 0;
    withdraw_tick = NEVER;
    last_refuse_cmd = NEVER;
    config_alone = -1;
    s_done = 1'b1;
    s_killed = 1'b0;
    session_clear();
    default_knobs();

    rst_ni = 1'b0;
    cycles(4);
    check_reset_state();
    rst_ni = 1'b1;
    cycles(2);

    // Grant withdrawn at each cycle around a late prefetch
    for (int offset = -3; offset <= LATE_READY + 2; offset++) begin
      run_grant_late(offset);
      if (errors != 0) finish_test();
    end
    if (cov_late_withdraw == 0 || cov_late_regrant == 0) begin
      fail($sformatf("grant withdrawn %0d and returned %0d times while a late load waited",
                     cov_late_withdraw, cov_late_regrant));
    end

    // Replays that end below P in launch-on-shift
    run_replay_sweep();
    if (errors != 0) finish_test();

    for (int n = 0; n < int'(SESSIONS); n++) begin
      kind_e kind;
      kind = pick_kind(n);
      if (kind == K_HS_BUSY) begin
        run_hs_busy();
      end else begin
        run_session(kind, chance(30));
      end
      if (errors != 0) break;
    end
    if (errors != 0) finish_test();

    // Abort at each cycle around the close of a load
    run_stop_sweep();
    if (errors != 0) finish_test();

    run_config_sweep();
    if (errors != 0) finish_test();
    wait_idle(1'b0);
    cycles(200);

    // The checks above must have run on every case
    for (int k = 0; k < int'(K_KINDS); k++) begin
      kind_e kind;
      kind = kind_e'(k);
      if (cov_kind[k] == 0) fail($sformatf("kind %s never ran", kind.name()));
    end
    if (SESSIONS >= 200) begin
      for (int m = 0; m < MODES; m++) begin
        for (int d = 0; d < 4; d++) begin
          if (cov_overhead[m][d] == 0 && (m != MODE_LOS || SE_PIPE >= 1)) begin
            fail($sformatf("no overhead check in capture mode %0d at divider %0d", m, d));
          end
        end
      end
      for (int s = 1; s < 4; s++) begin
        if (cov_refused[s] == 0) fail($sformatf("no refused start from source %0d", s));
      end
      for (int p = 0; p < int'(AB_KINDS); p++) begin
        abort_phase_e phase;
        phase = abort_phase_e'(p);
        if (cov_abort[p] == 0) fail($sformatf("no abort in phase %s", phase.name()));
      end
      for (int v = 0; v < 3; v++) begin
        if (cov_halt_variant[v] == 0) fail($sformatf("no halted variant %0d", v));
      end
      // Room runs short only at a second interval end of a session
      if (cov_hold_word == 0 || (cov_hold_room == 0 && INTERVALS > 1) || cov_hold_first == 0) begin
        fail("no tick held for a word, for signature room or at the start of a load");
      end
      if (SE_PIPE >= 1 && (cov_commit_word == 0 || (cov_commit_room == 0 && INTERVALS > 1))) begin
        fail("no tick held for the words or the room of committed ticks");
      end
      if (cov_split == 0 || cov_warm == 0 || cov_pause == 0 || cov_stall == 0) begin
        fail("split, warm-up, pause or stall never exercised");
      end
      if (cov_reseed_last == 0) fail("no reseed on an interval's last pattern");
      if (cov_hs_waited == 0) fail("no start that waited for a completing handshake");
      if (cov_abort_drain == 0) fail("no abort in the drain");
      if (cov_collide == 0) fail("no refused start in the cycle of a session error");
      for (int k = 0; k < 24; k++) begin
        if (cov_config[k] == 0 && config_reachable(k)) begin
          fail($sformatf("configuration check %0d never reported", k));
        end
      end
      if (cov_timed_abort == 0) fail("no abort timed to idle");
      for (int p = 0; p < int'(PA_KINDS); p++) begin
        parity_phase_e phase;
        phase = parity_phase_e'(p);
        if (cov_parity[p] == 0) fail($sformatf("no parity report in phase %s", phase.name()));
      end
      if (cov_parity_capture == 0) fail("no parity report inside a capture window");
      if (cov_result[RESULT_PASS] == 0 || cov_result[RESULT_FAIL] == 0 ||
          cov_result[RESULT_INCOMPLETE] == 0) begin
        fail("not every result kind posted");
      end
    end
    if (refusals.size() != 0) fail("refused starts never logged");
    finish_test();
  end

  // rst_ni clears every control state, also state that is reloaded before use
  task automatic check_reset_state();
    if (u_dut.state_q != SEQ_IDLE || u_dut.posted_q || u_dut.u_loop.active_q ||
        u_dut.u_loop.done_q || u_dut.u_loop.left_q != '0 || u_dut.u_loop.warm_left_q != '0 ||
        u_dut.u_loop.inner_q || u_dut.u_loop.pending_q || u_dut.u_loop.issued_q ||
        u_dut.u_loop.committed_q || u_dut.u_loop.closing_q) begin
      fail("control state not cleared by rst_ni");
    end
  endtask

  task automatic finish_test();
    $display("tb_amb_seq: %0d cycles, results pass %0d fail %0d incomplete %0d", cyc,
             cov_result[RESULT_PASS], cov_result[RESULT_FAIL], cov_result[RESULT_INCOMPLETE]);
    $display("tb_amb_seq: aborts idle %0d pre %0d loop %0d steps %0d post %0d, refusals %0d",
             cov_abort[AB_IDLE], cov_abort[AB_PRE], cov_abort[AB_LOOP], cov_abort[AB_STEPS],
             cov_abort[AB_POST], cov_refused[1] + cov_refused[2] + cov_refused[3]);
    $display("tb_amb_seq: parity reports ignored %0d check %0d pre %0d loop %0d drain %0d capture %0d",
             cov_parity[PA_IGNORED], cov_parity[PA_CHECK], cov_parity[PA_PRE], cov_parity[PA_LOOP],
             cov_parity[PA_DRAIN], cov_parity_capture);
    $display("tb_amb_seq: held ticks word %0d room %0d first %0d, committed word %0d room %0d",
             cov_hold_word, cov_hold_room, cov_hold_first, cov_commit_word, cov_commit_room);
    $display("tb_amb_seq: grant withdrawn %0d and returned %0d times while a late load waited",
             cov_late_withdraw, cov_late_regrant);
    $display("tb_amb_seq: launch-on-shift replays ended below P at d = 1, 2, 4, 8: %0d %0d %0d %0d",
             cov_replay_end[0], cov_replay_end[1], cov_replay_end[2], cov_replay_end[3]);
    for (int final_unload = 0; final_unload < 2; final_unload++) begin
      $display("tb_amb_seq: aborts with a close pending in %0s at d = 1, 2, 4, 8: %0d %0d %0d %0d",
               (final_unload != 0) ? "the final unload" : "load 0",
               cov_stop_closing[final_unload][0], cov_stop_closing[final_unload][1],
               cov_stop_closing[final_unload][2], cov_stop_closing[final_unload][3]);
    end
    if (errors == 0) begin
      $display("PASS amb_seq");
      $finish;
    end else begin
      $display("FAIL amb_seq");
      $fflush();
      $fatal(1);
    end
  endtask

endmodule
