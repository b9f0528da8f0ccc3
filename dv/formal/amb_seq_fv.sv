// ============================================================================
// amb_seq_fv.sv : formal harness of the session sequencer
// ============================================================================

module amb_seq_fv
  import amb_pkg::*;
#(
  parameter int unsigned CHAINS      = 8,
  parameter int unsigned MAX_LEN     = 16,
  parameter int unsigned PRPG_W      = 24,
  parameter int unsigned MISR_W      = 16,
  parameter int unsigned GROUPS      = 2,
  parameter int unsigned CHANNELS    = 2,
  parameter int unsigned SEEDS       = 1,
  parameter int unsigned INTERVALS   = 1,
  parameter int unsigned STORE_WORDS = 512,
  parameter int unsigned SE_PIPE     = 2
) (
  input logic                 clk_i,
  input logic                 topup_i,
  input logic [          1:0] divider_i,
  input logic                 los_i,
  input logic                 sig_unload_i,
  input logic                 double_pulse_i,
  input logic                 stagger_i,
  input logic [ NIBBLE_W-1:0] settle_i,
  input logic [TIMEOUT_W-1:0] reset_timeout_i,
  input logic [          1:0] interval_length_i,
  input logic                 start_i,
  input logic                 bisect_i,
  input logic                 abort_i,
  input logic                 clear_i,
  input logic                 pwr_grant_i,
  input logic                 quiesce_ack_i,
  input logic                 tile_reset_ack_i,
  input logic                 occ_done_i,
  input logic                 prpg_ready_i,
  input logic                 xmask_ready_i,
  input logic                 word_ready_i,
  input logic [          3:0] word_count_i,
  input logic                 sig_room_i,
  input logic                 misr_idle_i,
  input logic                 report_i,
  input logic                 report_fail_i,
  input logic                 replay_i,
  input logic                 replay_fail_i,
  input logic                 store_fail_i,
  input logic                 timing_fail_i,
  input logic                 shadow_fail_i
);

  // The tile acknowledges a reset within 16 cycles at the pins, plus two
  // synchronizer cycles. An abort command reaches the sequencer one cycle
  // after the request, so the 64-cycle limit leaves 63 from the command.
  localparam int unsigned ACK_BOUND = 18;
  localparam int unsigned ABORT_BOUND = 63;
  localparam int unsigned BOUND_W = 7;

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // A short legal session with every timeout but the tile reset fixed. The
  // capture proofs free the divider and the capture mode, the load-order
  // proof also one to four patterns, and the refusal proof a launch-on-shift
  // configuration that checks 18, 20 or 21 refuse.
  cfg_t                 cfg;
  logic                 topup_q;
  logic [TIMEOUT_W-1:0] reset_timeout_q;
  logic [          5:0] capture_q;
  logic [NIBBLE_W-1:0]  settle_q;
  logic [          1:0] interval_length_q;

  always_ff @(posedge clk_i) begin
    topup_q           <= topup_i;
    reset_timeout_q   <= reset_timeout_i;
    capture_q         <= {divider_i, los_i, sig_unload_i, double_pulse_i, stagger_i};
    settle_q          <= settle_i;
    interval_length_q <= interval_length_i;
  end

  always_comb begin
    cfg                 = '0;
    cfg.topup           = topup_i;
    cfg.length          = LEN_W'(16);
    cfg.settle          = NIBBLE_W'(1);
    cfg.group_enable    = MAX_GROUPS'(1);
    cfg.stride          = CHAIN_W'(1);
    cfg.interval_length = 16'd1;
    cfg.intervals       = COUNT_W'(1);
    cfg.seed_count      = COUNT_W'(1);
    cfg.channels        = CHANNEL_W'(1);
    cfg.pwr_timeout     = TIMEOUT_W'(1);
    cfg.quiesce_timeout = TIMEOUT_W'(1);
    cfg.reset_timeout   = reset_timeout_i;
    cfg.poly[PRPG_W-1]  = 1'b1;
    cfg.tp.phases       = TP_PHASE_W'(1);
    cfg.bisect_base     = STORE_AW'(16);
    cfg.pwr_units       = PWR_UNITS_W'(1);
    if (!init_q) assume (topup_i == topup_q && reset_timeout_i == reset_timeout_q);
    if (!init_q) begin
      assume ({divider_i, los_i, sig_unload_i, double_pulse_i, stagger_i} == capture_q);
      assume (settle_i == settle_q);
      assume (interval_length_i == interval_length_q);
    end
