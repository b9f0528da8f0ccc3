// ============================================================================
// amb_sched_int_top.sv : instances under one power-budget scheduler
// ============================================================================

`timescale 1ps / 1ps

module amb_sched_int_top;

  import amb_pkg::*;
  import amb_tb_pkg::*;

  // ==========================================================================
  // Build
  // ==========================================================================

  localparam int unsigned TILES       = 3;
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned BUDGET_W    = PWR_UNITS_W + 5;

  // The scheduler runs slower than every tile, and no period divides another
  localparam int unsigned SCHED_PS = 4013;
  localparam int unsigned TILE_PS[TILES] = '{3125, 2903, 3571};

  // ==========================================================================
  // Scheduler clock and reset
  // ==========================================================================

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever begin
      #(SCHED_PS / 2) clk = 1'b1;
      #(SCHED_PS - SCHED_PS / 2) clk = 1'b0;
    end
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Scheduler
  // ==========================================================================

  amb_apb_if apb_bus (
    .clk  (clk),
    .rst_n(rst_n)
  );

  assign apb_bus.cycle = cycle;

  logic [BUDGET_W-1:0]                budget;
  logic [TILES-1:0]                   tile_req;
  logic [TILES-1:0][PWR_UNITS_W-1:0]  tile_units;
  logic [TILES-1:0]                   tile_active;
  logic [TILES-1:0]                   tile_grant;
  logic                               irq;

  amb_sched #(
    .TILES      (TILES),
    .COST_LIMIT (PWR_LIMIT),
    .SYNC_STAGES(SYNC_STAGES)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .psel_i       (apb_bus.psel),
    .penable_i    (apb_bus.penable),
    .pwrite_i     (apb_bus.pwrite),
    .paddr_i      (apb_bus.paddr[11:0]),
    .pwdata_i     (apb_bus.pwdata),
    .pstrb_i      (apb_bus.pstrb),
    .pprot_i      (apb_bus.pprot),
    .pready_o     (apb_bus.pready),
    .prdata_o     (apb_bus.prdata),
    .pslverr_o    (apb_bus.pslverr),
    .budget_i     (budget),
    .tile_req_i   (tile_req),
    .tile_units_i (tile_units),
    .tile_active_i(tile_active),
    .tile_grant_o (tile_grant),
    .irq_o        (irq)
  );

  // ==========================================================================
  // Tiles
  // ==========================================================================

  typedef struct {
    int unsigned units;
    int unsigned intervals;
    int unsigned interval_length;
    int unsigned divider;
  } job_t;

  job_t        jobs[TILES][$];
  int unsigned jobs_done[TILES];
  int unsigned jobs_passed[TILES];
  logic [TILES-1:0] split_load;
  int unsigned pauses[TILES];
  int unsigned resumes[TILES];
  longint      load_ps[TILES];

  for (genvar t = 0; t < TILES; t++) begin : gen_tile
    amb_sched_int_tile #(
      .TILE     (t),
      .PERIOD_PS(TILE_PS[t]),
      .PWR_LIMIT(PWR_LIMIT)
    ) u_tile (
      .pwr_grant_i (tile_grant[t]),
      .pwr_req_o   (tile_req[t]),
      .pwr_units_o (tile_units[t]),
      .pwr_active_o(tile_active[t])
    );

    initial begin
      job_t job;
      bit   passed;
      jobs_done[t] = 0;
      jobs_passed[t] = 0;
      forever begin
        wait (jobs[t].size() > 0);
        job = jobs[t][0];
        u_tile.run_session(job.units, job.intervals, job.interval_length, job.divider, passed);
        void'(jobs[t].pop_front());
        jobs_done[t]++;
        if (passed) jobs_passed[t]++;
      end
    end

    assign pauses[t]     = u_tile.pauses;
    assign resumes[t]    = u_tile.resumes;
    assign split_load[t] = u_tile.split_now;
    assign load_ps[t]    = u_tile.load_cycles * longint'(TILE_PS[t]);
  end

  // ==========================================================================
  // Charged sum against the limit
  // ==========================================================================

  // The bench charges a tile from its own levels, not from the scheduler's
  // synchronized copies, so the sum is what the tiles really draw.
  logic [BUDGET_W-1:0] cap;
  logic [BUDGET_W-1:0] limit;
  logic [BUDGET_W-1:0] limit_q;
  logic [BUDGET_W-1:0] charged;
  longint              drop_cycle;
  longint              drop_bound;
  int unsigned         overshoots;
  longint              overshoot_span;
  longint              overshoot_span_bound;

  always_comb begin
    charged = '0;
    for (int unsigned t = 0; t < TILES; t++) begin
      if (tile_grant[t] || tile_active[t]) charged += BUDGET_W'(tile_units[t]);
    end
    limit = budget < cap ? budget : cap;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      limit_q    <= '0;
      drop_cycle <= -1;
    end else begin
      limit_q <= limit;
      if (limit < limit_q) drop_cycle <= cycle;
    end
  end

  // Overshoot bound after a limit drop, (4N + 2) T + max(H T, max P + S T),
  // where P is the tile's grant synchronizer plus the longest load period of
  // its session (a split load of two passes when chains are held). The active level's fall is seen up to one cycle after it
  // happens, and the bench's limit leads LIMIT by the budget register and
  // the limit register, so three cycles are added.
  int unsigned hold_cycles = 32;

  function automatic longint overshoot_bound();
    longint pause_ps = 0;
    longint pause;
    for (int unsigned t = 0; t < TILES; t++) begin
      if (pause_ps < load_ps[t] + 2 * longint'(TILE_PS[t])) pause_ps = load_ps[t] + 2 * longint'(TILE_PS[t]);
    end
    pause = (pause_ps + SCHED_PS - 1) / SCHED_PS + longint'(SYNC_STAGES);
    if (pause < longint'(hold_cycles)) pause = longint'(hold_cycles);
    return longint'(4 * TILES + 2) + pause + 3;
  endfunction

  always @(posedge clk) drop_bound <= overshoot_bound();

  // Longest time after a drop with the sum above the limit, for the log
  always @(posedge clk) begin
    if (rst_n && charged > limit && limit >= limit_q && drop_cycle >= 0 &&
        cycle - drop_cycle > overshoot_span) begin
      overshoot_span       <= cycle - drop_cycle;
      overshoot_span_bound <= drop_bound;
    end
  end

  logic after_drop;

  assign after_drop = limit < limit_q || (drop_cycle >= 0 && cycle - drop_cycle <= drop_bound);

  property charged_within_limit;
    @(posedge clk) disable iff (!rst_n) charged <= limit || after_drop;
  endproperty

  assert property (charged_within_limit)
  else begin
    overshoots++;
    tb_error($sformatf("charged sum %0d above the limit %0d in cycle %0d, %0d cycles after the last drop, bound %0d (grants %b, active %b, in a split load %b)",
                       charged, limit, cycle, drop_cycle < 0 ? -1 : cycle - drop_cycle, drop_bound,
                       tile_grant, tile_active, split_load));
  end

  // ==========================================================================
  // Functional coverage
  // ==========================================================================

  localparam int CASE_PAUSE      = 0;
  localparam int CASE_RESUME     = 1;
  localparam int CASE_DROP_TWO   = 2;
  localparam int CASE_WITHDRAWAL = 3;

  covergroup cg_sched_int with function sample (int kind);
    cp_case : coverpoint kind {
      bins pause_on_withdrawal = {CASE_PAUSE};
      bins resume              = {CASE_RESUME};
      bins drop_two_running    = {CASE_DROP_TWO};
      bins withdrawal          = {CASE_WITHDRAWAL};
    }
  endgroup

  cg_sched_int case_cov = new();
  int unsigned case_hits[4];

  function automatic void hit(int kind);
    case_cov.sample(kind);
    case_hits[kind]++;
  endfunction

  int unsigned pauses_q[TILES];
  int unsigned resumes_q[TILES];
  logic [TILES-1:0] grant_q;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned t = 0; t < TILES; t++) begin
        if (pauses[t] != pauses_q[t]) hit(CASE_PAUSE);
        if (resumes[t] != resumes_q[t]) hit(CASE_RESUME);
        if (grant_q[t] && !tile_grant[t] && tile_req[t]) hit(CASE_WITHDRAWAL);
        pauses_q[t]  = pauses[t];
        resumes_q[t] = resumes[t];
      end
      if (limit < limit_q && $countones(tile_active) >= 2) hit(CASE_DROP_TWO);
    end
    grant_q = tile_grant;
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  longint    max_cycles;
  bit [63:0] seed;
  amb_rng    rng;
  amb_rng    apb_rng;
  amb_apb_master apb;

  initial begin
    wait (max_cycles > 0);
    wait (cycle >= max_cycles);
    tb_error($sformatf("test watchdog: still running after %0d cycles", max_cycles));
    finish_test();
  end

  function automatic void finish_test();
    tb_finish($sformatf("%0d scheduler cycles", cycle));
  endfunction

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  localparam int LEVEL_REQ    = 0;
  localparam int LEVEL_GRANT  = 1;
  localparam int LEVEL_ACTIVE = 2;

  function automatic logic [TILES-1:0] levels(int kind);
    case (kind)
      LEVEL_REQ:   return tile_req;
      LEVEL_GRANT: return tile_grant;
      default:     return tile_active;
    endcase
  endfunction

  // Every tile of the mask at the level within the limit
  task automatic wait_for(string what, int unsigned limit, int kind, logic [TILES-1:0] mask,
                          bit level);
    bit met = 0;
    for (int unsigned n = 0; n < limit && !met; n++) begin
      @(negedge clk);
      met = level ? (levels(kind) & mask) == mask : (levels(kind) & mask) == '0;
    end
    if (!met) tb_error($sformatf("%s not seen within %0d cycles", what, limit));
  endtask

  function automatic int unsigned idle_jobs();
    int unsigned count = 0;
    for (int unsigned t = 0; t < TILES; t++) count += jobs[t].size() == 0;
    return count;
  endfunction

  task automatic wait_jobs(int unsigned limit);
    longint deadline = cycle + limit;
    while (idle_jobs() < TILES && cycle < deadline) @(negedge clk);
    if (idle_jobs() < TILES) tb_error($sformatf("sessions still running after %0d cycles", limit));
  endtask

  // ==========================================================================
  // Scheduler registers
  // ==========================================================================

  localparam bit [15:0]   SCHED_ID      = 16'h000;
  localparam bit [15:0]   SCHED_CAP     = 16'h008;
  localparam bit [15:0]   SCHED_AGE     = 16'h00C;
  localparam bit [15:0]   SCHED_CHARGED = 16'h014;
  localparam bit [15:0]   SCHED_HOLD    = 16'h028;
  localparam int unsigned CAP_RESET     = 13'h1FFF;

  // The bench's copy of CAP is lowered after the write and raised before it,
  // so that it never stands below the scheduler's own limit
  task automatic write_cap(int unsigned value);
    if (value > cap) cap = BUDGET_W'(value);
    apb.write_ok(SCHED_CAP, 32'(value));
    cap = BUDGET_W'(value);
  endtask

  // ==========================================================================
  // Budget 10: A (4) and B (6) run, C (3) waits, the budget drops to 8
  // ==========================================================================

  task automatic drop_with_three_tiles();
    int unsigned b_pauses = pauses[1];
    int unsigned b_resumes = resumes[1];
    budget = BUDGET_W'(10);
    jobs[0].push_back('{units: 4, intervals: 4, interval_length: 6, divider: 1});
    wait_for("grant of A", 20_000, LEVEL_GRANT, 3'b001, 1);
    jobs[1].push_back('{units: 6, intervals: 4, interval_length: 6, divider: 1});
    wait_for("A and B active", 20_000, LEVEL_ACTIVE, 3'b011, 1);
    jobs[2].push_back('{units: 3, intervals: 2, interval_length: 3, divider: 0});
    wait_for("request of C", 20_000, LEVEL_REQ, 3'b100, 1);
    wait_cycles(100);
    if (tile_grant[2]) tb_error("C granted with A and B charged against a budget of 10");

    // B is the newest grant, so it is the one withdrawn
    budget = BUDGET_W'(8);
    wait_for("withdrawal of B", 200, LEVEL_GRANT, 3'b010, 0);
    if (!tile_grant[0]) tb_error("A lost its grant, although withdrawing B makes the rest fit");
    wait_for("pause of B", 20_000, LEVEL_ACTIVE, 3'b010, 0);
    wait_for("grant of C", 2_000, LEVEL_GRANT, 3'b100, 1);
    wait_cycles(300);

    // Raised again: B resumes and every session ends
    budget = BUDGET_W'(16);
    wait_for("grant of B", 2_000, LEVEL_GRANT, 3'b010, 1);
    wait_jobs(400_000);
    if (pauses[1] == b_pauses || resumes[1] == b_resumes) begin
      tb_error($sformatf("B paused %0d and resumed %0d times, once each expected",
                         pauses[1] - b_pauses, resumes[1] - b_resumes));
    end
  endtask

  // ==========================================================================
  // Random costs and sessions under a moving budget
  // ==========================================================================

  task automatic random_traffic(int unsigned sessions);
    int unsigned most = PWR_LIMIT < 60 ? PWR_LIMIT : 60;
    for (int unsigned t = 0; t < TILES; t++) begin
      for (int unsigned n = 0; n < sessions; n++) begin
        jobs[t].push_back('{units: rng.range(1, most), intervals: rng.range(1, 4),
                            interval_length: rng.range(2, 6), divider: rng.below(3)});
      end
    end

    // A low level is held long enough for a pause, then the limit returns
    // high so that every session can end. Some drops come from CAP.
    while (idle_jobs() < TILES) begin
      int unsigned high = TILES * most;
      int unsigned level;
      bit          by_cap = rng.chance(25);
      if ($countones(tile_active) >= 2 && rng.chance(60)) begin
        level = rng.below(charged > 0 ? charged : 1);
      end else begin
        level = rng.range(most, high);
      end
      if (by_cap) begin
        budget = BUDGET_W'(high);
        write_cap(level);
      end else begin
        budget = BUDGET_W'(level);
      end
      wait_cycles(rng.range(300, 3_000));
      if (by_cap) write_cap(CAP_RESET);
      if (level < most) begin
        budget = BUDGET_W'(high);
        wait_cycles(rng.range(300, 3_000));
      end
    end
  endtask

  // ==========================================================================
  // Withdrawal inside a split final unload
  // ==========================================================================

  // With HOLD > 0 the final unload is two passes of L ticks, and the grant is
  // checked only before it, so the tile stays active to its end
  task automatic drop_in_final_unload();
    budget = BUDGET_W'(100);
    jobs[0].push_back('{units: 40, intervals: 1, interval_length: 3, divider: 2});
    wait (gen_tile[0].u_tile.final_unload_tick >= 0 &&
          gen_tile[0].u_tile.ticks >= gen_tile[0].u_tile.final_unload_tick + 2);
    @(negedge clk);
    if (!tile_grant[0] || !tile_active[0]) tb_error("tile 0 not granted and active in its final unload");
    budget = '0;
    wait_jobs(100_000);
    budget = BUDGET_W'(100);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string       name;
    int unsigned sessions = 4;
    bit [31:0]   value;
    if (!$value$plusargs("TEST=%s", name)) name = "sched_int";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("SESSIONS=%d", sessions));
    test_name  = name;
    rng        = new(seed);
    apb_rng    = new(seed ^ 64'h77);
    apb        = new(apb_bus, apb_rng);
    apb.check_waits = 0;
    max_cycles = 0;
    overshoot_span = 0;
    overshoot_span_bound = 0;
    rst_n      = 1'b0;
    budget     = '0;
    cap        = BUDGET_W'(CAP_RESET);
    apb.idle();
    $display("[%0t] %s: seed %0d, %0d tiles, PWR_LIMIT %0d, scheduler period %0d ps", $time,
             test_name, seed, TILES, PWR_LIMIT, SCHED_PS);
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    wait_cycles(4);
    max_cycles = 3_000_000;

    // Age limit above every wait of the directed case, so that C may pass
    // the withdrawn B
    apb.read_ok(SCHED_ID, value);
    if (value != 32'h414D_5320) tb_error($sformatf("scheduler ID %08h", value));
    apb.write_ok(SCHED_AGE, 32'd4000);
    apb.read_ok(SCHED_HOLD, value);
    hold_cycles = value[7:0];

    case (name)
      "sched_int": begin
        drop_with_three_tiles();
        random_traffic(sessions);
      end
      "sched_int_split": drop_in_final_unload();
      default: tb_error($sformatf("unknown test %s", name));
    endcase

    // Every charge released once the tiles are idle
    wait_cycles(4 * TILES + 16);
    apb.read_ok(SCHED_CHARGED, value);
    if (value != 0) tb_error($sformatf("CHARGED %08h with every tile idle", value));

    for (int unsigned t = 0; t < TILES; t++) begin
      tb_note($sformatf("tile %0d: %0d of %0d sessions passed, %0d pauses, %0d resumes", t,
                        jobs_passed[t], jobs_done[t], pauses[t], resumes[t]));
      if (jobs_passed[t] != jobs_done[t]) tb_error($sformatf("tile %0d: a session did not pass", t));
    end
    tb_note($sformatf("sum above the limit at most %0d cycles after a drop, against a bound of %0d then",
                      overshoot_span, overshoot_span_bound));
    tb_note($sformatf("cases: %0d pauses, %0d resumes, %0d withdrawals, %0d drops with two tiles active",
                      case_hits[CASE_PAUSE], case_hits[CASE_RESUME], case_hits[CASE_WITHDRAWAL],
                      case_hits[CASE_DROP_TWO]));
    if (name == "sched_int") begin
      foreach (case_hits[k]) if (case_hits[k] == 0) tb_error($sformatf("integration case %0d never reached", k));
    end
    finish_test();
  end

endmodule
