// ============================================================================
// amb_seq.sv : session sequencer
// ============================================================================

module amb_seq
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
  parameter int unsigned STORE_WORDS = 512
) (
  input logic clk_i,
  /* verilator lint_off SYNCASYNCNET */  // assertions also sample the reset in disable iff
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Shadow configuration and commands
  /* verilator lint_off UNUSEDSIGNAL */  // capture and shaper fields belong to other units
  input cfg_t cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input cmd_t cmd_i,

  // PMU and tile handshakes, acknowledges already synchronized
  output logic pwr_req_o,
  input  logic pwr_grant_i,
  output logic quiesce_req_o,
  input  logic quiesce_ack_i,
  output logic tile_reset_req_o,
  input  logic tile_reset_ack_i,
  output logic isolate_o,
  output logic test_mode_o,

  // Register file
  output logic busy_o,
  output logic shadow_load_o,

  // Pattern loop
  output load_ctl_t   load_ctl_o,
  output tick_t       tick_o,
  output logic        abort_o,
  output logic        scan_on_o,
  output logic        loop_run_o,
  output logic        occ_start_o,
  input  logic        occ_done_i,
  input  logic        prpg_ready_i,
  input  logic        xmask_ready_i,
  input  logic        word_ready_i,
  input  logic        sig_room_i,
  input  logic        misr_idle_i,
  /* verilator lint_off UNUSEDSIGNAL */  // the interval number is for the status unit
  input  sig_report_t sig_report_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Status
  output logic                         start_accepted_o,
  output source_e                      start_source_o,
  output logic                         refused_o,
  output logic                         refused_sm_o,
  output err_report_t                  err_report_o,
  output result_post_t                 result_post_o,
  output logic                         stall_o,
  output logic                         halted_o,
  output logic                         paused_o,
  output seq_state_e                   state_o,
  output logic         [PATTERN_W-1:0] pattern_o,
  output logic         [  INDEX_W-1:0] interval_o
);

  `include "amb_assert.svh"

  // ==========================================================================
  // Build constants
  // ==========================================================================

  localparam int unsigned SW = words_of(PRPG_W);
  localparam int unsigned MW = words_of(MISR_W);
  localparam int unsigned CW = words_of(CHAINS);
  localparam int unsigned CHAN_LIMIT = (CHANNELS < PRPG_W - 16) ? CHANNELS : PRPG_W - 16;

  localparam int unsigned REGION_W = 20;
  localparam int unsigned WAIT_PRE_W = $clog2(TIMEOUT_UNIT);
  localparam int unsigned WD_PRE_W = $clog2(WATCHDOG_UNIT);
  localparam int unsigned WD_SEG_W = 8;
  localparam int unsigned WD_SEGS = WATCHDOG_W / WD_SEG_W;
  localparam int unsigned CHECKS = 18;
  localparam int unsigned CHECK_STEP_W = 3;
  localparam int unsigned DETAIL_W = $bits(err_report_o.detail);

  localparam logic [REGION_W-1:0] STORE_END = REGION_W'(STORE_WORDS);
  localparam logic [MAX_GROUPS-1:0] GROUPS_PRESENT = MAX_GROUPS'((1 << GROUPS) - 1);
  localparam logic [CHECK_STEP_W-1:0] CHECK_DECIDE = 3'd4;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  seq_state_e                  state_d;
  seq_state_e                  state_q;
  source_e                     source_q;
  logic                        isolate_d;
  logic                        isolate_q;
  logic                        test_mode_d;
  logic                        test_mode_q;
  logic                        scan_on_d;
  logic                        scan_on_q;
  logic                        occ_start_d;
  logic                        occ_start_q;
  logic                        abort_d;
  logic                        abort_q;
  logic                        early_d;
  logic                        early_q;
  logic                        posted_d;
  logic                        posted_q;
  logic                        fail_d;
  logic                        fail_q;
  logic         [ COUNT_W-1:0] reports_d;
  logic         [ COUNT_W-1:0] reports_q;
  logic                        abort_held_q;
  source_e                     abort_held_source_q;
  logic                        shadow_load_q;
  logic                        start_accepted_q;
  logic                        refused_q;
  logic                        refused_sm_q;
  logic                        stall_d;
  logic                        stall_q;
  err_report_t                 err_d;
  err_report_t                 err_q;
  err_report_t                 held_d;
  err_report_t                 held_q;
  result_post_t                result_d;
  result_post_t                result_q;

  logic                        accept;
  logic                        refuse;
  logic                        pre_iso;
  logic                        post_iso;
  logic                        live;
  logic                        abort_cmd;
  source_e                     abort_source;
  logic                        grant_expire;
  logic                        abort_start;
  logic                        abort_out;
  logic                        run;
  logic                        begin_loop;
  logic                        post;
  logic                        err_valid;
  err_code_e                   err_code;
  logic         [DETAIL_W-1:0] err_detail;
  logic         [DETAIL_W-1:0] load_number;

  logic                        pwr_need;
  logic                        quiesce_need;
  logic                        reset_need;
  logic                        pwr_acked;
  logic                        quiesce_acked;
  logic                        reset_acked;
  logic                        pwr_idle;
  logic                        quiesce_idle;
  logic                        reset_idle;

  load_ctl_t                   load_ctl;
  tick_t                       tick;
  logic                        issued;
  logic                        slot_end;
  logic                        tick_held;
  logic                        loop_run;

  // ==========================================================================
  // Handshake agents
  // ==========================================================================

  assign pwr_need = state_q inside {SEQ_PWR_WAIT, SEQ_QUIESCE, SEQ_ISOLATE, SEQ_INIT, SEQ_LOAD,
                                    SEQ_CAPTURE, SEQ_BOUNDARY, SEQ_PAUSE, SEQ_DRAIN, SEQ_ABORT,
                                    SEQ_TEST_OFF, SEQ_RESET_WAIT, SEQ_RESET_HALT};

  assign quiesce_need = state_q inside {SEQ_QUIESCE, SEQ_ISOLATE, SEQ_INIT, SEQ_LOAD, SEQ_CAPTURE,
                                        SEQ_BOUNDARY, SEQ_PAUSE, SEQ_DRAIN, SEQ_ABORT, SEQ_TEST_OFF,
                                        SEQ_RESET_WAIT, SEQ_RESET_HALT};

  // The reset request falls at the same edge as isolate_o
  assign reset_need = (state_q inside {SEQ_TEST_OFF, SEQ_RESET_WAIT, SEQ_RESET_HALT}) &&
                      !reset_acked;

  amb_hs4 u_pwr_hs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .need_i (pwr_need),
    .ack_i  (pwr_grant_i),
    .req_o  (pwr_req_o),
    .acked_o(pwr_acked),
    .idle_o (pwr_idle)
  );

  amb_hs4 u_quiesce_hs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .need_i (quiesce_need),
    .ack_i  (quiesce_ack_i),
    .req_o  (quiesce_req_o),
    .acked_o(quiesce_acked),
    .idle_o (quiesce_idle)
  );

  amb_hs4 u_reset_hs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .need_i (reset_need),
    .ack_i  (tile_reset_ack_i),
    .req_o  (tile_reset_req_o),
    .acked_o(reset_acked),
    .idle_o (reset_idle)
  );

  // ==========================================================================
  // Configuration check
  // ==========================================================================

  // Four steps after the shadow copy: mask list size, region ends, check
  // flags, first failure. The pipeline runs freely because cfg_i only
  // changes at the shadow copy.
  logic   [CHECK_STEP_W-1:0] check_step_q;
  logic   [    REGION_W-1:0] pmask_words_q;
  logic   [    REGION_W-1:0] seed_end_q;
  logic   [    REGION_W-1:0] gold_end_q;
  logic   [    REGION_W-1:0] dump_end_q;
  logic   [    REGION_W-1:0] smask_end_q;
  logic   [    REGION_W-1:0] pmask_end_q;
  logic   [    REGION_W-1:0] stream_end_q;
  logic   [      CHECKS-1:0] check_fail_d;
  logic   [      CHECKS-1:0] check_fail_q;
  logic                      check_bad;
  check_e                    check_first;
  logic                      k_bad;

  always_comb begin
    k_bad = 1'b0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (cfg_i.k[g] > K_W'(MAX_K)) begin
        k_bad = 1'b1;
      end
    end
  end

  always_comb begin
    check_fail_d = '0;
    check_fail_d[CHECK_LENGTH] = (cfg_i.length < LEN_W'(16)) || (cfg_i.length > LEN_W'(MAX_LEN));
    check_fail_d[CHECK_HOLD] = cfg_i.hold > CHAIN_W'(CHAINS / 2);
    check_fail_d[CHECK_STRIDE] = (cfg_i.hold != '0) &&
                                 ((cfg_i.stride == '0) || (cfg_i.stride > CHAIN_W'(CHAINS - 1)));
    check_fail_d[CHECK_K] = k_bad;
    check_fail_d[CHECK_INTERVAL_LEN] = cfg_i.interval_length == '0;
    check_fail_d[CHECK_INTERVALS] = (cfg_i.intervals == '0) ||
                                    (cfg_i.intervals > COUNT_W'(INTERVALS));
    check_fail_d[CHECK_SEED_COUNT] = (cfg_i.seed_count == '0) ||
                                     (cfg_i.seed_count > COUNT_W'(SEEDS));
    check_fail_d[CHECK_SEED_REGION] = seed_end_q > STORE_END;
    check_fail_d[CHECK_GOLD_REGION] = gold_end_q > STORE_END;
    check_fail_d[CHECK_DUMP_REGION] = cfg_i.dump_enable && (dump_end_q > STORE_END);
    check_fail_d[CHECK_SMASK_REGION] = cfg_i.static_mask_enable && (smask_end_q > STORE_END);
    check_fail_d[CHECK_PMASK_REGION] = cfg_i.pattern_mask_enable && (pmask_end_q > STORE_END);
    check_fail_d[CHECK_SETTLE] = cfg_i.settle == '0;
    check_fail_d[CHECK_GROUPS] = (cfg_i.group_enable & GROUPS_PRESENT) == '0;
    check_fail_d[CHECK_POLY] = !cfg_i.poly[PRPG_W-1];
    check_fail_d[CHECK_CHANNELS] = cfg_i.topup &&
                                   ((cfg_i.channels == '0) ||
                                    (cfg_i.channels > CHANNEL_W'(CHAN_LIMIT)));
    check_fail_d[CHECK_STREAM] = cfg_i.topup && cfg_i.stream_from_store &&
                                 ((cfg_i.stream_words == '0) || (stream_end_q > STORE_END));
    check_fail_d[CHECK_STREAM_DUMP] = cfg_i.topup && cfg_i.stream_from_store && cfg_i.dump_enable &&
                                      (REGION_W'(cfg_i.stream_base) < dump_end_q) &&
                                      (REGION_W'(cfg_i.dump_base) < stream_end_q);
  end

  // Lowest failing check wins
  always_comb begin
    check_bad   = check_fail_q != '0;
    check_first = CHECK_LENGTH;
    for (int i = CHECKS - 1; i >= 0; i--) begin
      if (check_fail_q[i]) begin
        check_first = check_e'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_end_q    <= '0;
      gold_end_q    <= '0;
      dump_end_q    <= '0;
      smask_end_q   <= '0;
      pmask_end_q   <= '0;
      pmask_words_q <= '0;
      stream_end_q  <= '0;
      check_fail_q  <= '0;
    end else begin
      seed_end_q    <= REGION_W'(cfg_i.seed_base) + REGION_W'(cfg_i.seed_count) * REGION_W'(SW);
      gold_end_q    <= REGION_W'(cfg_i.gold_base) + REGION_W'(cfg_i.intervals) * REGION_W'(MW);
      dump_end_q    <= REGION_W'(cfg_i.dump_base) + REGION_W'(cfg_i.intervals) * REGION_W'(MW);
      smask_end_q   <= REGION_W'(cfg_i.smask_base) + REGION_W'(CW);
      pmask_words_q <= REGION_W'(cfg_i.pmask_count) * REGION_W'(CW + 1);
      pmask_end_q   <= REGION_W'(cfg_i.pmask_base) + pmask_words_q;
      stream_end_q  <= REGION_W'(cfg_i.stream_base) + REGION_W'(cfg_i.stream_words);
      check_fail_q  <= check_fail_d;
    end
  end

  // ==========================================================================
  // Wait timer and watchdog
  // ==========================================================================

  seq_state_e                                last_state_q;
  logic                                      entered;
  logic       [WAIT_PRE_W-1:0]               wait_pre_q;
  logic       [ TIMEOUT_W-1:0]               wait_units_q;
  logic       [ TIMEOUT_W-1:0]               wait_limit;
  logic                                      wait_hit;
  logic       [  WD_PRE_W-1:0]               wd_pre_q;
  logic       [   WD_SEGS-1:0][WD_SEG_W-1:0] wd_units_q;
  logic       [   WD_SEGS-2:0]               wd_carry_q;
  logic       [   WD_SEGS-1:0]               wd_step;
  logic                                      wd_hit_q;

  always_comb begin
    unique case (state_q)
      SEQ_HS_WAIT, SEQ_PWR_WAIT, SEQ_PAUSE: wait_limit = cfg_i.pwr_timeout;
      SEQ_QUIESCE:                          wait_limit = cfg_i.quiesce_timeout;
      SEQ_RESET_WAIT:                       wait_limit = cfg_i.reset_timeout;
      default:                              wait_limit = '0;
    endcase
  end

  // Every state starts a fresh wait in its first cycle
  assign entered  = state_q != last_state_q;
  assign wait_hit = !entered && (wait_limit != '0) && (wait_units_q == wait_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_state_q <= SEQ_IDLE;
      wait_pre_q   <= '0;
      wait_units_q <= '0;
    end else if (entered) begin
      last_state_q <= state_q;
      wait_pre_q   <= '0;
      wait_units_q <= '0;
    end else begin
      wait_pre_q <= wait_pre_q + 1'b1;
      if (wait_pre_q == '1) begin
        wait_units_q <= wait_units_q + 1'b1;
      end
    end
  end

  // The watchdog count steps in bytes with a registered carry. A carry
  // ripples through in three cycles, well inside one unit, and the partial
  // values seen meanwhile were all passed earlier, so no early hit results.
  assign wd_step = {wd_carry_q, wd_pre_q == '1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_pre_q   <= '0;
      wd_units_q <= '0;
      wd_carry_q <= '0;
      wd_hit_q   <= 1'b0;
    end else if (state_q == SEQ_IDLE) begin
      wd_pre_q   <= '0;
      wd_units_q <= '0;
      wd_carry_q <= '0;
      wd_hit_q   <= 1'b0;
    end else begin
      wd_pre_q <= wd_pre_q + 1'b1;
      for (int unsigned seg = 0; seg < WD_SEGS; seg++) begin
        if (wd_step[seg]) begin
          wd_units_q[seg] <= wd_units_q[seg] + 1'b1;
        end
      end
      for (int unsigned seg = 0; seg < WD_SEGS - 1; seg++) begin
        wd_carry_q[seg] <= wd_step[seg] && (wd_units_q[seg] == '1);
      end
      wd_hit_q <= (cfg_i.watchdog != '0) && (wd_units_q == cfg_i.watchdog);
    end
  end

  // ==========================================================================
  // Session control
  // ==========================================================================

  // The drain belongs to the closing steps, in which an abort or the watchdog
  // is ignored, so a session whose last load has ended always posts its verdict
  assign pre_iso = state_q inside {SEQ_CHECK, SEQ_HS_WAIT, SEQ_PWR_WAIT, SEQ_QUIESCE};
  assign post_iso = state_q inside {SEQ_ISOLATE, SEQ_INIT, SEQ_LOAD, SEQ_CAPTURE, SEQ_BOUNDARY,
                                    SEQ_PAUSE};
  assign live = pre_iso || post_iso;

  assign accept = cmd_i.start && (state_q == SEQ_IDLE);
  assign refuse = cmd_i.start && (state_q != SEQ_IDLE);

  // A start and an abort in one command abort the new session
  assign abort_cmd = cmd_i.abort || ((state_q == SEQ_CHECK) && abort_held_q);
  assign abort_source = cmd_i.abort ? cmd_i.abort_source : abort_held_source_q;

  assign grant_expire = (state_q == SEQ_PAUSE) && !pwr_acked && wait_hit;
  assign abort_start = post_iso && (abort_cmd || wd_hit_q || grant_expire);
  assign abort_out = abort_q || abort_start;

  assign load_number = load_ctl.pattern[DETAIL_W-1:0];

  // Channel source enable
  assign loop_run = state_q inside {SEQ_ISOLATE, SEQ_INIT, SEQ_LOAD, SEQ_CAPTURE, SEQ_BOUNDARY,
                                    SEQ_PAUSE};

  // Loop controls straight from state, an abort in the same cycle is masked
  // at the outputs and stops the loop one cycle later
  assign begin_loop = state_q == SEQ_ISOLATE;
  assign run = pwr_acked && issued &&
               (((state_q == SEQ_CAPTURE) && occ_done_i) ||
                (state_q inside {SEQ_BOUNDARY, SEQ_PAUSE}));

  always_comb begin
    state_d     = state_q;
    isolate_d   = isolate_q;
    test_mode_d = test_mode_q;
    scan_on_d   = scan_on_q;
    occ_start_d = 1'b0;
    abort_d     = abort_q;
    early_d     = early_q;
    posted_d    = posted_q;
    stall_d     = 1'b0;
    post        = 1'b0;
    err_valid   = 1'b0;
    err_code    = ERR_NONE;
    err_detail  = '0;

    if (live && (abort_cmd || wd_hit_q)) begin
      // Abort or watchdog, before isolation straight to the result
      early_d   = 1'b1;
      err_valid = 1'b1;
      if (abort_cmd) begin
        err_code   = ERR_ABORT;
        err_detail = DETAIL_W'(abort_source);
      end else begin
        err_code   = ERR_WATCHDOG;
        err_detail = load_number;
      end
      if (post_iso) begin
        state_d   = SEQ_ABORT;
        abort_d   = 1'b1;
        scan_on_d = 1'b0;
      end else begin
        state_d = SEQ_POST;
        post    = 1'b1;
      end
    end else begin
      unique case (state_q)
        SEQ_IDLE: begin
          if (accept) begin
            state_d  = SEQ_CHECK;
            early_d  = 1'b0;
            posted_d = 1'b0;
          end
        end

        // Start refused on the first failing check
        SEQ_CHECK: begin
          if (check_step_q == CHECK_DECIDE) begin
            if (check_bad) begin
              state_d    = SEQ_POST;
              post       = 1'b1;
              early_d    = 1'b1;
              err_valid  = 1'b1;
              err_code   = ERR_CONFIG;
              err_detail = DETAIL_W'(check_first);
            end else begin
              state_d = SEQ_HS_WAIT;
            end
          end
        end

        // Earlier handshakes still completing
        SEQ_HS_WAIT: begin
          if (pwr_idle && quiesce_idle && reset_idle) begin
            state_d = SEQ_PWR_WAIT;
          end else if (wait_hit) begin
            state_d   = SEQ_POST;
            post      = 1'b1;
            early_d   = 1'b1;
            err_valid = 1'b1;
            err_code  = ERR_HANDSHAKE_BUSY;
          end
        end

        SEQ_PWR_WAIT: begin
          if (pwr_acked) begin
            state_d = SEQ_QUIESCE;
          end else if (wait_hit) begin
            state_d   = SEQ_POST;
            post      = 1'b1;
            early_d   = 1'b1;
            err_valid = 1'b1;
            err_code  = ERR_PWR_TIMEOUT;
          end
        end

        SEQ_QUIESCE: begin
          if (quiesce_acked) begin
            state_d   = SEQ_ISOLATE;
            isolate_d = 1'b1;
          end else if (wait_hit) begin
            state_d   = SEQ_POST;
            post      = 1'b1;
            early_d   = 1'b1;
            err_valid = 1'b1;
            err_code  = ERR_QUIESCE_TIMEOUT;
          end
        end

        // Test mode one cycle after isolation, then session_start
        SEQ_ISOLATE: begin
          state_d     = SEQ_INIT;
          test_mode_d = 1'b1;
        end

        // Scan enable rises once load 0 is issued
        SEQ_INIT: begin
          if (issued) begin
            state_d   = SEQ_CAPTURE;
            scan_on_d = 1'b1;
          end
        end

        // Capture window or the initial settle
        SEQ_CAPTURE: begin
          if (occ_done_i) begin
            if (!pwr_acked) begin
              state_d = SEQ_PAUSE;
              stall_d = 1'b1;
            end else if (issued) begin
              state_d = SEQ_LOAD;
            end else begin
              state_d = SEQ_BOUNDARY;
              stall_d = 1'b1;
            end
          end
        end

        // Late prefetch
        SEQ_BOUNDARY: begin
          if (!pwr_acked) begin
            state_d = SEQ_PAUSE;
            stall_d = 1'b1;
          end else if (issued) begin
            state_d = SEQ_LOAD;
          end else begin
            stall_d = 1'b1;
          end
        end

        // Grant withdrawn
        SEQ_PAUSE: begin
          if (pwr_acked) begin
            if (issued) begin
              state_d = SEQ_LOAD;
            end else begin
              state_d = SEQ_BOUNDARY;
              stall_d = 1'b1;
            end
          end else if (wait_hit) begin
            state_d    = SEQ_ABORT;
            abort_d    = 1'b1;
            scan_on_d  = 1'b0;
            early_d    = 1'b1;
            err_valid  = 1'b1;
            err_code   = ERR_GRANT_TIMEOUT;
            err_detail = load_number;
          end else begin
            stall_d = 1'b1;
          end
        end

        SEQ_LOAD: begin
          if (slot_end) begin
            if (load_ctl.final_unload) begin
              state_d   = SEQ_DRAIN;
              scan_on_d = 1'b0;
            end else begin
              state_d     = SEQ_CAPTURE;
              occ_start_d = 1'b1;
            end
          end
        end

        // Last interval compared and dumped
        SEQ_DRAIN: begin
          if ((reports_q == cfg_i.intervals) && misr_idle_i) begin
            state_d     = SEQ_TEST_OFF;
            test_mode_d = 1'b0;
          end
        end

        SEQ_ABORT: begin
          state_d     = SEQ_TEST_OFF;
          test_mode_d = 1'b0;
        end

        SEQ_TEST_OFF: begin
          state_d = SEQ_RESET_WAIT;
        end

        SEQ_RESET_WAIT: begin
          if (reset_acked) begin
            state_d   = SEQ_RELEASE;
            isolate_d = 1'b0;
          end else if (wait_hit) begin
            state_d   = SEQ_RESET_HALT;
            early_d   = 1'b1;
            err_valid = 1'b1;
            err_code  = ERR_RESET_TIMEOUT;
            post      = !posted_q;
            posted_d  = 1'b1;
          end
        end

        // Only the acknowledge releases isolation, clear restarts the wait
        SEQ_RESET_HALT: begin
          if (reset_acked) begin
            state_d   = SEQ_RELEASE;
            isolate_d = 1'b0;
          end else if (cmd_i.clear) begin
            state_d = SEQ_RESET_WAIT;
          end
        end

        SEQ_RELEASE: begin
          state_d = posted_q ? SEQ_IDLE : SEQ_POST;
          post    = !posted_q;
          abort_d = posted_q ? 1'b0 : abort_q;
        end

        SEQ_POST: begin
          state_d = SEQ_IDLE;
          abort_d = 1'b0;
        end

        default: begin
          state_d = SEQ_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  logic sig_fail;

  assign sig_fail = sig_report_i.valid && sig_report_i.fail;

  always_comb begin
    fail_d    = fail_q || sig_fail;
    reports_d = reports_q + COUNT_W'(sig_report_i.valid);
    if (accept) begin
      fail_d    = 1'b0;
      reports_d = '0;
    end
  end

  always_comb begin
    result_d        = '0;
    result_d.valid  = post;
    result_d.source = source_q;
    result_d.early  = early_d;
    if (fail_d) begin
      result_d.result = RESULT_FAIL;
    end else if (early_d || (reports_d != cfg_i.intervals)) begin
      result_d.result = RESULT_INCOMPLETE;
    end else begin
      result_d.result = RESULT_PASS;
    end
    if (!post) begin
      result_d = '0;
    end
  end

  // ==========================================================================
  // Error reports
  // ==========================================================================

  // A refused start that meets a session error waits one cycle in held_q.
  // Session errors are at least 16 cycles apart, so one entry is enough.
  err_report_t refusal;
  err_report_t session_err;

  always_comb begin
    refusal            = '0;
    refusal.valid      = refuse;
    refusal.code       = ERR_START_REFUSED;
    refusal.source     = cmd_i.start_source;

    session_err        = '0;
    session_err.valid  = err_valid;
    session_err.code   = err_code;
    session_err.source = source_q;
    session_err.detail = err_detail;

    held_d             = held_q;
    if (err_valid) begin
      err_d = session_err;
      if (refuse) begin
        held_d = refusal;
      end
    end else if (held_q.valid) begin
      err_d  = held_q;
      held_d = refuse ? refusal : '0;
    end else begin
      err_d = refusal;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= SEQ_IDLE;
      source_q            <= SRC_NONE;
      isolate_q           <= 1'b0;
      test_mode_q         <= 1'b0;
      scan_on_q           <= 1'b0;
      occ_start_q         <= 1'b0;
      abort_q             <= 1'b0;
      early_q             <= 1'b0;
      posted_q            <= 1'b0;
      fail_q              <= 1'b0;
      reports_q           <= '0;
      abort_held_q        <= 1'b0;
      abort_held_source_q <= SRC_NONE;
      check_step_q        <= '0;
      shadow_load_q       <= 1'b0;
      start_accepted_q    <= 1'b0;
      refused_q           <= 1'b0;
      refused_sm_q        <= 1'b0;
      stall_q             <= 1'b0;
      err_q               <= '0;
      held_q              <= '0;
      result_q            <= '0;
    end else begin
      state_q          <= state_d;
      isolate_q        <= isolate_d;
      test_mode_q      <= test_mode_d;
      scan_on_q        <= scan_on_d;
      occ_start_q      <= occ_start_d;
      abort_q          <= abort_d;
      early_q          <= early_d;
      posted_q         <= posted_d;
      fail_q           <= fail_d;
      reports_q        <= reports_d;
      shadow_load_q    <= accept;
      start_accepted_q <= accept;
      refused_q        <= refuse;
      refused_sm_q     <= refuse && (cmd_i.start_source == SRC_SM);
      stall_q          <= stall_d || (tick_held && !abort_out);
      err_q            <= err_d;
      held_q           <= held_d;
      result_q         <= result_d;

      if (accept) begin
        source_q            <= cmd_i.start_source;
        abort_held_q        <= cmd_i.abort;
        abort_held_source_q <= cmd_i.abort_source;
      end else if (state_q != SEQ_CHECK) begin
        abort_held_q <= 1'b0;
      end

      if (state_q == SEQ_CHECK) begin
        check_step_q <= check_step_q + 1'b1;
      end else begin
        check_step_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Pattern loop
  // ==========================================================================

  amb_seq_loop #(
    .CHAINS(CHAINS),
    .PRPG_W(PRPG_W)
  ) u_loop (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg_i),
    .clear_i      (accept),
    .begin_i      (begin_loop),
    .run_i        (run),
    .stop_i       (abort_q),
    .prpg_ready_i (prpg_ready_i),
    .xmask_ready_i(xmask_ready_i),
    .word_ready_i (word_ready_i),
    .sig_room_i   (sig_room_i),
    .load_ctl_o   (load_ctl),
    .tick_o       (tick),
    .issued_o     (issued),
    .slot_end_o   (slot_end),
    .held_o       (tick_held)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // The abort reaches the datapath in its first cycle, so every pulse of the
  // loop is masked while abort_o is high. The loop itself stops one cycle
  // later on abort_q, which keeps the abort decode off its counter enables.
  always_comb begin
    load_ctl_o = load_ctl;
    tick_o     = tick;
    if (abort_out) begin
      load_ctl_o.session_start = 1'b0;
      load_ctl_o.load_start    = 1'b0;
      tick_o                   = '0;
    end
  end

  assign isolate_o        = isolate_q;
  assign test_mode_o      = test_mode_q;
  assign busy_o           = state_q != SEQ_IDLE;
  assign shadow_load_o    = shadow_load_q;
  assign abort_o          = abort_out;
  assign scan_on_o        = scan_on_q;
  assign loop_run_o       = loop_run;
  assign occ_start_o      = occ_start_q && !abort_out;
  assign start_accepted_o = start_accepted_q;
  assign start_source_o   = source_q;
  assign refused_o        = refused_q;
  assign refused_sm_o     = refused_sm_q;
  assign err_report_o     = err_q;
  assign result_post_o    = result_q;
  assign stall_o          = stall_q;
  assign halted_o         = state_q == SEQ_RESET_HALT;
  assign paused_o         = state_q == SEQ_PAUSE;
  assign state_o          = state_q;
  assign pattern_o        = load_ctl.pattern;
  assign interval_o       = load_ctl.interval;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic owed_q;
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q       <= 1'b0;
      reset_seen_q <= 1'b0;
    end else begin
      if (accept) begin
        owed_q <= 1'b1;
      end else if (result_q.valid) begin
        owed_q <= 1'b0;
      end
      if (accept) begin
        reset_seen_q <= 1'b0;
      end else if (reset_acked) begin
        reset_seen_q <= 1'b1;
      end
    end
  end

  logic state_legal;

  assign state_legal = state_q inside {SEQ_IDLE, SEQ_CHECK, SEQ_HS_WAIT, SEQ_PWR_WAIT, SEQ_QUIESCE,
                                       SEQ_ISOLATE, SEQ_INIT, SEQ_LOAD, SEQ_CAPTURE, SEQ_BOUNDARY,
                                       SEQ_PAUSE, SEQ_DRAIN, SEQ_TEST_OFF, SEQ_RESET_WAIT,
                                       SEQ_RESET_HALT, SEQ_RELEASE, SEQ_POST, SEQ_ABORT};

  `AMB_ASSERT(seq_state_legal, state_legal)
  `AMB_ASSERT(seq_test_mode_in_isolation, test_mode_o |-> isolate_o)
  `AMB_ASSERT(seq_scan_on_in_test_mode, scan_on_o |-> test_mode_o)
  `AMB_ASSERT(seq_isolate_held_until_reset_ack, (isolate_q && !isolate_d) |-> reset_acked)
  `AMB_ASSERT(seq_isolate_falls_after_ack_seen, $fell(isolate_o) |-> reset_seen_q)
  `AMB_ASSERT(seq_reset_req_only_isolated, tile_reset_req_o |-> isolate_o)
  `AMB_ASSERT(seq_isolate_only_with_power, $rose(isolate_o) |-> (pwr_req_o && quiesce_req_o))
  `AMB_ASSERT(seq_power_after_handshakes_idle, $rose(pwr_req_o) |-> $past(quiesce_idle && reset_idle))
  `AMB_ASSERT(seq_abort_stops_ticks, abort_o |-> !tick_o.tick)
  `AMB_ASSERT(seq_abort_stops_capture, abort_o |-> !occ_start_o)
  `AMB_ASSERT(seq_one_post_per_start, result_post_o.valid |-> owed_q)
  `AMB_ASSERT(seq_no_start_while_owed, accept |-> !owed_q)
  `AMB_ASSERT(seq_idle_only_when_posted, (state_q == SEQ_IDLE) |-> !owed_q)
  `AMB_ASSERT(seq_one_result_kind, result_post_o.valid |-> (result_post_o.result != RESULT_NONE))
  `AMB_ASSERT(seq_pass_never_early,
              (result_post_o.valid && result_post_o.result == RESULT_PASS) |-> !result_post_o.early)
  `AMB_ASSERT(seq_error_held_no_overflow, !(err_valid && refuse && held_q.valid))
  `AMB_ASSERT(seq_tick_only_in_load, tick_o.tick |-> (state_q == SEQ_LOAD))
  `AMB_ASSERT(seq_occ_start_with_scan_on, occ_start_o |-> scan_on_o)
  `AMB_ASSERT(seq_tick_in_loop_run, tick_o.tick |-> loop_run_o)
  `AMB_ASSERT(seq_stream_empty_reserved,
              !(err_report_o.valid && err_report_o.code == ERR_STREAM_EMPTY))
  `AMB_ASSERT(seq_loop_run_isolated, loop_run_o |-> isolate_o)
  `AMB_ASSERT_KNOWN(seq_state_known, state_q)
  `AMB_ASSERT_KNOWN(seq_ports_known, {pwr_req_o, quiesce_req_o, tile_reset_req_o, isolate_o,
                                    test_mode_o, abort_o, scan_on_o, occ_start_o})
  `AMB_ASSERT_KNOWN(seq_reports_known, {err_report_o, result_post_o})

  `AMB_COVER(seq_paused, state_q == SEQ_PAUSE)
  `AMB_COVER(seq_grant_timeout, grant_expire)
  `AMB_COVER(seq_abort_in_loop, abort_start && state_q == SEQ_LOAD)
  `AMB_COVER(seq_abort_before_isolate, live && !post_iso && abort_cmd)
  `AMB_COVER(seq_halted, state_q == SEQ_RESET_HALT)
  `AMB_COVER(seq_refusal_held, err_valid && refuse)
  `AMB_COVER(seq_late_load, state_q == SEQ_BOUNDARY)
  `AMB_COVER(seq_tick_held, tick_held && state_q == SEQ_LOAD)

endmodule
