// ============================================================================
// amb_sched_int_tile.sv : one instance with its CUT, clock and driver
// ============================================================================

`timescale 1ps / 1ps

module amb_sched_int_tile
  import amb_pkg::*;
  import amb_tb_pkg::*;
#(
  parameter int unsigned TILE      = 0,
  parameter int unsigned PERIOD_PS = 3125,
  parameter int unsigned PWR_LIMIT = 255
) (
  input  logic                   pwr_grant_i,
  output logic                   pwr_req_o,
  output logic [PWR_UNITS_W-1:0] pwr_units_o,
  output logic                   pwr_active_o
);

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic   clk;
  logic   rst_n;
  longint cycle;
  bit [63:0] seed;

  // The first edge lands at a phase of its own, so that no two tiles and the
  // scheduler share edges for long
  initial begin
    amb_rng phase_rng;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    phase_rng = new(seed ^ (64'h51ED_0000 + 64'(TILE)));
    clk = 1'b0;
    #(phase_rng.below(PERIOD_PS) + 1);
    forever begin
      #(PERIOD_PS / 2) clk = 1'b1;
      #(PERIOD_PS - PERIOD_PS / 2) clk = 1'b0;
    end
  end

  initial begin
    cycle = 0;
    ticks = 0;
  end
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Instance, CUT and tile handshakes
  // ==========================================================================

  amb_apb_if apb_bus (
    .clk  (clk),
    .rst_n(rst_n)
  );

  assign apb_bus.cycle = cycle;

  localparam int unsigned LANES     = amb_cut_pkg::lanes_for(CHAINS, MAX_LEN);
  localparam int unsigned CUT_FLOPS = amb_cut_pkg::flop_count(LANES);
  localparam int unsigned LONGEST   = amb_cut_pkg::max_chain_length(CHAINS, LANES);
  localparam chain_vec_t  X_CHAINS  = chain_vec_t'(amb_cut_pkg::x_chain_mask(CHAINS, LANES));

  logic                 test_mode;
  logic [CHAINS-1:0]    scan_out;
  logic [CHAINS-1:0]    chain_shift_en;
  logic [GROUPS-1:0]    capture_en;
  logic                 sm_done;
  logic                 sm_pass;
  logic                 sm_error;
  logic [CUT_FLOPS-1:0] cut_state;
  logic [CUT_FLOPS-1:0] cut_x_flag;
  logic [TP_OBS-1:0]    cut_obs_state;
  logic [TP_OBS-1:0]    cut_obs_x_flag;

  // The tiles' CUTs start from different states
  amb_tb_tile #(
    .PWR_LIMIT(PWR_LIMIT),
    .CUT_SEED (TILE + 7)
  ) bench (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .apb_bus         (apb_bus),
    .ijtag_reset_ni  (rst_n),
    .test_mode_o     (test_mode),
    .pwr_req_o       (pwr_req_o),
    .pwr_grant_i     (pwr_grant_i),
    .pwr_units_o     (pwr_units_o),
    .pwr_active_o    (pwr_active_o),
    .cut_scan_out_o  (scan_out),
    .scan_out_i      (scan_out),
    .chain_shift_en_o(chain_shift_en),
    .capture_en_o    (capture_en),
    .cut_state_o     (cut_state),
    .cut_x_flag_o    (cut_x_flag),
    .cut_obs_state_o (cut_obs_state),
    .cut_obs_x_flag_o(cut_obs_x_flag),
    .sm_done_o       (sm_done),
    .sm_pass_o       (sm_pass),
    .sm_error_o      (sm_error)
  );

  // ==========================================================================
  // Power outputs
  // ==========================================================================

  // Cost of the session in progress, set before its start
  logic [PWR_UNITS_W-1:0] expected_units = '0;

  // The instance sees the grant two cycles after the port, so the handshake
  // is complete only in the second cycle with the port low
  property units_held;
    @(posedge clk) disable iff (!rst_n)
      ($past(pwr_req_o) || $past(pwr_grant_i) || $past(pwr_grant_i, 2)) |-> $stable(pwr_units_o);
  endproperty

  property units_before_request;
    @(posedge clk) disable iff (!rst_n) $rose(pwr_req_o) |-> $past(pwr_units_o) == expected_units;
  endproperty

  property active_inside_request;
    @(posedge clk) disable iff (!rst_n) pwr_active_o |-> pwr_req_o && test_mode;
  endproperty

  property active_with_enables;
    @(posedge clk) disable iff (!rst_n) ((|chain_shift_en) || (|capture_en)) |-> pwr_active_o;
  endproperty

  assert property (units_held)
  else tb_error($sformatf("tile %0d: pwr_units_o changed during the handshake", TILE));
  assert property (units_before_request)
  else tb_error($sformatf("tile %0d: pwr_units_o %0d when pwr_req_o rose, cost %0d", TILE,
                          $past(pwr_units_o), expected_units));
  assert property (active_inside_request)
  else tb_error($sformatf("tile %0d: pwr_active_o high with pwr_req_o or test_mode_o low", TILE));
  assert property (active_with_enables)
  else tb_error($sformatf("tile %0d: shift or capture enable with pwr_active_o low", TILE));

  // ==========================================================================
  // Pause and resume counts
  // ==========================================================================

  int unsigned pauses;
  int unsigned resumes;
  int unsigned withdrawals;
  logic        active_q;
  logic        grant_q;
  bit          paused;

  // A pause counts when STATUS.paused is read high, and a resume when the
  // active level rises after that
  always @(posedge clk) begin
    if (!rst_n) begin
      paused   = 0;
      active_q = 0;
      grant_q  = 0;
    end else begin
      if (grant_q && !pwr_grant_i && pwr_req_o) withdrawals++;
      if (!active_q && pwr_active_o && paused) begin
        resumes++;
        paused = 0;
      end
      active_q = pwr_active_o;
      grant_q  = pwr_grant_i;
    end
  end

  // ==========================================================================
  // Sessions
  // ==========================================================================

  // Inside load 0 or the final unload of a session with held chains
  function automatic bit in_split_load();
    if (split_ticks == 0 || first_tick < 0) return 0;
    return ticks < first_tick + split_ticks || ticks >= final_unload_tick;
  endfunction

  bit split_now;

  always @(posedge clk) split_now <= in_split_load();

  int unsigned done_rises;
  logic        done_q;

  // Ticks of every session so far, and the first tick of the final unload
  // of the session in progress
  longint      ticks;
  longint      first_tick = -1;
  longint      final_unload_tick = -1;
  int unsigned split_ticks;

  always @(posedge clk) begin
    if (rst_n && (|chain_shift_en)) ticks <= ticks + 1;
  end

  always @(negedge clk) begin
    if (rst_n && sm_done && !done_q) done_rises++;
    done_q = rst_n ? sm_done : 1'b0;
  end

  amb_rng         rng;
  amb_apb_master  apb;
  amb_store_image store;
  amb_model       gold_model;
  amb_session_cfg cfg;
  sig_t           golden[$];

  int unsigned    sessions_run;
  int unsigned    sessions_passed;
  longint         load_cycles;

  typedef amb_cut_pkg::amb_cut_ref#(CHAINS, GROUPS, LANES, TP_OBS) cut_ref_t;

  initial begin
    rst_n      = 1'b0;
    rng        = new(seed ^ (64'hA5A5_0000 + 64'(TILE)));
    apb        = new(apb_bus, rng);
    store      = new();
    gold_model = new();
    apb.mirrors.push_back(gold_model);
    apb.idle();
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
  end

  // Session code lives in a class because Verilator refuses a module
  // function marked no_inline_task that reaches into a class object
  class tile_driver;

    int unsigned faults;

    `include "amb_tb_session.svh"

    function automatic string name();
      return $sformatf("tile %0d", TILE);
    endfunction

    function automatic void fail(string message);
      faults++;
      tb_error(message);
    endfunction

    // Key-on programming of the build: k = 1, a fifth of the chains held,
    // reseeding and staggered double pulses
    function automatic amb_session_cfg session_cfg(int unsigned intervals, int unsigned interval_length,
                                                   int unsigned divider);
      amb_session_cfg session = new();
      session.length             = LONGEST < 16 ? 16 : LONGEST;
      session.intervals          = intervals;
      session.interval_length    = interval_length;
      session.divider            = 2'(divider);
      session.static_mask_enable = 1;
      session.static_mask        = X_CHAINS;
      session.dump_enable        = 1;
      session.hold               = CHAINS / 5;
      session.stride             = 3;
      session.double_pulse       = 1;
      session.stagger            = 1;
      foreach (session.k[g]) session.k[g] = 1;
      session.seed_count         = SEEDS < 4 ? SEEDS : 4;
      session.reseed_period      = 5;
      session.fill_seeds(rng);

      // Waits for the grant, pauses included, may span several of the other
      // tiles' sessions
      session.pwr_timeout = 16'hFFFF;
      if (!session.place_regions()) fail($sformatf("%s: store too small", name()));
      return session;
    endfunction

    // Goldens of the whole session from the model's stimulus and the CUT reference
    function automatic void compute_goldens();
      cut_ref_t    cut_ref = new(GROUP_FIRST);
      model_tick_t tick;
      chain_vec_t  response;
      chain_vec_t  unknown;
      chain_vec_t  drop;
      int          patterns;

      cut_ref.set_state(cut_state, cut_x_flag, cut_obs_state, cut_obs_x_flag, 1'b1);
      golden.delete();
      if (gold_model.start() != 0) begin
        fail($sformatf("%s: the model refused the session", name()));
        return;
      end
      patterns = gold_model.patterns();
      while (gold_model.next_tick(tick) == MODEL_OK) begin
        for (int unsigned c = 0; c < CHAINS; c++) begin
          response[c] = cut_ref.scan_out(c);
          unknown[c]  = cut_ref.x_out(c);
        end
        if (tick.observe) begin
          void'(gold_model.observe(response));
          drop = ~tick.shift_en | cfg.static_mask;
          if ((unknown & ~drop) != '0) fail($sformatf("%s: an unknown response is observed", name()));
        end
        cut_ref.shift(tick.shift_en, tick.scan_in);
        if (tick.last && tick.load < patterns) begin
          reference_capture(cut_ref, gold_model.tp_ctrl(tick.load), gold_model.tp_obs(tick.load));
        end
      end
      for (int k = 0; k < int'(cfg.intervals); k++) golden.push_back(gold_model.signature(k));
    endfunction

    // Store, registers and goldens of one session
    task automatic prepare_session(amb_session_cfg session, int unsigned units);
      cfg = session;
      store_session();
      program_registers(apb, cfg);
      apb.write_ok(REG_POWER, 32'(units));
      expected_units = PWR_UNITS_W'(units);
      make_cut_known();
      compute_goldens();
      store_goldens();
    endtask

    // One session from the APB start to a checked result
    task automatic run_session(int unsigned units, int unsigned intervals,
                               int unsigned interval_length, int unsigned divider,
                               output bit passed);
      amb_session_cfg session;
      bit [31:0]      status;
      longint         deadline;
      sig_t           dumped;
      int unsigned    rises;

      faults  = 0;
      session = session_cfg(intervals, interval_length, divider);
      wait (rst_n);
      prepare_session(session, units);
      // The longest load is a split load of two passes when chains are held
      load_cycles = longint'((session.split_loads() ? 2 : 1) * session.length * session.shift_period() +
                             session.window() + 6);
      first_tick        = ticks;
      final_unload_tick = ticks + longint'((session.patterns() + (session.split_loads() ? 1 : 0)) *
                                           session.length);
      split_ticks       = session.split_loads() ? 2 * session.length : 0;
      apb.write_ok(REG_CTRL, 32'h4);
      rises = done_rises;
      apb.write_ok(REG_CTRL, 32'h1);
      sessions_run++;

      // The limit covers long pauses on a withdrawn grant
      deadline = cycle + 4_000_000;
      while (done_rises == rises && cycle < deadline) begin
        apb.read_ok(REG_STATUS, status);
        if (status[7] && !paused) begin
          pauses++;
          paused = 1;
        end
      end
      if (done_rises == rises) fail($sformatf("%s: no result by cycle %0d", name(), cycle));
      repeat (4) @(negedge clk);

      apb.read_ok(REG_STATUS, status);
      if (status[3:2] != RESULT_PASS || !sm_pass || sm_error) begin
        fail($sformatf("%s: [%s] cost %0d posted result %0d (sm_pass %0b sm_error %0b)", name(),
                           cfg.describe(), units, status[3:2], sm_pass, sm_error));
      end
      for (int k = 0; k < int'(cfg.intervals); k++) begin
        read_dump(k, dumped);
        if (dumped != golden[k]) begin
          fail($sformatf("%s: interval %0d dumped %0h, model %0h", name(), k, dumped, golden[k]));
        end
      end
      if (pwr_active_o) fail($sformatf("%s: pwr_active_o high after the result", name()));
      passed = faults == 0;
      if (passed) sessions_passed++;
      tb_note($sformatf("%s: cost %0d, %0d x %0d patterns at d=%0d, %0d errors, %0d pauses so far",
                        name(), units, intervals, interval_length, 1 << divider, faults, pauses));
    endtask

  endclass

  tile_driver driver = new();

  task automatic run_session(int unsigned units, int unsigned intervals, int unsigned interval_length,
                             int unsigned divider, output bit passed);
    driver.run_session(units, intervals, interval_length, divider, passed);
  endtask

endmodule
