// ============================================================================
// amb_tp_check.sv : test-point enables at the ports of amb_top
// ============================================================================

module amb_tp_check
  import amb_pkg::MAX_PHASES;
  import amb_pkg::MAX_TP;
  import amb_pkg::REG_MODE;
  import amb_pkg::REG_PATTERNS;
  import amb_pkg::REG_RESEED;
  import amb_pkg::REG_WATCHDOG;
  import amb_pkg::REG_TP_PHASES;
  import amb_pkg::REG_TP_START0;
  import amb_pkg::REG_TP_CTRL0;
  import amb_pkg::REG_TP_OBS0;
  import amb_tb_pkg::tb_error;
  import amb_tb_pkg::amb_session_cfg;
#(
    parameter int unsigned CHAINS  = 256,
    parameter int unsigned GROUPS  = 8,
    parameter int unsigned PHASES  = 4,
    parameter int unsigned TP_CTRL = 16,
    parameter int unsigned TP_OBS  = 16
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               psel_i,
    input logic               penable_i,
    input logic               pwrite_i,
    input logic [       15:0] paddr_i,
    input logic [       31:0] pwdata_i,
    input logic [        3:0] pstrb_i,
    input logic               pready_i,
    input logic               pslverr_i,
    input logic               sm_abort_i,
    input logic               test_mode_i,
    input logic               scan_en_i,
    input logic               se_i,
    input logic [ CHAINS-1:0] chain_shift_en_i,
    input logic [ GROUPS-1:0] capture_en_i,
    input logic [TP_CTRL-1:0] tp_ctrl_en_i,
    input logic [ TP_OBS-1:0] tp_obs_en_i
);

  localparam logic [13:0] CTRL_WORD = 14'h004;
  localparam int unsigned ABORT_BIT = 1;
  localparam int unsigned AGE_LIMIT = 255;

  typedef logic [TP_CTRL-1:0] ctrl_t;
  typedef logic [TP_OBS-1:0] obs_t;

  // ==========================================================================
  // Programmed phase table
  // ==========================================================================

  // Only APB writes and aborts are decoded. A test that programs the phase
  // table, MODE, PATTERNS or WATCHDOG through the TDR must also write them
  // over APB, and a test that aborts through the TDR keeps the masks zero.
  // Locked writes end with PSLVERR, so the mirror holds the shadowed table
  // for the whole session.
  logic                          write_ok;
  logic [                  13:0] word;
  logic [                   3:0] phases_q;
  logic [ MAX_PHASES-1:0][ 23:0] start_q;
  logic [ MAX_PHASES-1:0][ 63:0] ctrl_q;
  logic [ MAX_PHASES-1:0][ 63:0] obs_q;
  logic                          topup_q;
  logic [                   1:0] divider_q;
  logic [                  31:0] patterns_q;
  logic [                  31:0] watchdog_q;
  logic [                  31:0] byte_mask;

  assign write_ok = psel_i && penable_i && pwrite_i && pready_i && !pslverr_i;
  assign word     = paddr_i[15:2];

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{pstrb_i[b]}};
  end

  function automatic logic [31:0] merged(logic [31:0] old);
    return (old & ~byte_mask) | (pwdata_i & byte_mask);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phases_q   <= 4'd1;
      start_q    <= '0;
      ctrl_q     <= '0;
      obs_q      <= '0;
      topup_q    <= 1'b0;
      divider_q  <= '0;
      patterns_q <= 32'h0001_0001;
      watchdog_q <= '0;
    end else if (write_ok) begin
      for (int unsigned j = 0; j < PHASES; j++) begin
        if (word == 14'((REG_TP_START0 >> 2) + j)) start_q[j] <= 24'(merged(32'(start_q[j])));
        for (int unsigned w = 0; w < 2; w++) begin
          if (word == 14'((REG_TP_CTRL0 >> 2) + 2 * j + w)) ctrl_q[j][32*w+:32] <= merged(ctrl_q[j][32*w+:32]);
          if (word == 14'((REG_TP_OBS0 >> 2) + 2 * j + w)) obs_q[j][32*w+:32] <= merged(obs_q[j][32*w+:32]);
        end
      end
      if (word == REG_TP_PHASES[15:2]) phases_q <= 4'(merged(32'(phases_q)));
      if (word == REG_MODE[15:2] && pstrb_i[0]) begin
        topup_q   <= pwdata_i[0];
        divider_q <= pwdata_i[3:2];
      end
      if (word == REG_PATTERNS[15:2]) patterns_q <= merged(patterns_q);
      if (word == REG_WATCHDOG[15:2]) watchdog_q <= merged(watchdog_q);
    end
  end

  // Shift divider d in cycles
  function automatic int period();
    return 1 << divider_q;
  endfunction

  function automatic int unsigned pattern_count();
    return int'(patterns_q[15:0]) * int'(patterns_q[24:16]);
  endfunction

  // Phase of load p, the final unload keeping the phase of pattern P-1
  function automatic int unsigned phase_of(int unsigned load);
    int unsigned phase = 0;
    int unsigned last = pattern_count() > 0 ? pattern_count() - 1 : 0;
    int unsigned pattern = load < last ? load : last;
    if (topup_q) return 0;
    for (int unsigned j = 1; j < PHASES; j++) begin
      if (j < phases_q && pattern >= start_q[j]) phase = j;
    end
    return phase;
  endfunction

  // ==========================================================================
  // Loads and aborts as the ports show them
  // ==========================================================================

  logic        tick;
  logic        first_tick;
  logic        armed_q;
  logic        se_q;
  int unsigned load_q;
  logic [TP_CTRL-1:0] ctrl_last_q;
  logic [TP_OBS-1:0]  obs_last_q;
  logic        changed;
  logic        enables_zero;
  logic        sm_abort_q;
  logic        abort_request;
  logic        abort_pending_q;
  int unsigned abort_age_q;
  longint      cycle_q = 0;
  longint      request_q;
  int          step6_lead;
  logic        abort_ignored;
  logic        abort_acts;
  logic        abort_taken;
  logic        dropped_q;
  logic        abort_nonzero_q;
  int unsigned expected_phase;
  ctrl_t       expected_ctrl;
  obs_t        expected_obs;

  assign tick          = |chain_shift_en_i;
  assign first_tick    = tick && armed_q;
  assign changed       = tp_ctrl_en_i != ctrl_last_q || tp_obs_en_i != obs_last_q;
  assign enables_zero  = tp_ctrl_en_i == '0 && tp_obs_en_i == '0;
  assign abort_request = (psel_i && penable_i && pwrite_i && pready_i && !pslverr_i &&
                          paddr_i[15:2] == CTRL_WORD && pstrb_i[0] && pwdata_i[ABORT_BIT]) ||
                         (sm_abort_i && !sm_abort_q);

  // Last load of the replay in progress in a bisection run, -1 in a session.
  // The fall of se after it opens load 0 of the next replay, unless the
  // bench's scoreboard has marked the replay as the last of the run.
  int replay_end = -1;
  bit final_replay = 0;

  // Last tick of the final unload of a session or of load E of the last
  // replay, marked by the scoreboard in the cycle of that tick, because an
  // abort that acts earlier stops the ticks and the ports then show no last
  // tick. A mark from before the present stretch of test mode is stale.
  // Without the scoreboard nothing is marked, and in a session only a
  // request after the fall of se is then taken as ignored.
  longint marked_tick = -1;
  logic   test_mode_q;
  longint test_mode_rise_q;
  longint final_tick;

  function automatic void mark_final_tick();
    marked_tick = cycle_q;
  endfunction

  function automatic void clear_final_tick();
    marked_tick = -1;
  endfunction

  assign final_tick = marked_tick >= test_mode_rise_q ? marked_tick : -1;

  // An abort is ignored when it acts in step 6 or later. With t the final
  // tick and d the divider, step 6 begins in the cycle before se falls,
  // t + d - 1, after a session's final unload, and in a run in t + 5 or
  // t + d - 1, whichever is later. The abort acts in the cycle after its
  // request r, so it is ignored when r is at least t + d - 2, or in a run
  // at least t + 4 and t + d - 2. Such an r is at least t - 1, so the tick
  // is marked by r + 2, the first cycle in which an abort that acts shows
  // the enables low, and the decision is taken then.
  assign step6_lead    = replay_end < 0 ? period() - 2 : (period() > 6 ? period() - 2 : 4);
  assign abort_ignored = abort_pending_q && abort_age_q == 1 && final_tick >= 0 &&
                         request_q >= final_tick + step6_lead;
  assign abort_acts    = abort_pending_q && !abort_ignored;

  // A request while one is pending leaves it and its age as they are
  assign abort_taken = test_mode_i && abort_request && (!abort_pending_q || abort_ignored) &&
                       !(replay_end < 0 && load_q > pattern_count());

  always_comb begin
    expected_phase = phase_of(load_q);
    expected_ctrl  = ctrl_t'(ctrl_q[expected_phase]);
    expected_obs   = obs_t'(obs_q[expected_phase]);
  end

  // A load is counted at every fall of se in test mode, so the first tick
  // after a fall opens the next load. The inner pass of a split load keeps
  // se high and opens none.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q         <= 1'b1;
      se_q            <= 1'b0;
      load_q          <= 0;
      ctrl_last_q     <= '0;
      obs_last_q      <= '0;
      sm_abort_q      <= 1'b0;
      abort_pending_q <= 1'b0;
      abort_age_q     <= 0;
      dropped_q       <= 1'b0;
      abort_nonzero_q <= 1'b0;
      request_q        <= -1;
      test_mode_q      <= 1'b0;
      test_mode_rise_q <= 0;
    end else begin
      cycle_q     <= cycle_q + 1;
      test_mode_q <= test_mode_i;
      if (test_mode_i && !test_mode_q) test_mode_rise_q <= cycle_q;
      se_q        <= se_i;
      sm_abort_q  <= sm_abort_i;
      ctrl_last_q <= tp_ctrl_en_i;
      obs_last_q  <= tp_obs_en_i;
      if (!test_mode_i) begin
        armed_q         <= 1'b1;
        load_q          <= 0;
        abort_pending_q <= 1'b0;
        dropped_q       <= 1'b0;
      end else begin
        if (first_tick) armed_q <= 1'b0;
        if (se_q && !se_i) begin
          armed_q <= 1'b1;
          load_q  <= load_q + 1;
          if (replay_end >= 0 && load_q == replay_end) load_q <= final_replay ? pattern_count() + 1 : 0;
        end
        if (abort_ignored) abort_pending_q <= 1'b0;
        if (abort_taken) begin
          abort_pending_q <= 1'b1;
          abort_nonzero_q <= !enables_zero;
          request_q       <= cycle_q;
        end
        if (changed && enables_zero && !first_tick) dropped_q <= 1'b1;
      end
      if (abort_taken) abort_age_q <= 0;
      else if (abort_age_q < AGE_LIMIT) abort_age_q <= abort_age_q + 1;
    end
  end

  // ==========================================================================
  // Rules
  // ==========================================================================

  property zero_outside_test_mode;
    @(posedge clk_i) disable iff (!rst_ni) !test_mode_i |-> enables_zero;
  endproperty
  assert_zero_outside_test_mode :
  assert property (zero_outside_test_mode)
  else tb_error($sformatf("test-point enables %0h/%0h while test_mode_o is low", tp_ctrl_en_i,
                          tp_obs_en_i));

  property masks_at_first_tick;
    @(posedge clk_i) disable iff (!rst_ni)
      first_tick && !abort_acts && !dropped_q |->
        tp_ctrl_en_i == expected_ctrl && tp_obs_en_i == expected_obs;
  endproperty
  assert_masks_at_first_tick :
  assert property (masks_at_first_tick)
  else tb_error($sformatf("load %0d: test-point enables %0h/%0h, phase %0d masks %0h/%0h",
                          load_q, tp_ctrl_en_i, tp_obs_en_i, expected_phase, expected_ctrl,
                          expected_obs));

  // Aborts through the TDR or the 1687 client are not decoded here, nor are
  // endings on a grant timeout or a parity error. A test that makes one sets
  // its flag before the request or the event and clears it after the session.
  bit remote_abort = 0;
  bit undecoded_ending = 0;

  // Enables change at first ticks, and drop to zero after an abort or a watchdog
  property change_at_first_tick;
    @(posedge clk_i) disable iff (!rst_ni)
      test_mode_i && changed && !first_tick |->
        enables_zero && (abort_acts || watchdog_q != 0 || remote_abort || undecoded_ending);
  endproperty
  assert_change_at_first_tick :
  assert property (change_at_first_tick)
  else tb_error($sformatf("load %0d: test-point enables changed to %0h/%0h outside a first tick",
                          load_q, tp_ctrl_en_i, tp_obs_en_i));

  // The cycle after the request still shows the enables of the load
  property held_after_abort;
    @(posedge clk_i) disable iff (!rst_ni)
      test_mode_i && abort_acts && abort_age_q == 0 && !first_tick |-> !changed;
  endproperty
  assert_held_after_abort :
  assert property (held_after_abort)
  else tb_error($sformatf("load %0d: test-point enables changed to %0h/%0h in the cycle after an abort request",
                          load_q, tp_ctrl_en_i, tp_obs_en_i));

  property low_after_abort;
    @(posedge clk_i) disable iff (!rst_ni)
      test_mode_i && abort_acts && abort_age_q >= 1 |-> enables_zero;
  endproperty
  assert_low_after_abort :
  assert property (low_after_abort)
  else tb_error($sformatf("test-point enables %0h/%0h %0d cycles after an abort", tp_ctrl_en_i,
                          tp_obs_en_i, abort_age_q + 1));

  // An abort or watchdog drops them together with scan_en_o and every shift
  // and capture enable
  property drop_with_scan_enables;
    @(posedge clk_i) disable iff (!rst_ni)
      test_mode_i && changed && enables_zero && !first_tick |->
        !scan_en_i && !tick && !(|capture_en_i);
  endproperty
  assert_drop_with_scan_enables :
  assert property (drop_with_scan_enables)
  else tb_error($sformatf("load %0d: test-point enables dropped with scan_en_o %0b, capture %0h, tick %0b",
                          load_q, scan_en_i, capture_en_i, tick));

  // A watchdog drop is only told from a wrong one by the ticks that follow
  property no_tick_after_drop;
    @(posedge clk_i) disable iff (!rst_ni) test_mode_i && dropped_q |-> !tick;
  endproperty
  assert_no_tick_after_drop :
  assert property (no_tick_after_drop)
  else tb_error($sformatf("load %0d: tick after the test-point enables dropped", load_q));

  // Cleared at once by rst_ni, checked between edges
  always @(negedge clk_i) begin
    if (!rst_ni && !enables_zero) tb_error("test-point enables high while rst_ni is low");
  end

  // Counts that a test compares with its own sessions. A drop that only a
  // watchdog explains passes the rules above, so a session or run that ends
  // without one must not add to watchdog_drops.
  int unsigned first_ticks = 0;
  int unsigned abort_drops = 0;
  int unsigned reset_drops = 0;
  int unsigned watchdog_drops = 0;
  logic        nonzero_q = 1'b0;

  always @(negedge clk_i) begin
    if (rst_ni && test_mode_i && first_tick) first_ticks++;
    if (rst_ni && test_mode_i && changed && enables_zero && !first_tick && !abort_acts &&
        !remote_abort && !undecoded_ending) begin
      watchdog_drops++;
    end
    if (rst_ni && test_mode_i && abort_acts && abort_age_q == 1 && abort_nonzero_q &&
        enables_zero) begin
      abort_drops++;
    end
    if (!rst_ni && nonzero_q) reset_drops++;
    nonzero_q = rst_ni && !enables_zero;
  end

  // ==========================================================================
  // Coverage
  // ==========================================================================

  // Session of the test, for the attributes of a phase boundary
  amb_session_cfg cfg;

  localparam int AT_RESEED       = 0;
  localparam int AT_INTERVAL_END = 1;
  localparam int AT_MASKED       = 2;
  localparam int AT_PLAIN        = 3;

  localparam int WIDTH_ONE   = 0;
  localparam int WIDTH_FULL  = 1;
  localparam int WIDTH_OTHER = 2;

  covergroup cg_tp_boundary with function sample (int kind);
    cp_kind : coverpoint kind {
      bins reseed       = {AT_RESEED};
      bins interval_end = {AT_INTERVAL_END};
      bins masked       = {AT_MASKED};
      bins plain        = {AT_PLAIN};
    }
  endgroup

  covergroup cg_tp_phase with function sample (int phase, bit topup);
    cp_phase : coverpoint phase {
      bins p0 = {0};
      bins p1 = {1};
      bins p2 = {2};
      bins p3 = {3};
      bins p4 = {4};
      bins p5 = {5};
      bins p6 = {6};
      bins p7 = {7};
    }
    cp_kind : coverpoint topup {
      bins bist  = {0};
      bins topup = {1};
    }
  endgroup

  // Every enable of a build at a range end seen high
  covergroup cg_tp_range with function sample (int ctrl_width, bit ctrl_all, int obs_width,
                                               bit obs_all);
    cp_ctrl_width : coverpoint ctrl_width {
      bins one   = {WIDTH_ONE};
      bins full  = {WIDTH_FULL};
      bins other = {WIDTH_OTHER};
    }
    cp_ctrl_all : coverpoint ctrl_all {bins all = {1};}
    cp_obs_width : coverpoint obs_width {
      bins one   = {WIDTH_ONE};
      bins full  = {WIDTH_FULL};
      bins other = {WIDTH_OTHER};
    }
    cp_obs_all : coverpoint obs_all {bins all = {1};}
    ctrl_x_all : cross cp_ctrl_width, cp_ctrl_all;
    obs_x_all : cross cp_obs_width, cp_obs_all;
  endgroup

  cg_tp_boundary boundary_cov = new();
  cg_tp_phase    phase_cov = new();
  cg_tp_range    range_cov = new();

  function automatic int width_class(int unsigned width);
    if (width == 1) return WIDTH_ONE;
    if (width == MAX_TP) return WIDTH_FULL;
    return WIDTH_OTHER;
  endfunction

  // Programmed enables, sampled at first ticks that follow the table
  int unsigned prior_phase;
  bit          ctrl_all_seen;
  bit          obs_all_seen;

  // Declared without initializers, which a static block would run only once
  always @(negedge clk_i) begin
    int unsigned phase;
    bit          marked;
    if (rst_ni && test_mode_i && first_tick && !abort_acts) begin
      phase         = expected_phase;
      marked        = 0;
      ctrl_all_seen = tp_ctrl_en_i == '1;
      obs_all_seen  = tp_obs_en_i == '1;
      phase_cov.sample(phase, topup_q);
      range_cov.sample(width_class(TP_CTRL), ctrl_all_seen, width_class(TP_OBS), obs_all_seen);
      if (load_q > 0 && load_q < pattern_count() && phase != prior_phase && cfg != null) begin
        if (cfg.reseed_period > 0 && load_q % cfg.reseed_period == 0) begin
          boundary_cov.sample(AT_RESEED);
          marked = 1;
        end
        if (cfg.interval_length > 0 && load_q % cfg.interval_length == cfg.interval_length - 1) begin
          boundary_cov.sample(AT_INTERVAL_END);
          marked = 1;
        end
        if (cfg.pattern_mask_enable && int'(cfg.pmask_entry_index(load_q)) >= 0) begin
          boundary_cov.sample(AT_MASKED);
          marked = 1;
        end
        if (!marked) boundary_cov.sample(AT_PLAIN);
      end
      prior_phase = phase;
    end
  end

endmodule
