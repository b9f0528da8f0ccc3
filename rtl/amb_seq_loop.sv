// ============================================================================
// amb_seq_loop.sv : pattern-loop counters and shift tick generator
// ============================================================================

module amb_seq_loop
  import amb_pkg::*;
#(
  parameter int unsigned CHAINS  = 256,
  parameter int unsigned PRPG_W  = 64,
  parameter int unsigned SE_PIPE = 2
) (
  input logic clk_i,
  /* verilator lint_off SYNCASYNCNET */  // assertions also sample the reset in disable iff
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  /* verilator lint_off UNUSEDSIGNAL */  // capture, mask and store fields belong to other units
  input cfg_t cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequencer control
  input logic clear_i,
  input logic begin_i,
  input logic run_i,
  input logic stop_i,
  input logic abort_i,

  // Prefetch status of the next load
  input logic prpg_ready_i,
  input logic xmask_ready_i,

  // Tick hold-back
  input logic       word_ready_i,
  input logic [3:0] word_count_i,
  input logic       sig_room_i,

  // Replay of a bisection run and its prefix m
  input logic                replay_i,
  input logic [PREFIX_W-1:0] prefix_i,

  output load_ctl_t load_ctl_o,
  output load_ctl_t port_ctl_o,
  output tick_t     port_tick_o,
  output logic      issued_o,
  output logic      close_o,
  output logic      slot_end_o,
  output logic      held_o,
  output logic      rest_o
);

  `include "amb_assert.svh"

  // ==========================================================================
  // Warm-up lengths
  // ==========================================================================

  localparam int unsigned PHASE_W = 3;
  localparam int unsigned COMMIT_W = 3;
  localparam int unsigned WORD_COUNT_W = $bits(word_count_i);
  localparam int unsigned ILEN_W = $bits(cfg_i.interval_length);
  localparam int unsigned PERIOD_W = $bits(cfg_i.reseed_period);

  localparam warmup_table_t WARMUP = warmup_table(PRPG_W, CHAINS);

  // Cycles from the last tick of one replay to the first tick of the next.
  // The first tick of load 0 comes 2 + SETTLE + SE_PIPE cycles after the
  // cycle that raises scan_on.
  localparam int unsigned REPLAY_GAP = 96;
  localparam int unsigned GAP_W = 7;
  localparam logic [GAP_W-1:0] GAP_RISE = GAP_W'(REPLAY_GAP - 2 - SE_PIPE);

  // ==========================================================================
  // Session constants
  // ==========================================================================

  logic [   LEN_W-1:0] len_q;
  logic [   LEN_W-1:0] len_last_q;
  logic [  ILEN_W-1:0] ilen_last_q;
  logic [ COUNT_W-1:0] intervals_q;
  logic [ COUNT_W-1:0] intervals_last_q;
  logic [PERIOD_W-1:0] reseed_last_q;
  logic                reseed_on_q;
  logic [ INDEX_W-1:0] seed_last_q;
  logic [  WARM_W-1:0] warm_q;
  logic [ PHASE_W-1:0] phase_last_q;
  logic                split_on_q;
  logic                topup_q;
  logic                sig_unload_q;
  logic                los_q;
  logic [COMMIT_W-1:0] commit_load_q;
  logic [COMMIT_W-1:0] commit_final_q;
  logic [ PHASE_W-1:0] close_load_q;
  logic [ PHASE_W-1:0] close_final_q;
  logic [  WARM_W-1:0] warm_cfg;
  logic [ PHASE_W-1:0] phase_cfg;
  logic [COMMIT_W-1:0] commit_load_cfg;
  logic [COMMIT_W-1:0] commit_final_cfg;
  logic [ PHASE_W-1:0] close_load_cfg;
  logic [ PHASE_W-1:0] close_final_cfg;

  assign warm_cfg = WARMUP[cfg_i.channels];

  always_comb begin
    unique case (cfg_i.divider)
      2'd0:    phase_cfg = 3'd0;
      2'd1:    phase_cfg = 3'd1;
      2'd2:    phase_cfg = 3'd3;
      default: phase_cfg = 3'd7;
    endcase
  end

  // The close (occ_start, or scan_on falling) must come SE_PIPE cycles before
  // se falls, which is d cycles after the last tick of a stuck-at or
  // launch-on-capture load and of the final unload, and one cycle after a
  // launch. It lands in the slot after the tick that precedes the r committed
  // ticks, at the phase worked out here. The occ_start and scan_on flops and
  // the flop of scan_en_o in amb_occ then add two cycles, as the tick and
  // shift-enable flops do for the tick.
  always_comb begin
    int unsigned shift;
    int unsigned ticks;
    shift            = 32'(cfg_i.divider);
    ticks            = SE_PIPE >> shift;
    commit_final_cfg = COMMIT_W'(ticks);
    close_final_cfg  = PHASE_W'(((ticks + 1) << shift) - SE_PIPE - 1);
    commit_load_cfg  = commit_final_cfg;
    close_load_cfg   = close_final_cfg;
    if (cfg_i.launch_on_shift && SE_PIPE > 0) begin
      ticks           = ((SE_PIPE - 1) >> shift) + 1;
      commit_load_cfg = COMMIT_W'(ticks);
      close_load_cfg  = PHASE_W'((ticks << shift) - SE_PIPE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q            <= '0;
      len_last_q       <= '0;
      ilen_last_q      <= '0;
      intervals_q      <= '0;
      intervals_last_q <= '0;
      reseed_last_q    <= '0;
      reseed_on_q      <= 1'b0;
      seed_last_q      <= '0;
      warm_q           <= '0;
      phase_last_q     <= '0;
      split_on_q       <= 1'b0;
      topup_q          <= 1'b0;
      sig_unload_q     <= 1'b0;
      los_q            <= 1'b0;
      commit_load_q    <= '0;
      commit_final_q   <= '0;
      close_load_q     <= '0;
      close_final_q    <= '0;
    end else if (begin_i) begin
      len_q            <= cfg_i.length;
      len_last_q       <= cfg_i.length - 1'b1;
      ilen_last_q      <= cfg_i.interval_length - 1'b1;
      intervals_q      <= cfg_i.intervals;
      intervals_last_q <= cfg_i.intervals - 1'b1;
      reseed_last_q    <= cfg_i.reseed_period - 1'b1;
      reseed_on_q      <= (cfg_i.reseed_period != '0) && !cfg_i.topup;
      seed_last_q      <= INDEX_W'(cfg_i.seed_count - 1'b1);
      warm_q           <= cfg_i.topup ? warm_cfg : '0;
      phase_last_q     <= phase_cfg;
      split_on_q       <= (cfg_i.hold != '0) && !cfg_i.topup;
      topup_q          <= cfg_i.topup;
      sig_unload_q     <= cfg_i.sig_unload;
      los_q            <= cfg_i.launch_on_shift;
      commit_load_q    <= commit_load_cfg;
      commit_final_q   <= commit_final_cfg;
      close_load_q     <= close_load_cfg;
      close_final_q    <= close_final_cfg;
    end
  end

  // ==========================================================================
  // Load counters
  // ==========================================================================

  // The counters describe load q, the next one to be issued, as
  // q = int*I + pos and q = m*R + reseed_pos, so no divider is needed.
  logic      [PATTERN_W-1:0] pattern_q;
  logic                      zero_q;
  logic      [   ILEN_W-1:0] pos_q;
  logic      [  COUNT_W-1:0] int_q;
  logic      [  INDEX_W-1:0] unload_int_q;
  logic      [ PERIOD_W-1:0] reseed_pos_q;
  logic      [  INDEX_W-1:0] seed_q;
  logic      [ PREFIX_W-1:0] observe_left_q;

  logic                      pos_wrap;
  logic                      reseed_wrap;
  logic                      seed_wrap;
  logic                      at_final;
  logic                      next_final;
  logic      [  INDEX_W-1:0] seed_after;
  logic                      observed;
  load_ctl_t                 fields;

  assign pos_wrap    = pos_q == ilen_last_q;
  assign reseed_wrap = reseed_pos_q == reseed_last_q;
  assign seed_wrap   = seed_q == seed_last_q;
  assign at_final    = int_q == intervals_q;
  assign next_final  = (int_q == intervals_last_q) && pos_wrap;
  assign seed_after  = seed_wrap ? '0 : seed_q + 1'b1;

  // A replay observes the loads that unload interval k, loads kI+1 to kI+m,
  // and ends with the m-th of them
  assign observed    = !zero_q && (unload_int_q == cfg_i.bisect_interval);

  always_comb begin
    fields                 = '0;
    fields.load_start      = 1'b1;
    fields.pattern         = pattern_q;
    fields.first_load      = zero_q;
    fields.final_unload    = at_final;
    fields.reseed          = reseed_on_q && (reseed_pos_q == '0) && !zero_q && !at_final;
    fields.seed_index      = seed_q;
    fields.interval_end    = !replay_i && !zero_q && (pos_q == '0);
    fields.interval        = unload_int_q;
    fields.next_reseed     = reseed_on_q && reseed_wrap && !next_final && !at_final;
    fields.next_seed_index = reseed_wrap ? seed_after : seed_q;
    fields.split           = split_on_q && (zero_q || at_final);
    fields.replay          = replay_i;
    fields.replay_last     = replay_i && observed && (observe_left_q == PREFIX_W'(1));
    fields.prefix          = replay_i ? prefix_i : '0;
  end

  // ==========================================================================
  // Load issue
  // ==========================================================================

  load_ctl_t load_ctl_d;
  load_ctl_t load_ctl_q;
  logic      pending_q;
  logic      issued_q;
  logic      slot_end;
  logic      ending;
  logic      arm;
  logic      issue;

  // A replay ends after load E like a session after the final unload
  assign ending = load_ctl_q.final_unload || load_ctl_q.replay_last;
  assign arm    = slot_end && !ending;
  assign issue  = (pending_q || arm) && prpg_ready_i && xmask_ready_i && !stop_i;

  always_comb begin
    load_ctl_d               = load_ctl_q;
    load_ctl_d.session_start = 1'b0;
    load_ctl_d.load_start    = 1'b0;
    if (clear_i) begin
      load_ctl_d = '0;
    end else if (begin_i) begin
      load_ctl_d                 = '0;
      load_ctl_d.session_start   = 1'b1;
      load_ctl_d.next_reseed     = 1'b1;
      load_ctl_d.next_seed_index = '0;
      load_ctl_d.replay          = replay_i;
      load_ctl_d.prefix          = replay_i ? prefix_i : '0;
    end else if (issue) begin
      load_ctl_d = fields;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_ctl_q     <= '0;
      pending_q      <= 1'b0;
      issued_q       <= 1'b0;
      pattern_q      <= '0;
      zero_q         <= 1'b1;
      pos_q          <= '0;
      int_q          <= '0;
      unload_int_q   <= '0;
      reseed_pos_q   <= '0;
      seed_q         <= '0;
      observe_left_q <= '0;
    end else begin
      load_ctl_q <= load_ctl_d;

      // Ready is sampled from the cycle after session_start, when it refers to load 0
      if (stop_i || clear_i || begin_i || issue) begin
        pending_q <= 1'b0;
      end else if (arm || load_ctl_q.session_start) begin
        pending_q <= 1'b1;
      end

      if (stop_i || clear_i || run_i) begin
        issued_q <= 1'b0;
      end else if (issue) begin
        issued_q <= 1'b1;
      end

      if (clear_i || begin_i) begin
        pattern_q      <= '0;
        zero_q         <= 1'b1;
        pos_q          <= '0;
        int_q          <= '0;
        unload_int_q   <= '0;
        reseed_pos_q   <= '0;
        seed_q         <= '0;
        observe_left_q <= prefix_i;
      end else if (issue) begin
        pattern_q    <= pattern_q + 1'b1;
        zero_q       <= 1'b0;
        pos_q        <= pos_wrap ? '0 : pos_q + 1'b1;
        int_q        <= pos_wrap ? int_q + 1'b1 : int_q;
        unload_int_q <= INDEX_W'(int_q);
        if (!reseed_on_q || reseed_wrap) begin
          reseed_pos_q <= '0;
        end else begin
          reseed_pos_q <= reseed_pos_q + 1'b1;
        end
        if (reseed_on_q && reseed_wrap) begin
          seed_q <= seed_after;
        end
        if (observed) begin
          observe_left_q <= observe_left_q - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Tick generator
  // ==========================================================================

  // A load is WARMUP warm-up ticks (top-up, not on the final unload), then
  // one pass of L ticks, or two for a split load, all d cycles apart. A due
  // tick that is held back keeps phase_q at its last value, so it stays due
  // and every later tick of the load moves with it.
  logic                 active_q;
  logic                 done_q;
  logic  [ PHASE_W-1:0] phase_q;
  logic  [  WARM_W-1:0] warm_left_q;
  logic  [   LEN_W-1:0] left_q;
  logic                 inner_q;
  logic                 split_q;
  logic                 force_q;
  logic                 committed_q;
  logic                 closing_q;
  tick_t                tick_q;
  tick_t                tick_d;

  logic                 step;
  logic                 due;
  logic                 gate_now;
  logic                 word_ok;
  logic                 room_ok;
  logic                 fire;
  logic                 held;
  logic                 close;
  logic  [  WARM_W-1:0] warm_init;
  logic                 warm_now;
  logic                 pass_end;
  logic                 last_now;
  logic  [COMMIT_W-1:0] commit;
  logic  [ PHASE_W-1:0] close_phase;
  logic  [ PHASE_W-1:0] slot_last;

  // The final unload ends like a stuck-at load, and the rest of the last slot
  // of a launch-on-shift load is not waited for
  assign commit      = ending ? commit_final_q : commit_load_q;
  assign close_phase = ending ? close_final_q : close_load_q;
  assign slot_last   = (los_q && !ending) ? '0 : phase_last_q;

  assign warm_init   = ending ? '0 : warm_q;
  assign step        = active_q && (phase_q == phase_last_q);
  assign due         = (run_i || step) && !stop_i;
  assign warm_now    = run_i ? (warm_init != '0) : (warm_left_q != '0);
  assign pass_end    = !run_i && !warm_now && (left_q == LEN_W'(1));
  assign last_now    = pass_end && (!split_q || inner_q);

  // The tick before the committed ones, the last tick when r is 0, waits for
  // the words and the signature room of all of them. The committed ticks
  // are then never held back.
  always_comb begin
    gate_now = !run_i && !warm_now && (!split_q || inner_q) &&
               (left_q == LEN_W'(commit) + LEN_W'(1));
    word_ok = !topup_q || (word_ready_i && (!gate_now || (word_count_i > WORD_COUNT_W'(commit))));
    room_ok = !(sig_unload_q && gate_now && load_ctl_q.interval_end) || sig_room_i;
  end

  assign fire     = due && (committed_q || (word_ok && room_ok));
  assign held     = due && !fire;
  assign close    = closing_q && (phase_q == close_phase) && !stop_i;
  assign slot_end = done_q && (phase_q == slot_last);

  always_comb begin
    tick_d = '0;
    if (fire) begin
      tick_d.tick = 1'b1;
      tick_d.warmup = warm_now;
      tick_d.force_gate = force_q && !warm_now;
      tick_d.inner_pass = !run_i && inner_q;
      tick_d.last = last_now;
      tick_d.observe      = !warm_now && !load_ctl_q.first_load &&
                            (!load_ctl_q.replay || load_ctl_q.interval == cfg_i.bisect_interval);
      tick_d.interval_end = last_now && (load_ctl_q.interval_end || load_ctl_q.replay_last);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      done_q      <= 1'b0;
      phase_q     <= '0;
      warm_left_q <= '0;
      left_q      <= '0;
      inner_q     <= 1'b0;
      split_q     <= 1'b0;
      force_q     <= 1'b0;
      committed_q <= 1'b0;
      closing_q   <= 1'b0;
      tick_q      <= '0;
    end else begin
      tick_q <= tick_d;
      if (fire) begin
        phase_q <= '0;
      end else if (held) begin
        phase_q <= phase_last_q;
      end else if (active_q || done_q) begin
        phase_q <= phase_q + 1'b1;
      end

      if (stop_i || clear_i) begin
        active_q    <= 1'b0;
        done_q      <= 1'b0;
        warm_left_q <= '0;
        left_q      <= '0;
        inner_q     <= 1'b0;
        split_q     <= 1'b0;
      end else if (run_i) begin
        active_q <= 1'b1;
        done_q   <= 1'b0;
        inner_q  <= 1'b0;
        split_q  <= load_ctl_q.split;
        if (!fire) begin
          warm_left_q <= warm_init;
          left_q      <= len_q;
        end else if (warm_init != '0) begin
          warm_left_q <= warm_init - 1'b1;
          left_q      <= len_q;
        end else begin
          warm_left_q <= '0;
          left_q      <= len_last_q;
        end
      end else if (step && fire) begin
        if (warm_left_q != '0) begin
          warm_left_q <= warm_left_q - 1'b1;
        end else if (!pass_end) begin
          left_q <= left_q - 1'b1;
        end else if (!last_now) begin
          inner_q <= 1'b1;
          left_q  <= len_q;
        end else begin
          active_q <= 1'b0;
          done_q   <= 1'b1;
        end
      end else if (slot_end) begin
        done_q <= 1'b0;
      end

      if (stop_i || clear_i || (fire && last_now)) begin
        committed_q <= 1'b0;
      end else if (fire && gate_now && (commit != '0)) begin
        committed_q <= 1'b1;
      end

      if (stop_i || clear_i || close) begin
        closing_q <= 1'b0;
      end else if (fire && gate_now) begin
        closing_q <= 1'b1;
      end

      if (clear_i || begin_i) begin
        force_q <= begin_i;
      end else if (fire && !warm_now) begin
        force_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Replay gap
  // ==========================================================================

  // The next replay raises scan_on at a fixed count from the last tick of
  // load E, so its start does not depend on the divider or on how long the
  // verdict and the store reads of the restart take.
  logic             resting_q;
  logic [GAP_W-1:0] gap_q;
  logic [GAP_W-1:0] gap_rise;

  assign gap_rise = GAP_RISE - GAP_W'(cfg_i.settle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resting_q <= 1'b0;
      gap_q     <= '0;
    end else if (stop_i || clear_i) begin
      resting_q <= 1'b0;
    end else if (fire && last_now && load_ctl_q.replay_last) begin
      resting_q <= 1'b1;
      gap_q     <= GAP_W'(1);
    end else if (resting_q) begin
      resting_q <= gap_q < gap_rise;
      gap_q     <= gap_q + 1'b1;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // The abort reaches the datapath in its first cycle, so every pulse of the
  // loop is masked while abort_i is high. The loop itself stops one cycle
  // later on stop_i, which keeps the abort decode off its counter enables.
  always_comb begin
    port_ctl_o  = load_ctl_q;
    port_tick_o = tick_q;
    if (abort_i) begin
      port_ctl_o.session_start = 1'b0;
      port_ctl_o.load_start    = 1'b0;
      port_tick_o              = '0;
    end
  end

  assign load_ctl_o = load_ctl_q;
  assign issued_o   = issued_q;
  assign close_o    = close;
  assign slot_end_o = slot_end;
  assign held_o     = held;
  assign rest_o     = resting_q && (gap_q < gap_rise);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Load E = kI + m, by multiplication in simulation only
  logic [PATTERN_W-1:0] end_load;

  assign end_load = PATTERN_W'(cfg_i.bisect_interval) * PATTERN_W'(cfg_i.interval_length) +
                    PATTERN_W'(prefix_i);
`endif

  `AMB_ASSERT(loop_run_needs_issue, run_i |-> (issued_q && !active_q && !done_q))
  `AMB_ASSERT(loop_no_issue_in_load, issue |-> !active_q)
  `AMB_ASSERT(loop_one_load_ahead, issue |-> !issued_q)
  `AMB_ASSERT(loop_active_done_exclusive, !(active_q && done_q))
  `AMB_ASSERT(loop_pos_in_range, !zero_q |-> (pos_q <= ilen_last_q))
  `AMB_ASSERT(loop_no_load_past_final, issue |-> (int_q <= intervals_q))
  `AMB_ASSERT(loop_stop_quiet, stop_i |=> !tick_q.tick)
  `AMB_ASSERT(loop_held_stays_due, held |=> step)
  `AMB_ASSERT(loop_topup_tick_has_word, fire && topup_q |-> word_ready_i)
  `AMB_ASSERT(loop_signature_tick_has_room,
              fire && sig_unload_q && last_now && load_ctl_q.interval_end |-> sig_room_i)
  `AMB_ASSERT(loop_committed_never_held, committed_q |-> !held)
  `AMB_ASSERT(loop_gate_has_words,
              fire && gate_now && topup_q |-> (word_count_i > WORD_COUNT_W'(commit)))
  `AMB_ASSERT(loop_gate_has_room,
              fire && gate_now && sig_unload_q && load_ctl_q.interval_end |-> sig_room_i)
  `AMB_ASSERT(loop_word_count_covers_ready, word_ready_i |-> (word_count_i != '0))
  `AMB_ASSERT(loop_replay_ends_at_prefix,
              (issue && fields.replay_last) |-> (fields.pattern == end_load))
  `AMB_ASSERT(loop_no_load_after_replay, issue |-> !load_ctl_q.replay_last)
  `AMB_ASSERT(loop_rest_between_replays, rest_o |-> !active_q)
  `AMB_ASSERT(loop_prefix_non_zero, (begin_i && replay_i) |-> (prefix_i != '0))
  `AMB_ASSERT(loop_replay_tag_once,
              (tick_d.interval_end && load_ctl_q.replay) |-> load_ctl_q.replay_last)
  `AMB_ASSERT_KNOWN(loop_tick_known, tick_q)
  `AMB_ASSERT_KNOWN(loop_load_ctl_known, load_ctl_o)
  `AMB_ASSERT_KNOWN(loop_close_known, close_o)

  `AMB_COVER(loop_reseed_on_interval_last, issue && fields.reseed && pos_wrap)
  `AMB_COVER(loop_split_load, issue && fields.split)
  `AMB_COVER(loop_replay_final_unload, issue && fields.replay_last && fields.final_unload)
  `AMB_COVER(loop_warmup, tick_d.warmup)
  `AMB_COVER(loop_held_first_tick, run_i && held)
  `AMB_COVER(loop_held_warmup, held && warm_now)
  `AMB_COVER(loop_held_interval_end, held && last_now && load_ctl_q.interval_end)
  `AMB_COVER(loop_committed_word_held,
             held && gate_now && (commit != '0) && topup_q && word_ready_i)
  `AMB_COVER(
      loop_committed_room_held,
      held && gate_now && (commit != '0) && sig_unload_q && load_ctl_q.interval_end && !sig_room_i)
  for (genvar div = 0; div < 4; div++) begin : g_los_cover
    `AMB_COVER(loop_los_close,
               close && los_q && !ending && phase_last_q == PHASE_W'((1 << div) - 1))
  end

`ifndef SYNTHESIS
  // Cycles from the fire of a load's last tick to its close, negative when
  // the close comes first. The checks that look back use the history of the
  // other event, the ones that look ahead a count started by the first.
  localparam int unsigned HISTORY = 9;
  localparam int unsigned WAIT_W = 4;

  int                 lead;
  int                 ahead;
  logic               last_fire;
  logic [HISTORY-1:0] last_history;
  logic [HISTORY-1:0] close_history;
  logic [HISTORY-2:0] last_history_q;
  logic [HISTORY-2:0] close_history_q;
  logic               close_owed_q;
  logic [ WAIT_W-1:0] close_wait_q;
  logic               last_owed_q;
  logic [ WAIT_W-1:0] last_wait_q;
  logic               closed_q;

  assign lead          = ((los_q && !ending) ? 1 : 32'(phase_last_q) + 1) - SE_PIPE;
  assign ahead         = (lead < 0) ? -lead : lead;
  assign last_fire     = fire && last_now;
  assign last_history  = {last_history_q, last_fire};
  assign close_history = {close_history_q, close};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_history_q  <= '0;
      close_history_q <= '0;
      close_owed_q    <= 1'b0;
      close_wait_q    <= '0;
      last_owed_q     <= 1'b0;
      last_wait_q     <= '0;
      closed_q        <= 1'b0;
    end else begin
      last_history_q  <= last_history[HISTORY-2:0];
      close_history_q <= close_history[HISTORY-2:0];

      if (stop_i || clear_i) begin
        close_owed_q <= 1'b0;
      end else if (last_fire && lead > 0) begin
        close_owed_q <= 1'b1;
        close_wait_q <= WAIT_W'(ahead - 1);
      end else if (close_owed_q) begin
        close_owed_q <= close_wait_q != '0;
        close_wait_q <= close_wait_q - 1'b1;
      end

      if (stop_i || clear_i) begin
        last_owed_q <= 1'b0;
      end else if (close && lead < 0) begin
        last_owed_q <= 1'b1;
        last_wait_q <= WAIT_W'(ahead - 1);
      end else if (last_owed_q) begin
        last_owed_q <= last_wait_q != '0;
        last_wait_q <= last_wait_q - 1'b1;
      end

      if (stop_i || clear_i || run_i) begin
        closed_q <= 1'b0;
      end else if (close) begin
        closed_q <= 1'b1;
      end
    end
  end

  `AMB_ASSERT(loop_close_after_last, (close && lead >= 0) |-> last_history[ahead])
  `AMB_ASSERT(loop_last_after_close, (last_fire && lead < 0) |-> close_history[ahead])
  `AMB_ASSERT(loop_last_then_close, (last_fire && lead == 0) |-> close)
  `AMB_ASSERT(loop_close_owed, (close_owed_q && close_wait_q == '0 && !stop_i) |-> close)
  `AMB_ASSERT(loop_last_owed, (last_owed_q && last_wait_q == '0 && !stop_i) |-> last_fire)
  `AMB_ASSERT(loop_no_hold_after_close, (closed_q && !run_i) |-> !held)
  `AMB_ASSERT(loop_one_close_per_load, close |-> !closed_q)
`endif

endmodule