`ifdef CHECK_NO_HOLD_AFTER_CLOSE
    cfg.divider         = divider_i;
    cfg.launch_on_shift = los_i;
    cfg.sig_unload      = sig_unload_i;
`endif
`ifdef CHECK_NO_SHIFT_BEFORE_LOAD
    cfg.divider         = divider_i;
    cfg.launch_on_shift = los_i;
    cfg.sig_unload      = sig_unload_i;
    cfg.interval_length = 16'(interval_length_i) + 16'd1;
`endif
`ifdef CHECK_REFUSAL_QUIET
    cfg.divider         = divider_i;
    cfg.launch_on_shift = 1'b1;
    cfg.double_pulse    = double_pulse_i;
    cfg.stagger         = stagger_i;
    cfg.settle          = settle_i;
    assume (settle_i != '0 && (double_pulse_i || stagger_i || 32'(settle_i) > SE_PIPE));
`endif
  end

  cmd_t cmd;

  always_comb begin
    cmd              = '0;
    cmd.start        = start_i;
    cmd.start_source = start_i ? SRC_APB : SRC_NONE;
    cmd.abort        = abort_i;
    cmd.abort_source = abort_i ? SRC_APB : SRC_NONE;
    cmd.clear        = clear_i;
    cmd.bisect        = bisect_i;
    cmd.bisect_source = bisect_i ? SRC_APB : SRC_NONE;
`ifdef CHECK_NO_HOLD_AFTER_CLOSE
    assume (!bisect_i);
`endif
  end

  // The channel word buffer as amb_decomp counts it
  always_comb begin
    assume (word_ready_i == (word_count_i != '0));
    assume (word_count_i <= 4'd8);
  end

  sig_report_t sig_report;
  replay_sig_t replay_sig;

  // Parity reports in any cycle, a store report from one reader and the two
  // shadow compares
  parity_err_t [READERS-1:0] store_err;
  reg_parity_t               shadow_parity;

  always_comb begin
    store_err                   = '0;
    store_err[READER_SEED]      = '{valid: store_fail_i, detail: 16'h2000};
    shadow_parity               = '{fail: shadow_fail_i, index: 8'h21};
  end

  // The MISR of a replay answers pass or fail in any cycle
  always_comb begin
    replay_sig              = '0;
    replay_sig.valid        = replay_i;
    replay_sig.signature[0] = replay_fail_i;
  end

  always_comb begin
    sig_report       = '0;
    sig_report.valid = report_i;
    sig_report.fail  = report_fail_i;
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic                         pwr_req;
  logic                         quiesce_req;
  logic                         tile_reset_req;
  logic                         isolate;
  logic                         test_mode;
  logic                         test_mode_next;
  logic                         busy;
  logic                         shadow_load;
  load_ctl_t                    load_ctl;
  tick_t                        tick;
  logic                         abort;
  logic                         scan_on;
  logic                         loop_run;
  logic                         occ_start;
  logic                         start_accepted;
  source_e                      start_source;
  logic                         refused;
  logic                         refused_sm;
  err_report_t                  err_report;
  result_post_t                 result_post;
  logic                         stall;
  logic                         halted;
  logic                         paused;
  seq_state_e                   state;
  logic         [PATTERN_W-1:0] pattern;
  logic         [  INDEX_W-1:0] interval;
  logic                         bisect_run;
  bisect_result_t               bisect_result;
  logic                         bisect_post;
  logic                         parity_stop;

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
    .SE_PIPE    (SE_PIPE)
  ) u_seq (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .cmd_i           (cmd),
    .program_parity_i('0),
    .pwr_req_o       (pwr_req),
    .pwr_grant_i     (pwr_grant_i),
    .quiesce_req_o   (quiesce_req),
    .quiesce_ack_i   (quiesce_ack_i),
    .tile_reset_req_o(tile_reset_req),
    .tile_reset_ack_i(tile_reset_ack_i),
    .isolate_o       (isolate),
    .test_mode_o     (test_mode),
    .test_mode_next_o(test_mode_next),
    .busy_o          (busy),
    .shadow_load_o   (shadow_load),
    .load_ctl_o      (load_ctl),
    .tick_o          (tick),
    .abort_o         (abort),
    .scan_on_o       (scan_on),
    .loop_run_o      (loop_run),
    .occ_start_o     (occ_start),
    .occ_done_i      (occ_done_i),
    .prpg_ready_i    (prpg_ready_i),
    .xmask_ready_i   (xmask_ready_i),
    .word_ready_i    (word_ready_i),
    .word_count_i    (word_count_i),
    .sig_room_i      (sig_room_i),
    .misr_idle_i     (misr_idle_i),
    .sig_report_i    (sig_report),
    .replay_sig_i    (replay_sig),
    .store_err_i          (store_err),
    .shadow_timing_fail_i (timing_fail_i),
    .shadow_timing_index_i(8'h20),
    .shadow_parity_i      (shadow_parity),
    .parity_stop_o        (parity_stop),
    .start_accepted_o(start_accepted),
    .start_source_o  (start_source),
    .refused_o       (refused),
    .refused_sm_o    (refused_sm),
    .err_report_o    (err_report),
    .result_post_o   (result_post),
    .stall_o         (stall),
    .halted_o        (halted),
    .paused_o        (paused),
    .state_o         (state),
    .pattern_o       (pattern),
    .interval_o      (interval),
    .bisect_run_o    (bisect_run),
    .bisect_result_o (bisect_result),
    .bisect_post_o   (bisect_post)
  );

  // The dumps in flight end before the sequencer looks again
  always_comb begin
    if (parity_stop && state == SEQ_DRAIN) assume (misr_idle_i);
  end

  // ==========================================================================
  // Handshake partners
  // ==========================================================================

  // Four-phase partners: an acknowledge rises only while its request is high
  // and falls only while it is low. The tile answers a reset request within
  // ACK_BOUND cycles.
  logic               pwr_req_q;
  logic               quiesce_req_q;
  logic               reset_req_q;
  logic               pwr_grant_q;
  logic               quiesce_ack_q;
  logic               reset_ack_q;
  logic [BOUND_W-1:0] reset_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      pwr_req_q     <= 1'b0;
      quiesce_req_q <= 1'b0;
      reset_req_q   <= 1'b0;
      pwr_grant_q   <= 1'b0;
      quiesce_ack_q <= 1'b0;
      reset_ack_q   <= 1'b0;
      reset_wait_q  <= '0;
    end else begin
      pwr_req_q     <= pwr_req;
      quiesce_req_q <= quiesce_req;
      reset_req_q   <= tile_reset_req;
      pwr_grant_q   <= pwr_grant_i;
      quiesce_ack_q <= quiesce_ack_i;
      reset_ack_q   <= tile_reset_ack_i;
      if (tile_reset_req && !tile_reset_ack_i) begin
        if (reset_wait_q != '1) reset_wait_q <= reset_wait_q + BOUND_W'(1);
      end else begin
        reset_wait_q <= '0;
      end
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!pwr_grant_i && !quiesce_ack_i && !tile_reset_ack_i);
    end else begin
      if (!pwr_req_q) assume (!pwr_grant_i || pwr_grant_q);
      if (pwr_req_q) assume (pwr_grant_i || !pwr_grant_q);
      if (!quiesce_req_q) assume (!quiesce_ack_i || quiesce_ack_q);
      if (quiesce_req_q) assume (quiesce_ack_i || !quiesce_ack_q);
      if (!reset_req_q) assume (!tile_reset_ack_i || reset_ack_q);
      if (reset_req_q) assume (tile_reset_ack_i || !reset_ack_q);
      if (32'(reset_wait_q) >= ACK_BOUND) assume (tile_reset_ack_i);
    end
  end

  // ==========================================================================
  // Abort bound
  // ==========================================================================

  // Cycles since an abort command that found a session or a run going, or
  // since a parity error ended one. An abort in the drain of a session
  // belongs to the closing steps and is ignored. In a run's drain it is taken
  // until the sequencer marks the run complete, between replays and in the
  // first cycles after the last replay alike. A parity error in the drain of
  // a session still stops the compares, and the MISR is taken as idle once
  // they stop.
  logic               session_live;
  logic               aborting_q;
  logic [BOUND_W-1:0] abort_age_q;

  assign session_live = state inside {SEQ_CHECK, SEQ_HS_WAIT, SEQ_PWR_WAIT, SEQ_QUIESCE,
                                      SEQ_ISOLATE, SEQ_INIT, SEQ_LOAD, SEQ_CAPTURE,
                                      SEQ_BOUNDARY, SEQ_PAUSE} ||
                        (bisect_run && state == SEQ_DRAIN && !u_seq.complete);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      aborting_q  <= 1'b0;
      abort_age_q <= '0;
    end else if (aborting_q) begin
      if (state == SEQ_IDLE) aborting_q <= 1'b0;
      if (abort_age_q != '1) abort_age_q <= abort_age_q + BOUND_W'(1);
    end else if ((abort_i && session_live) || u_seq.parity_act) begin
      aborting_q  <= 1'b1;
      abort_age_q <= BOUND_W'(1);
    end
  end

`ifdef CHECK_ABORT_TO_IDLE
  abort_to_idle :
  assert property (@(posedge clk_i)
      !(rst_n && aborting_q && state != SEQ_IDLE) || 32'(abort_age_q) < ABORT_BOUND);

`ifndef FORMAL_NO_STEPS
  // Steps of the abort path, which make the bound provable by induction. The
  // reset handshake is idle during a session and requesting while the
  // sequencer waits for the acknowledge.
  logic       isolated;
  logic       reset_waiting;
  logic [1:0] reset_hs_state;

  assign isolated       = state inside {SEQ_PWR_WAIT, SEQ_QUIESCE, SEQ_ISOLATE, SEQ_INIT, SEQ_LOAD,
                                        SEQ_CAPTURE, SEQ_BOUNDARY, SEQ_PAUSE, SEQ_DRAIN, SEQ_ABORT,
                                        SEQ_TEST_OFF};
  assign reset_waiting = state inside {SEQ_RESET_WAIT, SEQ_RESET_HALT};
  assign reset_hs_state = u_seq.u_wait.u_reset_hs.state_q;

  abort_step_isolated :
  assert property (@(posedge clk_i)
      !(rst_n && isolated) || (reset_hs_state == 2'd0 && !tile_reset_req && !reset_ack_q));
  abort_step_reset_wait :
  assert property (@(posedge clk_i)
      !(rst_n && reset_waiting) || (reset_hs_state == 2'd1 && tile_reset_req));
  abort_step_ack_bound :
  assert property (@(posedge clk_i) !rst_n || 32'(reset_wait_q) <= ACK_BOUND);
  abort_step_left_session :
  assert property (@(posedge clk_i) !(rst_n && aborting_q) || !(session_live || state == SEQ_DRAIN));
  abort_step_age :
  assert property (@(posedge clk_i)
      !(rst_n && aborting_q) ||
      ((state != SEQ_ABORT || abort_age_q == BOUND_W'(1)) &&
       (state != SEQ_TEST_OFF || abort_age_q <= BOUND_W'(2)) &&
       (!reset_waiting || abort_age_q <= BOUND_W'(3) + reset_wait_q) &&
       (state != SEQ_RELEASE || 32'(abort_age_q) <= ACK_BOUND + 4) &&
       (state != SEQ_POST || 32'(abort_age_q) <= ACK_BOUND + 5) &&
       (state != SEQ_IDLE || 32'(abort_age_q) <= ACK_BOUND + 6)));
`endif
`endif

  // ==========================================================================
  // Requests held until acknowledged
  // ==========================================================================

  logic [2:0] requests;
  logic [2:0] acks;
  logic [2:0] requests_q;
  logic [2:0] seen_q;

  assign requests = {pwr_req, quiesce_req, tile_reset_req};
  assign acks     = {pwr_grant_i, quiesce_ack_i, tile_reset_ack_i};

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      requests_q <= '0;
      seen_q     <= '0;
    end else begin
      requests_q <= requests;
      seen_q     <= requests & (seen_q | acks);
    end
  end

`ifdef CHECK_REQ_HELD_UNTIL_ACK
  req_held_until_ack :
  assert property (@(posedge clk_i) !rst_n || ((requests_q & ~requests & ~seen_q) == '0));
`endif

  // ==========================================================================
  // No tick held back once the window or the session end has started
  // ==========================================================================

  // From occ_start or the fall of scan_on up to the load's last tick the
  // sequencer stays in LOAD, where stall_o reports only held ticks, one cycle
  // after the hold.
  logic scan_on_q;
  logic closing_q;
  logic closing;

  assign closing = occ_start || (scan_on_q && !scan_on && !abort) || closing_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      scan_on_q <= 1'b0;
      closing_q <= 1'b0;
    end else begin
      scan_on_q <= scan_on;
      closing_q <= closing && !tick.last && !abort && (state == SEQ_LOAD);
    end
  end

`ifdef CHECK_NO_HOLD_AFTER_CLOSE
  no_hold_after_close :
  assert property (@(posedge clk_i) !(rst_n && closing && stall));
`endif

  // ==========================================================================
  // A refused start raises nothing
  // ==========================================================================

`ifdef CHECK_REFUSAL_QUIET
  refusal_quiet :
  assert property (@(posedge clk_i)
      !(rst_n && (pwr_req || quiesce_req || tile_reset_req || isolate || test_mode || scan_on ||
                  loop_run || occ_start || tick.tick || load_ctl.session_start)));
`endif

  // ==========================================================================
  // No shifting tick before the first load of a session
  // ==========================================================================

  logic loaded_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (abort || !test_mode_next) begin
      loaded_q <= 1'b0;
    end else if (load_ctl.load_start) begin
      loaded_q <= 1'b1;
    end
  end

`ifdef CHECK_NO_SHIFT_BEFORE_LOAD
  no_shift_before_load :
  assert property (@(posedge clk_i) !(rst_n && tick.tick && !tick.warmup) || loaded_q);
`endif

endmodule
