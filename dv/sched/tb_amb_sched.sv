// ============================================================================
// tb_amb_sched.sv : power scheduler unit testbench against the model
// ============================================================================

module tb_amb_sched
  import amb_sched_model_pkg::*;
#(
    parameter int unsigned TILES       = 8,
    parameter int unsigned COST_LIMIT  = 200,
    parameter int unsigned SYNC_STAGES = 2,
    parameter int unsigned CYCLES      = 40000
);

  // ==========================================================================
  // Timing
  // ==========================================================================

  // Scheduler edges fall on even picoseconds, tile edges on odd ones
  localparam int unsigned CLK_PS     = 3200;
  localparam int unsigned TILE_MIN   = 1400;
  localparam int unsigned TILE_MAX   = 6000;
  localparam int unsigned LOAD_MAX   = 80;
  localparam int unsigned GRANT_SYNC = 2;

  // Bounds of the specification in scheduler cycles
  localparam int S          = int'(SYNC_STAGES);
  localparam int N          = int'(TILES);
  localparam int DROP_BOUND = S;
  localparam int RELEASE    = S + 2 * N;
  localparam int WITHDRAWAL = 3 * N + 2;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam longint CLK_TIME   = {32'b0, CLK_PS};
  localparam longint S_TIME     = {32'b0, SYNC_STAGES * CLK_PS};

  typedef logic [UNITS_W-1:0] units_t;
  typedef logic [BUDGET_W-1:0] budget_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [          11:0] paddr = '0;
  logic [          31:0] pwdata = '0;
  logic [           3:0] pstrb = '0;
  logic [           2:0] pprot = '0;
  logic                  pready;
  logic [          31:0] prdata;
  logic                  pslverr;
  budget_t               budget = '0;
  logic [     TILES-1:0] tile_req;
  units_t                tile_units   [TILES];
  logic [TILES-1:0][UNITS_W-1:0] tile_units_packed;
  logic [     TILES-1:0] tile_active;
  logic [     TILES-1:0] tile_grant;
  logic                  irq;
  logic [     TILES-1:0] tile_rst_n = '1;

  always #(CLK_PS / 2) clk = ~clk;

  for (genvar t = 0; t < TILES; t++) begin : g_pack
    assign tile_units_packed[t] = tile_units[t];
  end

  amb_sched #(
      .TILES      (TILES),
      .COST_LIMIT (COST_LIMIT),
      .SYNC_STAGES(SYNC_STAGES)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .pready_o     (pready),
      .prdata_o     (prdata),
      .pslverr_o    (pslverr),
      .budget_i     (budget),
      .tile_req_i   (tile_req),
      .tile_units_i (tile_units_packed),
      .tile_active_i(tile_active),
      .tile_grant_o (tile_grant),
      .irq_o        (irq)
  );

  // ==========================================================================
  // Tiles
  // ==========================================================================

  // The seed comes from +SEED=n, else from the simulator's own seed
  function automatic int unsigned pick_seed();
    int unsigned value;
    if (!$value$plusargs("SEED=%d", value)) value = $urandom();
    return value;
  endfunction

  int unsigned seed = pick_seed();

  // ==========================================================================
  // Requesters
  // ==========================================================================

  // Knobs of the requesters, taken at every falling scheduler edge
  bit          tiles_random    = 0;
  int unsigned tiles_idle_max  = 60;
  int unsigned tiles_loads_max = 6;
  int unsigned tiles_load_max  = LOAD_MAX;
  int unsigned tiles_units_max = COST_LIMIT;
  int unsigned tiles_over      = 0;
  int unsigned tiles_timeout   = 0;
  int unsigned tiles_abort     = 0;
  int unsigned tiles_quick     = 0;
  bit          start_request [TILES];
  int unsigned start_units   [TILES];
  int unsigned start_loads   [TILES];
  int unsigned start_cycles  [TILES];
  int unsigned tile_period   [TILES];
  int unsigned tile_sessions [TILES];
  int unsigned tile_pauses   [TILES];
  int unsigned tile_timeouts [TILES];
  int unsigned tile_aborts   [TILES];
  int unsigned tile_stops    [TILES];
  int unsigned tile_quick    [TILES];
  longint      stop_time     [TILES];
  longint      tile_edge     [TILES];

  for (genvar t = 0; t < TILES; t++) begin : g_tile
    logic tile_clk;

    initial begin
      u_tile.rnd_seed(64'(seed) * 64'd1000003 + 64'(t) + 1);
      tile_period[t]   = tile_period_of(t);
      u_tile.period_ps = tile_period[t];
    end

    always @(posedge tile_clk) tile_edge[t] = $time;

    always @(negedge clk) begin
      u_tile.random_mode     = tiles_random;
      u_tile.idle_max        = tiles_idle_max;
      u_tile.loads_max       = tiles_loads_max;
      u_tile.load_max        = tiles_load_max;
      u_tile.units_max       = tiles_units_max;
      u_tile.over_percent    = tiles_over;
      u_tile.timeout_percent = tiles_timeout;
      u_tile.abort_percent   = tiles_abort;
      u_tile.quick_percent   = tiles_quick;
      u_tile.period_ps       = tile_period[t];
      u_tile.low_min_ps      = low_min_ps(t);
      tile_sessions[t] = u_tile.sessions;
      tile_pauses[t]   = u_tile.pauses;
      tile_timeouts[t] = u_tile.timeouts;
      tile_aborts[t]   = u_tile.aborts;
      tile_stops[t]    = u_tile.stops;
      tile_quick[t]    = u_tile.quick;
      if (stop_time[t] != 0) begin
        u_tile.stop_at_ps = stop_time[t];
        stop_time[t] = 0;
      end
      if (start_request[t]) begin
        u_tile.start(start_units[t], start_loads[t], start_cycles[t]);
        start_request[t] = 0;
      end
    end

    amb_sched_requester #(
        .TILE      (t),
        .COST_LIMIT(COST_LIMIT),
        .GRANT_SYNC(GRANT_SYNC)
    ) u_tile (
        .rst_ni  (tile_rst_n[t]),
        .grant_i (tile_grant[t]),
        .clk_o   (tile_clk),
        .req_o   (tile_req[t]),
        .units_o (tile_units[t]),
        .active_o(tile_active[t])
    );
  end

  // Low phase of a request between two handshakes: S + 1 scheduler cycles
  // and the tile's own grant synchronizer
  function automatic longint low_min_ps(int t);
    return S_TIME + CLK_TIME + GRANT_SYNC * {32'b0, tile_period[t]};
  endfunction

  // Periods are multiples of 4 ps so that every tile edge stays odd
  function automatic int unsigned tile_period_of(int t);
    longint unsigned mix = (64'(seed) * 64'd2654435761 + 64'(t) * 64'd40503) % 64'd1000003;
    return 4 * (TILE_MIN / 4 + int'(mix % 64'(int'((TILE_MAX - TILE_MIN) / 4))));
  endfunction

  // Starts one session on a tile, which must be idle
  task automatic tile_start(int t, int unsigned units, int unsigned loads, int unsigned load_cycles);
    @(posedge clk);
    start_units[t]   = units;
    start_loads[t]   = loads;
    start_cycles[t]  = load_cycles;
    start_request[t] = 1;
    if (load_cycles > load_longest) load_longest = load_cycles;
  endtask

  `include "amb_unit_rand.svh"

  // ==========================================================================
  // Model and its synchronizer view
  // ==========================================================================

  amb_sched_model #(TILES, COST_LIMIT, SYNC_STAGES) model = new();

  // Tile inputs as the scheduler's synchronizers sample them
  bit          sync_req    [SYNC_STAGES][TILES];
  bit          sync_active [SYNC_STAGES][TILES];
  int unsigned sync_units  [SYNC_STAGES][TILES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SYNC_STAGES; s++) begin
        for (int t = 0; t < TILES; t++) begin
          sync_req[s][t]    = 0;
          sync_active[s][t] = 0;
          sync_units[s][t]  = 0;
        end
      end
    end else begin
      for (int s = SYNC_STAGES - 1; s > 0; s--) begin
        sync_req[s]    = sync_req[s-1];
        sync_active[s] = sync_active[s-1];
        sync_units[s]  = sync_units[s-1];
      end
      for (int t = 0; t < TILES; t++) begin
        sync_req[0][t]    = tile_req[t];
        sync_active[0][t] = tile_active[t];
        sync_units[0][t]  = 32'(tile_units[t]);
      end
    end
  end

  // ==========================================================================
  // Reporting
  // ==========================================================================

  int unsigned errors = 0;
  longint      tick = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $display("ERROR TILES=%0d COST_LIMIT=%0d SYNC_STAGES=%0d seed %0d cycle %0d (since reset %0d): %s",
               TILES, COST_LIMIT, SYNC_STAGES, seed, tick, model.cycle, message);
    end
  endfunction

  function automatic void expect_true(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  // ==========================================================================
  // Stimulus state, changed by the test between clock edges
  // ==========================================================================

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strobe;
    int          id;
  } apb_op_t;

  typedef struct {
    logic [31:0] data;
    bit          error;
  } apb_result_t;

  apb_result_t apb_results[int];
  int          apb_next_id = 1;

  apb_op_t     apb_queue[$];
  bit          apb_random    = 0;
  int unsigned apb_gap_max   = 6;
  int unsigned apb_done      = 0;
  bit          reset_write   = 1;

  // APB driver state: 0 idle, 1 setup, 2 access
  int unsigned apb_state = 0;
  apb_op_t     apb_op;
  int unsigned apb_gap = 0;

  budget_t     budget_next = '0;
  bit          budget_random = 0;

  // Pending scheduler reset release, in negedges
  int unsigned reset_hold = 0;
  bit          access_after_reset = 0;

  // Age probe: raise the budget so that the decision cycle sees W = target
  bit          probe_armed = 0;
  int          probe_tile;
  int unsigned probe_target;
  budget_t     probe_budget;

  // ==========================================================================
  // Bounds checks state
  // ==========================================================================

  int unsigned check_limit;
  int unsigned check_limit_last = 0;
  longint      last_fall = -1_000_000;
  longint      fall_cycle = -1;
  longint      req_low_edge [TILES];
  longint      max_overshoot = 0;
  longint      overshoot_start = -1;

  // ==========================================================================
  // Coverage
  // ==========================================================================

  localparam int ST_IDLE      = 0;
  localparam int ST_WAITING   = 1;
  localparam int ST_GRANTED   = 2;
  localparam int ST_WITHDRAWN = 3;
  localparam int ST_CHARGED   = 4;
  localparam int ST_OVER      = 5;

  localparam int LC_RISE      = 0;
  localparam int LC_FALL_FITS = 1;
  localparam int LC_FALL_OVER = 2;

  localparam int AG_BYPASS    = 0;
  localparam int AG_BYPASS_LAST = 1;
  localparam int AG_BLOCK_AT  = 2;
  localparam int AG_BLOCK_PAST = 3;
  localparam int AG_STRICT    = 4;

  localparam int RD_SCHED     = 0;
  localparam int RD_TILE      = 1;

  localparam int AA_FALLS     = 0;
  localparam int AA_DROPPED   = 1;
  localparam int AA_CHARGED   = 2;

  covergroup cg_sched_limit with function sample (int state, int change);
    cp_state : coverpoint state {
      bins idle      = {ST_IDLE};
      bins waiting   = {ST_WAITING};
      bins granted   = {ST_GRANTED};
      bins withdrawn = {ST_WITHDRAWN};
      bins charged   = {ST_CHARGED};
      bins over      = {ST_OVER};
    }
    cp_change : coverpoint change {
      bins rise      = {LC_RISE};
      bins fall_fits = {LC_FALL_FITS};
      bins fall_over = {LC_FALL_OVER};
    }
    state_x_change : cross cp_state, cp_change;
  endgroup

  covergroup cg_sched_withdraw with function sample (int active, int count, int cause);
    cp_active : coverpoint active {
      bins loading = {1};
      bins before_load = {0};
    }
    cp_count : coverpoint count {
      bins one   = {1};
      bins two   = {2};
      bins more  = {[3:$]};
    }
    cp_cause : coverpoint cause {
      bins budget = {0};
      bins cap    = {1};
    }
  endgroup

  covergroup cg_sched_age with function sample (int kind);
    cp_kind : coverpoint kind {
      bins bypass      = {AG_BYPASS};
      bins bypass_last = {AG_BYPASS_LAST};
      bins block_at    = {AG_BLOCK_AT};
      bins block_past  = {AG_BLOCK_PAST};
      bins strict      = {AG_STRICT};
    }
  endgroup

  covergroup cg_sched_reset with function sample (int domain, int state);
    cp_domain : coverpoint domain {
      bins scheduler = {RD_SCHED};
      bins tile      = {RD_TILE};
    }
    cp_state : coverpoint state {
      bins idle      = {ST_IDLE};
      bins waiting   = {ST_WAITING};
      bins granted   = {ST_GRANTED};
      bins withdrawn = {ST_WITHDRAWN};
      bins charged   = {ST_CHARGED};
      bins over      = {ST_OVER};
    }
    domain_x_state : cross cp_domain, cp_state;
  endgroup

  covergroup cg_sched_apb with function sample (int kind);
    cp_kind : coverpoint kind {
      bins read          = {0};
      bins write         = {1};
      bins unmapped      = {2};
      bins read_only     = {3};
      bins tile_absent   = {4};
      bins during_reset  = {5};
      bins after_sched_reset = {6};
      bins after_tile_reset  = {7};
      bins partial_strobe    = {8};
    }
  endgroup

  // A grant decided in the last cycle of its request, a request seen again
  // before the drop of its grant is booked, and a take held back by the
  // charge of the tile's last grant
  covergroup cg_sched_again with function sample (int kind);
    cp_kind : coverpoint kind {
      bins grant_as_request_falls = {AA_FALLS};
      bins ask_while_dropped      = {AA_DROPPED};
      bins take_after_charge      = {AA_CHARGED};
    }
  endgroup

  cg_sched_limit    limit_cg    = new();
  cg_sched_withdraw withdraw_cg = new();
  cg_sched_age      age_cg      = new();
  cg_sched_reset    reset_cg    = new();
  cg_sched_apb      apb_cg      = new();
  cg_sched_again    again_cg    = new();

  function automatic int tile_state(int t);
    if (model.over[t]) return ST_OVER;
    if (model.grant[t]) return ST_GRANTED;
    if (model.withdrawn[t] && model.charged[t]) return ST_WITHDRAWN;
    if (model.charged[t]) return ST_CHARGED;
    if (model.waiting(t)) return ST_WAITING;
    return ST_IDLE;
  endfunction

  // ==========================================================================
  // Per-cycle check, model step and drive
  // ==========================================================================

  int unsigned withdrawals_since_fall = 0;
  int          fall_cause = 0;
  int unsigned limit_before;
  bit          r_view [TILES];
  bit          a_view [TILES];
  int unsigned u_view [TILES];
  apb_in_t     apb_now;
  longint      grants_made = 0;
  longint      withdrawals_made = 0;
  longint      bypasses = 0;
  longint      grants_as_falls = 0;
  longint      asks_while_dropped = 0;
  longint      takes_after_charge = 0;
  int          grant_decided = -1;
  bit          r_before [TILES];
  bit          taken_before [TILES];

  always @(negedge clk) begin
    tick++;
    if (!rst_n) begin
      in_reset_cycle();
    end else begin
      compare();
      for (int t = 0; t < TILES; t++) begin
        r_view[t] = sync_req[SYNC_STAGES-1][t];
        a_view[t] = sync_active[SYNC_STAGES-1][t];
        u_view[t] = sync_units[SYNC_STAGES-1][t];
      end

      // Inputs driven now are sampled at the end of this cycle
      drive_budget();
      drive_apb();
      apb_now = '{psel, penable, pwrite, paddr, pwdata, pstrb};
      limit_before = model.limit;
      before_step();
      model.step(r_view, a_view, u_view, int'(budget), apb_now);
      after_step();
    end
    bounds();
    if (trace_from >= 0 && tick >= trace_from && tick < trace_from + 4000) trace();
  end

  longint trace_from = -1;

  initial begin
    if (!$value$plusargs("TRACE=%d", trace_from)) trace_from = -1;
  end

  task automatic trace();
    string line = $sformatf("%0d rst %b limit %0d charged %0d granted %0d |", tick, rst_n, model.limit,
                            model.charged_sum, model.granted_sum);
    for (int t = 0; t < TILES; t++) begin
      line = {line, $sformatf(" %0d:%b%b%b/%0d c%b h%0d", t, tile_req[t], tile_active[t], tile_grant[t],
                              tile_units[t], model.charged[t], model.hold[t])};
    end
    $display("%s", line);
  endtask

  task automatic in_reset_cycle();
    expect_true(tile_grant == '0, $sformatf("grants %b in reset", tile_grant));
    expect_true(!pready, "pready_o high in reset");
    expect_true(!irq, "irq_o high in reset");
    // A transfer cut by the reset is sent again after it
    if (apb_state != 0) begin
      apb_queue.push_front(apb_op);
      apb_state = 0;
    end

    // A write to CAP held through the reset must not complete
    if (reset_write) begin
      penable = psel;
      psel    = 1'b1;
      pwrite  = 1'b1;
      paddr   = ADDR_CAP;
      pwdata  = 32'h5;
      pstrb   = 4'hF;
      if (psel && penable) apb_cg.sample(5);
    end
    drive_budget();
    model.reset();
    model.budget_q = 32'(budget);
    grant_decided = -1;
    for (int t = 0; t < TILES; t++) r_before[t] = 0;
    if (reset_hold > 0) begin
      reset_hold--;
      if (reset_hold == 0) begin
        // Synchronous release, with an access in the first cycle after it
        psel    = 1'b0;
        penable = 1'b0;
        apb_state = 0;
        rst_n = 1'b1;
        if (access_after_reset) begin
          apb_queue.push_front('{0, ADDR_CAP, '0, '0, 0});
          apb_gap = 0;
          apb_cg.sample(6);
        end
      end
    end
  endtask

  // A grant mismatch is reported when it first differs, so that it does not
  // hide the checks that follow it
  logic [TILES-1:0] grant_expected_last = '0;
  logic [TILES-1:0] grant_seen_last = '0;

  task automatic compare();
    logic [TILES-1:0] expected = model.grants();
    if (tile_grant !== expected && (tile_grant !== grant_seen_last || expected !== grant_expected_last)) begin
      fail($sformatf("tile_grant_o expected %b seen %b", expected, tile_grant));
    end
    grant_expected_last = expected;
    grant_seen_last     = tile_grant;
    if (irq !== model.irq) fail($sformatf("irq_o expected %b seen %b", model.irq, irq));
    if (pready !== model.apb_ready()) begin
      fail($sformatf("pready_o expected %b seen %b", model.apb_ready(), pready));
    end
  endtask

  // ==========================================================================
  // Budget
  // ==========================================================================

  task automatic drive_budget();
    int unsigned total;
    if (probe_armed && model.wait_time[probe_tile] + 2 == probe_target && model.waiting(probe_tile)) begin
      budget_next = probe_budget;
      probe_armed = 0;
    end else if (budget_random && rst_n && chance(1)) begin
      total = 0;
      for (int t = 0; t < TILES; t++) total += model.cost[t];
      case (rnd(8))
        0:       budget_next = '0;
        1:       budget_next = budget_t'(rnd(40));
        2, 3:    budget_next = budget_t'(total / 2 + rnd(total / 2 + 1));
        4:       budget_next = budget_t'(total + rnd(200));
        default: budget_next = budget_t'(rnd(COST_LIMIT * TILES / 2 + 2));
      endcase
    end
    budget = budget_next;
  endtask

  // ==========================================================================
  // APB
  // ==========================================================================

  function automatic apb_op_t random_op();
    apb_op_t op;
    int unsigned pick = rnd(100);
    op.id     = 0;
    op.write  = 0;
    op.strobe = 4'hF;
    op.data   = 32'(rnd64());
    if (pick < 40) begin
      op.addr = ADDR_TILE_STATE + 12'(8 * rnd(TILES) + 4 * rnd(2));
    end else if (pick < 60) begin
      op.addr = 12'(4 * rnd(11));
    end else if (pick < 64) begin
      op.write = 1;
      op.addr  = ADDR_CAP;
      op.data  = chance(70) ? 32'h1FFF : 32'(rnd(COST_LIMIT * TILES / 2 + 1));
    end else if (pick < 68) begin
      op.write = 1;
      op.addr  = ADDR_AGE;
      op.data  = 32'(rnd(300));
    end else if (pick < 74) begin
      op.write = 1;
      op.addr  = chance(50) ? ADDR_IRQ_STATUS : ADDR_IRQ_ENABLE;
      op.data  = 32'(rnd(4));
    end else if (pick < 77) begin
      op.write = 1;
      op.addr  = ADDR_ERR_LOG;
      op.data  = 32'h8000_0000;
    end else if (pick < 78) begin
      op.write = 1;
      op.addr  = ADDR_HOLD;
      op.data  = 32'(rnd_between(int'(hold_floor()), 64));
    end else if (pick < 84) begin
      // Unmapped words and absent tiles
      op.write = chance(50);
      if (chance(30)) op.addr = 12'(rnd(4096));
      else op.addr  = chance(50) ? 12'(32'h02C + 4 * rnd(53)) : 12'(32'(ADDR_TILE_STATE) + 8 * TILES + 4 * rnd(2 * (32 - TILES) + 40));
    end else if (pick < 90) begin
      // Read-only registers
      op.write = 1;
      op.addr  = chance(50) ? 12'(4 * rnd(7)) : 12'(32'(ADDR_TILE_STATE) + 8 * rnd(TILES));
      if (op.addr == ADDR_CAP || op.addr == ADDR_AGE) op.addr = ADDR_LIMIT;
    end else begin
      op.write  = chance(50);
      op.addr   = chance(50) ? ADDR_CAP : ADDR_AGE;
      op.strobe = 4'(rnd(16));
      if (op.addr == ADDR_AGE && op.write) op.data = 32'(rnd(400)) | (32'(rnd(65536)) << 16);
    end
    op.addr[1:0] = 2'(rnd(4));
    return op;
  endfunction

  task automatic start_apb_now();
    apb_op = apb_queue.pop_front();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = apb_op.write;
    paddr   = apb_op.addr;
    pwdata  = apb_op.data;
    pstrb   = apb_op.write ? apb_op.strobe : 4'b0;
    pprot   = 3'(rnd(8));
    apb_state = 1;
  endtask

  // Signals change after the falling edge, so a transfer whose PREADY is seen
  // here completes at the next rising edge and the next setup follows it
  task automatic drive_apb();
    case (apb_state)
      0: begin
        psel    = 1'b0;
        penable = 1'b0;
        if (apb_gap > 0) begin
          apb_gap--;
        end else begin
          if (apb_queue.size() == 0 && apb_random && chance(20)) apb_queue.push_back(random_op());
          if (apb_queue.size() > 0) start_apb_now();
        end
      end
      1: begin
        penable = 1'b1;
        apb_state = 2;
      end
      default: begin
        if (pready) begin
          check_response();
          apb_state = 0;
          apb_gap = rnd(apb_gap_max + 1);
          if (chance(50)) apb_gap = 0;
          apb_done++;
        end
      end
    endcase
  endtask

  task automatic check_response();
    bit          read_only;
    bit          error = !model.mapped(apb_op.addr, read_only) || (apb_op.write && read_only);
    logic [31:0] late = model.read(apb_op.addr);
    if (apb_op.id != 0) apb_results[apb_op.id] = '{prdata, pslverr};
    if (pslverr !== model.apb_error) begin
      fail($sformatf("%s 0x%03h: pslverr_o expected %b seen %b", apb_op.write ? "write" : "read",
                     apb_op.addr, model.apb_error, pslverr));
    end
    if (!apb_op.write && prdata !== model.apb_rdata && (error || prdata !== late)) begin
      fail($sformatf("read 0x%03h: prdata_o expected 0x%08h (or 0x%08h a cycle later) seen 0x%08h",
                     apb_op.addr, model.apb_rdata, late, prdata));
    end
    if (error) apb_cg.sample(apb_op.write && read_only ? 3 : (({apb_op.addr[11:2], 2'b0} >= ADDR_TILE_STATE) ? 4 : 2));
    else apb_cg.sample(apb_op.write ? 1 : 0);
    if (apb_op.write && apb_op.strobe != 4'hF && !error) apb_cg.sample(8);
  endtask

  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] rdata,
                            output bit error);
    int id = apb_next_id++;
    apb_queue.push_back('{write, addr, data, 4'hF, id});
    while (!apb_results.exists(id)) @(posedge clk);
    rdata = apb_results[id].data;
    error = apb_results[id].error;
    apb_results.delete(id);
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit          error;
    apb_access(1, addr, data, rdata, error);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] rdata);
    bit error;
    apb_access(0, addr, '0, rdata, error);
  endtask

  // ==========================================================================
  // Around each step: coverage and event bookkeeping
  // ==========================================================================

  function automatic void before_step();
    for (int t = 0; t < TILES; t++) begin
      if (r_view[t] && model.dropped[t]) begin
        asks_while_dropped++;
        again_cg.sample(AA_DROPPED);
      end
      taken_before[t] = model.taken[t];
    end
  endfunction

  task automatic after_step();
    int unsigned granted;
    if (grant_decided >= 0 && !model.r[grant_decided]) begin
      grants_as_falls++;
      again_cg.sample(AA_FALLS);
    end
    grant_decided = model.events.grant;
    for (int t = 0; t < TILES; t++) begin
      if (model.taken[t] && !taken_before[t] && r_before[t]) begin
        takes_after_charge++;
        again_cg.sample(AA_CHARGED);
      end
      r_before[t] = model.r[t];
    end
    if (model.events.grant >= 0) grants_made++;
    if (model.events.withdraw >= 0) begin
      withdrawals_made++;
      withdrawals_since_fall++;
      withdraw_cg.sample(int'(model.a[model.events.withdraw]), withdrawals_since_fall, fall_cause);
    end
    if (model.events.grant >= 0 && model.events.bypassed >= 0) begin
      bypasses++;
      age_cg.sample(model.wait_time[model.events.bypassed] + 1 == model.age ? AG_BYPASS_LAST : AG_BYPASS);
    end
    if (model.events.blocked >= 0 && model.events.grant < 0) begin
      for (int o = 0; o < TILES; o++) begin
        if (model.waiting(o) && model.older(o, model.events.blocked) && model.wait_time[o] >= model.age) begin
          if (model.age == 0) age_cg.sample(AG_STRICT);
          else age_cg.sample(model.wait_time[o] == model.age ? AG_BLOCK_AT : AG_BLOCK_PAST);
        end
      end
    end

    // Limit change, sampled for every tile
    if (model.limit != limit_before) begin
      granted = model.granted_cost();
      for (int t = 0; t < TILES; t++) begin
        limit_cg.sample(tile_state(t), model.limit > limit_before ? LC_RISE :
                        (granted > model.limit ? LC_FALL_OVER : LC_FALL_FITS));
      end
      if (model.limit < limit_before) begin
        withdrawals_since_fall = 0;
        fall_cause = (model.cap < model.budget_q) ? 1 : 0;
      end
    end
  endtask

  // ==========================================================================
  // Bounds of the specification, independent of the model
  // ==========================================================================

  int unsigned load_longest = LOAD_MAX;
  longint      first_grant = -1;
  longint      active_at_start;
  int unsigned reset_hold_limit = HOLD_RESET;
  bit          sampled_last [TILES];
  bit          grant_last   [TILES];
  int unsigned grant_cost   [TILES];
  bit          req_last     [TILES];
  int unsigned req_cost     [TILES];
  longint      req_rise     [TILES];
  longint      grant_rise   [TILES];
  bit          stale_seen   [TILES];
  int unsigned limit_last_cycle = 0;

  function automatic longint slowest_period();
    longint slowest = 0;
    for (int t = 0; t < TILES; t++) if ({32'b0, tile_period[t]} > slowest) slowest = {32'b0, tile_period[t]};
    return slowest;
  endfunction

  // Overshoot bound: 4N + 2 cycles plus the larger of H and S plus P, where
  // P is the slowest tile's longest time from its grant falling to its
  // active level falling (its grant synchronizer, the sampling edge and one
  // load)
  function automatic longint overshoot_bound();
    longint loads = {32'b0, load_longest};
    longint fixed = {32'b0, 4 * N + 2};
    longint period = {32'b0, CLK_PS};
    longint sync = {32'b0, GRANT_SYNC + 2};
    longint hold = {32'b0, model.hold_limit};
    longint tail = ((sync + loads) * slowest_period() + period - 1) / period + longint'(S);
    return fixed + ((hold > tail) ? hold : tail);
  endfunction

  // Smallest HOLD that covers a tile starting a load on a grant it saw just
  // before the withdrawal: S + 1 plus its grant synchronizer and sampling edge
  function automatic int unsigned hold_floor();
    longint period = {32'b0, CLK_PS};
    longint sync = {32'b0, GRANT_SYNC + 1};
    return 32'(S + 2) + 32'((sync * slowest_period() + period - 1) / period);
  endfunction

  task automatic bounds();
    int unsigned      draw = 0;
    int unsigned      granted = 0;
    logic [TILES-1:0] late_grants;

    // The limit register, held through a reset of the scheduler so that a
    // reset alone counts as no fall
    if (rst_n && model.cycle >= 2) check_limit = limit_before;
    if (check_limit < check_limit_last) begin
      last_fall  = tick;
      fall_cycle = tick;
    end
    check_limit_last = check_limit;

    // A loading tile draws its own cost, a granted one is charged the cost
    // that its request stated when it rose
    for (int t = 0; t < TILES; t++) begin
      if (tile_req[t] && !req_last[t]) begin
        req_rise[t]   = tick;
        req_cost[t]   = 32'(tile_units[t]);
        stale_seen[t] = 0;
      end
      req_last[t] = tile_req[t];
      if (tile_grant[t] && !grant_last[t]) begin
        grant_rise[t] = tick;
        grant_cost[t] = req_cost[t];
      end
      if (tile_active[t]) draw += 32'(tile_units[t]);
      else if (tile_grant[t]) draw += grant_cost[t];
      if (tile_grant[t]) granted += grant_cost[t];
    end

    // Grants that rose in this cycle were decided in the last one, against
    // its limit and a charged sum that held every other grant
    for (int t = 0; t < TILES; t++) begin
      if (rst_n && tile_grant[t] && !grant_last[t] && granted > limit_last_cycle) begin
        fail($sformatf("tile %0d granted at a stated cost of %0d, granted costs %0d against a limit of %0d",
                       t, grant_cost[t], granted, limit_last_cycle));
      end
    end

    // No grant of an earlier request serves the current one
    for (int t = 0; t < TILES; t++) begin
      if (tile_req[t] && tile_grant[t] && grant_rise[t] < req_rise[t] && !stale_seen[t]) begin
        fail($sformatf("tile %0d request of cost %0d, raised in cycle %0d, sees a grant that rose in cycle %0d",
                       t, req_cost[t], req_rise[t], grant_rise[t]));
        stale_seen[t] = 1;
      end
      grant_last[t] = tile_grant[t];
    end
    limit_last_cycle = check_limit;

    // Charged sum within the limit outside the overshoot window
    if (draw > check_limit) begin
      if (overshoot_start < 0) overshoot_start = tick;
      if (tick - last_fall > overshoot_bound()) begin
        fail($sformatf("drawn %0d units against a limit of %0d, %0d cycles after the last fall, bound %0d",
                       draw, check_limit, tick - last_fall, overshoot_bound()));
        last_fall = tick;
      end
    end else if (overshoot_start >= 0) begin
      if (tick - overshoot_start > max_overshoot) max_overshoot = tick - overshoot_start;
      overshoot_start = -1;
    end

    // Withdrawals complete within D cycles of a fall
    if (rst_n && fall_cycle >= 0 && tick - fall_cycle == longint'(WITHDRAWAL)) begin
      if (granted > check_limit) begin
        fail($sformatf("granted %0d units against a limit of %0d, %0d cycles after it fell",
                       granted, check_limit, WITHDRAWAL));
      end
      fall_cycle = -1;
    end

    // Drop bound from the first edge that samples a request low, one report
    // for every tile late in a cycle
    late_grants = '0;
    for (int t = 0; t < TILES; t++) begin
      if (!rst_n) begin
        req_low_edge[t] = -1;
      end else if (sampled_last[t] && !sync_req[0][t]) begin
        req_low_edge[t] = tick;
      end else if (sync_req[0][t]) begin
        req_low_edge[t] = -1;
      end
      sampled_last[t] = rst_n && sync_req[0][t];
      if (req_low_edge[t] >= 0 && tick - req_low_edge[t] >= longint'(DROP_BOUND) && tile_grant[t]) begin
        late_grants[t]  = 1'b1;
        req_low_edge[t] = -1;
      end
    end
    if (late_grants != '0) begin
      fail($sformatf("grants %b still high %0d cycles after their requests were sampled low", late_grants,
                     DROP_BOUND));
    end

    // First grant after a reset of the scheduler
    if (!rst_n) begin
      first_grant = -1;
      reset_hold_limit = HOLD_RESET;
    end else begin
      // HOLD may be written after the reset, so the lowest value since counts
      if (model.hold_limit < reset_hold_limit) reset_hold_limit = model.hold_limit;
      if (model.cycle == {32'b0, S + 1}) begin
        active_at_start = 0;
        for (int t = 0; t < TILES; t++) active_at_start += a_view[t];
      end
      if (first_grant < 0 && tile_grant != '0) begin
        first_grant = model.cycle - 1;
        if (first_grant < {32'b0, S + 1} || first_grant < {32'b0, reset_hold_limit} ||
            (active_at_start > 0 && first_grant < {32'b0, S + 2} + active_at_start)) begin
          fail($sformatf("first grant in cycle %0d after reset with %0d tiles active", first_grant,
                         active_at_start));
        end
      end
    end
  endtask

  // ==========================================================================
  // Scheduler and tile resets
  // ==========================================================================

  // The reset spans at least one rising edge, as the reset contract demands
  task automatic sched_reset(int unsigned cycles, bit access_after = 1);
    for (int t = 0; t < TILES; t++) reset_cg.sample(RD_SCHED, tile_state(t));
    #(rnd(CLK_PS / 2 - 2) * 2 + 1);
    rst_n = 1'b0;
    access_after_reset = access_after;
    reset_hold = cycles + 1;
    while (!rst_n) @(posedge clk);
  endtask

  task automatic tile_reset(int t, int unsigned picoseconds, bit access_after = 1);
    reset_cg.sample(RD_TILE, tile_state(t));
    #(2 * rnd(CLK_PS / 2) + 1);
    tile_rst_n[t] = 1'b0;
    #(picoseconds | 1);
    tile_rst_n[t] = 1'b1;
    if (access_after) begin
      @(negedge clk);
      apb_queue.push_front('{0, ADDR_TILE_STATE + 12'(8 * t), '0, 4'hF, 0});
      apb_gap = 0;
      apb_cg.sample(7);
    end
  endtask

  // ==========================================================================
  // Test helpers
  // ==========================================================================

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_budget(int unsigned value);
    @(posedge clk);
    budget_next = budget_t'(value);
  endtask

  // Waits until a tile's grant has the level, fails after limit cycles
  task automatic await_grant(int t, bit level, int limit, string what);
    int waited = 0;
    while (tile_grant[t] !== level && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (tile_grant[t] !== level) fail($sformatf("%s: tile %0d grant not %b within %0d cycles", what, t, level, limit));
  endtask

  task automatic await_active(int t, bit level, int unsigned limit, string what);
    int unsigned waited = 0;
    while (tile_active[t] !== level && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (tile_active[t] !== level) fail($sformatf("%s: tile %0d active not %b within %0d cycles", what, t, level, limit));
  endtask

  task automatic await_idle(int unsigned limit);
    int unsigned waited = 0;
    bit          busy = 1;
    while (busy && waited < limit) begin
      busy = 0;
      for (int t = 0; t < TILES; t++) if (tile_req[t] || tile_grant[t] || model.charged[t]) busy = 1;
      @(posedge clk);
      waited++;
    end
    if (busy) fail($sformatf("tiles not idle within %0d cycles", limit));
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  // Budget zero at key-on, then raised, with an over-limit request logged
  task automatic case_key_on();
    int unsigned count = (TILES < 4) ? TILES : 4;
    int unsigned total = 0;
    int          over_tile = (COST_LIMIT < 255) ? int'(count) - 1 : -1;
    int unsigned cost;
    logic [31:0] data;

    $display("case key-on: budget 0, %0d requests, over-limit tile %0d", count, over_tile);
    apb_write(ADDR_IRQ_ENABLE, 32'h3);
    for (int t = 0; t < count; t++) begin
      cost = (t == over_tile) ? COST_LIMIT + 1 : 1 + rnd(COST_LIMIT < 40 ? COST_LIMIT : 40);
      if (t != over_tile) total += cost;
      tile_start(t, cost, 2, 200);
    end
    cycles(200);
    expect_true(tile_grant == '0, "key-on: a request was granted at budget 0");
    if (over_tile >= 0) begin
      apb_read(ADDR_ERR_LOG, data);
      expect_true(data[31] && data[12:8] == 5'(over_tile) && data[7:0] == 8'(COST_LIMIT + 1),
                  $sformatf("key-on: ERR_LOG 0x%08h", data));
      expect_true(irq === 1'b1, "key-on: irq_o low after an over-limit request");
    end

    // Every request that fits is granted within two cycles per request
    set_budget(total);
    cycles(2 * count + 3);
    for (int t = 0; t < count; t++) begin
      if (t == over_tile) expect_true(!tile_grant[t], "key-on: over-limit request granted");
      else expect_true(tile_grant[t], $sformatf("key-on: tile %0d not granted", t));
    end

    apb_write(ADDR_ERR_LOG, 32'h8000_0000);
    apb_write(ADDR_IRQ_STATUS, 32'h3);
    apb_read(ADDR_ERR_LOG, data);
    expect_true(data == '0, $sformatf("key-on: ERR_LOG 0x%08h after its clear", data));
    await_done(count, over_tile, 20000);

    // The over-limit tile recovers only through its own reset
    if (over_tile >= 0) begin
      expect_true(tile_req[over_tile], "key-on: over-limit request fell without a reset");
      tile_reset(over_tile, 3 * tile_period[over_tile]);
      cycles(RELEASE + 4);
      tile_start(over_tile, COST_LIMIT, 1, 20);
      set_budget(COST_LIMIT);
      await_grant(over_tile, 1, 2000, "key-on: tile after its reset");
    end
    await_idle(20000);
  endtask

  // Waits until the first count tiles, apart from skip, have ended their sessions
  task automatic await_done(int unsigned count, int skip, int unsigned limit);
    int unsigned waited = 0;
    bit          busy = 1;
    while (busy && waited < limit) begin
      @(posedge clk);
      waited++;
      busy = 0;
      for (int t = 0; t < count; t++) if (t != skip && (tile_req[t] || tile_grant[t])) busy = 1;
    end
    if (busy) fail($sformatf("sessions not done within %0d cycles", limit));
  endtask

  // Tiles of the directed cases, as variables so that TILES = 2 elaborates
  int tile_A = 0;
  int tile_B = 1;
  int tile_C = 2;

  // Budget 10, A (4) and B (6) granted, C (3) waiting, then budget 8
  task automatic case_drop();
    int unsigned waited;
    $display("case L1: budget 10 to 8 with A 4, B 6 and C 3");
    apb_write(ADDR_AGE, 32'hFFFF);
    set_budget(10);
    tile_start(tile_A, 4, 3, 150);
    await_active(tile_A, 1, 2000, "L1 A");
    tile_start(tile_B, 6, 3, 150);
    await_active(tile_B, 1, 2000, "L1 B");
    tile_start(tile_C, 3, 1, 30);
    cycles(60);
    expect_true(!tile_grant[tile_C], "L1: C granted against a full budget");

    set_budget(8);
    waited = 0;
    while (tile_grant[tile_B] && waited < int'(WITHDRAWAL + 4)) begin
      @(posedge clk);
      waited++;
    end
    expect_true(!tile_grant[tile_B], "L1: B not withdrawn");
    expect_true(tile_grant[tile_A], "L1: A withdrawn");

    // C waits while B still loads, and is granted after B's charge ends
    while (tile_active[tile_B]) begin
      expect_true(!tile_grant[tile_C], "L1: C granted while B still loads");
      @(posedge clk);
    end
    await_grant(tile_C, 1, RELEASE + 2 * S + 8, "L1 C after B paused");
    set_budget(20);
    await_idle(20000);
    apb_write(ADDR_AGE, 32'h100);
  endtask

  // A (6) loads, B (6) and C (3) wait, the budget rises when W of B is target
  task automatic age_probe(int unsigned age_limit, int unsigned target, bit bypass);
    $display("case age: AGE %0d, W of the older request %0d at the decision, bypass %0d", age_limit,
             target, bypass);
    apb_write(ADDR_AGE, 32'(age_limit));
    set_budget(6);
    tile_start(tile_A, 6, 2, 300);
    await_active(tile_A, 1, 2000, "age A");
    tile_start(tile_B, 6, 1, 20);
    while (!model.taken[tile_B]) @(posedge clk);
    tile_start(tile_C, 3, 1, 20);
    while (!model.waiting(tile_C)) @(posedge clk);
    if (model.wait_time[tile_B] + 3 > target) begin
      fail($sformatf("age: W of B already %0d", model.wait_time[tile_B]));
    end else begin
      @(posedge clk);
      probe_tile   = tile_B;
      probe_target = target;
      probe_budget = 10;
      probe_armed  = 1;
      while (probe_armed) @(posedge clk);
      cycles(6);
      expect_true(tile_grant[tile_C] == bypass, $sformatf("age: C grant %b", tile_grant[tile_C]));
      expect_true(!tile_grant[tile_B], "age: B granted");
    end
    set_budget(20);
    await_idle(20000);
  endtask

  // CAP written below the granted sum while random traffic runs
  task automatic case_cap(int unsigned times);
    logic [31:0] data;
    for (int i = 0; i < times; i++) begin
      cycles(300 + rnd(600));
      apb_read(ADDR_CHARGED, data);
      $display("case cap: granted %0d, CAP set to %0d", data[28:16], data[28:16] / 2);
      apb_write(ADDR_CAP, 32'(data[28:16] / 2));
      cycles(WITHDRAWAL + 4);
      apb_read(ADDR_CHARGED, data);
      cycles(200 + rnd(400));
      apb_write(ADDR_CAP, 32'h1FFF);
    end
  endtask

  // Scheduler reset alone with A and B loading and C waiting
  task automatic case_sched_reset();
    $display("case L10: scheduler reset with A 4 and B 6 loading and C 3 waiting");
    set_budget(10);
    tile_start(tile_A, 4, 4, 200);
    await_active(tile_A, 1, 2000, "L10 A");
    tile_start(tile_B, 6, 4, 200);
    await_active(tile_B, 1, 2000, "L10 B");
    tile_start(tile_C, 3, 1, 30);
    cycles(40);
    sched_reset(4 + rnd(4));

    // A second reset while the first one's charges are being rebuilt
    while (!model.charged[tile_A] && tile_active[tile_A]) @(posedge clk);
    sched_reset(2);

    // B reset alone while it is charged from its active level only
    while (!model.charged[tile_B] && tile_active[tile_B]) @(posedge clk);
    if (model.charged[tile_B] && !model.grant[tile_B]) tile_reset(tile_B, 3 * tile_period[tile_B]);
    while (tile_active[tile_A] && tile_active[tile_B]) begin
      expect_true(!tile_grant[tile_C], "L10: C granted while A and B still load");
      @(posedge clk);
    end
    await_idle(40000);
  endtask

  // Reset of one tile while its grant is high
  task automatic case_tile_reset();
    logic [31:0] data;
    $display("case tile reset with its grant high");
    set_budget(20);
    tile_start(tile_A, 5, 4, 200);
    await_active(tile_A, 1, 2000, "tile reset A");
    tile_start(tile_B, 12, 1, 40);
    cycles(30);
    tile_reset(tile_A, 2 * tile_period[0] + rnd(4 * tile_period[0]));
    await_grant(tile_A, 0, DROP_BOUND + 2, "tile reset");
    cycles(RELEASE + 2);
    apb_read(ADDR_TILE_STATE, data);
    expect_true(data[3:0] == '0, $sformatf("tile reset: TILE_STATE 0x%08h", data));
    tile_start(tile_A, 3, 1, 20);
    await_grant(tile_A, 1, 4000, "tile reset: next request");
    await_idle(20000);
  endtask

  // Follows a tile from its reset to the grant of the request it makes next.
  // The request must stay low at the pins until the grant has fallen, the
  // scheduler must see it low, and the new request must be granted only
  // after the charge from before the reset has ended, with the new cost.
  task automatic await_next_grant(int t, int unsigned units, string what);
    logic [31:0] data;
    bit          grant_fell = !tile_grant[t];
    bit          released = 0;
    int unsigned low = 0;
    int unsigned waited = 0;
    int unsigned limit = RELEASE + 2 * HOLD_RESET + 4000;

    while (!(grant_fell && model.grant[t]) && waited < limit) begin
      @(posedge clk);
      waited++;
      if (!grant_fell && tile_req[t] && tile_grant[t]) begin
        fail($sformatf("%s: tile %0d request high again before its grant fell", what, t));
        grant_fell = 1;
      end
      if (!tile_grant[t]) grant_fell = 1;
      if (!r_view[t]) low++;
      if (!model.charged[t]) released = 1;
    end
    expect_true(grant_fell && model.grant[t],
                $sformatf("%s: tile %0d not granted again within %0d cycles", what, t, limit));
    expect_true(low > 0, $sformatf("%s: tile %0d request never seen low", what, t));
    expect_true(released, $sformatf("%s: tile %0d granted before its old charge ended", what, t));
    $display("%s: request seen low for %0d cycles (S = %0d), granted after %0d cycles", what, low, S,
             waited);

    apb_read(ADDR_TILE_STATE + 12'(8 * t), data);
    expect_true(data[15:8] == 8'(units) && data[7] && !data[5],
                $sformatf("%s: TILE_STATE 0x%08h, expected cost %0d, taken, not withdrawn", what,
                          data, units));
  endtask

  // Reset of one tile with its next session queued, so that its request
  // rises again as soon as the tile sees its grant low: first with the grant
  // high and an older request waiting, then with the grant withdrawn and the
  // charge still held
  task automatic case_tile_reset_again();
    $display("case tile reset with the next request queued, grant high then withdrawn");
    apb_write(ADDR_AGE, 32'hFFFF);
    set_budget(10);
    tile_start(tile_A, 6, 4, 200);
    await_active(tile_A, 1, 2000, "again A");
    tile_start(tile_B, 5, 1, 30);
    for (int waited = 0; waited < 200 && !model.waiting(tile_B); waited++) @(posedge clk);
    expect_true(model.waiting(tile_B), "again: B not waiting");
    tile_start(tile_A, 3, 1, 20);
    cycles(2);
    expect_true(tile_grant[tile_A], "again: A not granted before its reset");
    tile_reset(tile_A, tile_period[tile_A] + 2, 0);
    await_next_grant(tile_A, 3, "again, grant high");
    expect_true(tile_grant[tile_B], "again: A granted ahead of the older request of B");
    await_idle(20000);

    tile_start(tile_A, 6, 6, 200);
    await_active(tile_A, 1, 2000, "again A before withdrawal");
    set_budget(4);
    await_grant(tile_A, 0, WITHDRAWAL + 4, "again: A withdrawn");
    expect_true(model.withdrawn[tile_A] && model.charged[tile_A],
                "again: A not withdrawn and charged before its reset");
    tile_start(tile_A, 3, 1, 20);
    cycles(2);
    tile_reset(tile_A, tile_period[tile_A] + 2, 0);
    await_next_grant(tile_A, 3, "again, grant withdrawn");
    set_budget(20);
    await_idle(20000);

    // Scheduler reset while the grant of A is withdrawn and its charge stands
    tile_start(tile_A, 6, 6, 200);
    await_active(tile_A, 1, 2000, "again A before the scheduler reset");
    set_budget(4);
    await_grant(tile_A, 0, WITHDRAWAL + 4, "again: A withdrawn before the scheduler reset");
    sched_reset(2);
    set_budget(20);
    await_idle(20000);
    apb_write(ADDR_AGE, 32'h100);
  endtask

  // ==========================================================================
  // Grant decided in the last cycle of a request
  // ==========================================================================

  // Every tile but the last loads at cost 20 and the last one at cost 10.
  // The budget withdraws the last tile alone, then returns in the last cycle
  // in which the scheduler sees its paused request high, while every request
  // falls at the pins. The last tile asks again after the shortest low phase
  // that the tiles must keep, at a cost above the limit that follows.
  task automatic case_ask_again();
    int          late = TILES - 1;
    int unsigned others = 20 * (TILES - 1);
    int unsigned cost = (COST_LIMIT < 200) ? COST_LIMIT : 200;
    int unsigned loads_saved = load_longest;
    longint      fall_edge;
    longint      fall_tick;
    bit          built = 0;
    bit          asked = 0;
    bit          granted_above = 0;
    bit          loaded_above = 0;
    logic [31:0] data;

    $display("case ask again: %0d tiles drop as tile %0d is granted, then it asks at cost %0d",
             TILES, late, cost);

    // Every tile on the scheduler's clock, so that each has one edge between
    // two scheduler edges
    for (int t = 0; t < TILES; t++) tile_period[t] = CLK_PS;
    load_longest = 100;
    set_budget(32'h1FFF);
    cycles(8);

    // The last tile's grant is dropped last, so the drop server points at
    // tile 0
    tile_start(late, 10, 1, 10);
    await_grant(late, 1, 2000, "ask again: last tile alone");
    await_idle(4000);

    for (int t = 0; t < late; t++) begin
      tile_start(t, 20, 50, 100);
      await_active(t, 1, 2000, "ask again: loading tile");
    end
    tile_start(late, 10, 50, 100);
    await_active(late, 1, 2000, "ask again: last tile");

    // Withdrawn alone, paused and no longer charged
    set_budget(others + 5);
    await_grant(late, 0, WITHDRAWAL + 4, "ask again: last tile withdrawn");
    await_active(late, 0, 400, "ask again: last tile paused");
    for (int t = 0; t < late; t++) begin
      expect_true(tile_grant[t], $sformatf("ask again: tile %0d withdrawn", t));
    end
    cycles(int'(HOLD_RESET) + RELEASE + 8);
    apb_read(ADDR_TILE_STATE + 12'(8 * late), data);
    expect_true(data == 32'h0000_0AB1, $sformatf("ask again: TILE_STATE(%0d) 0x%08h while paused, expected 0x00000ab1",
                                                 late, data));
    tile_start(late, cost, 4, 100);

    // Every request falls between edges F - 1 and F. The budget sampled at
    // edge F + S - 3 is the limit of cycle F + S - 2, the last one that sees
    // the paused request high.
    @(posedge clk);
    fall_edge = $time + 8 * CLK_TIME;
    for (int t = 0; t < TILES; t++) stop_time[t] = fall_edge - CLK_TIME + 1;
    while ($time + 4 * CLK_TIME < fall_edge + S_TIME) @(posedge clk);
    budget_next = budget_t'(32'h1FFF);

    for (int c = 0; c < S + 6 && !tile_grant[late]; c++) @(negedge clk);
    built = tile_grant[late] && !tile_req[late];
    expect_true(built, $sformatf("ask again: grant %b with request %b, not a grant that rises after its request fell",
                                 tile_grant[late], tile_req[late]));
    fall_tick = tick;

    // The new cost does not fit the limit, so the new request waits
    set_budget(cost - 1);
    for (int c = 0; c < RELEASE + 3 * S + 80; c++) begin
      @(negedge clk);
      if (tile_req[late] && req_rise[late] > fall_tick) begin
        asked = 1;
        if (tile_grant[late] && !granted_above) begin
          fail($sformatf("ask again: tile %0d granted with its new request of cost %0d above the limit of %0d",
                         late, cost, cost - 1));
          granted_above = 1;
        end
        if (tile_active[late] && !loaded_above) begin
          fail($sformatf("ask again: tile %0d loads at cost %0d against a limit of %0d", late, cost,
                         cost - 1));
          loaded_above = 1;
        end
      end
    end
    expect_true(asked, $sformatf("ask again: tile %0d did not ask again", late));
    apb_read(ADDR_TILE_STATE + 12'(8 * late), data);
    expect_true(data == {16'b0, 8'(cost), 8'h91},
                $sformatf("ask again: TILE_STATE(%0d) 0x%08h, expected 0x%08h (taken and waiting at the new cost)",
                          late, data, {16'b0, 8'(cost), 8'h91}));
    apb_read(ADDR_CHARGED, data);
    expect_true(data == '0, $sformatf("ask again: CHARGED 0x%08h, expected no charge", data));

    // Granted once the new cost fits, withdrawn when the budget falls below
    // it, and paused within the overshoot bound
    set_budget(32'h1FFF);
    await_grant(late, 1, 4 * S + 12, "ask again: new request once its cost fits");
    await_active(late, 1, 400, "ask again: new session");
    cycles(20);
    set_budget(cost * 3 / 5);
    fall_tick = tick + 3;
    await_grant(late, 0, WITHDRAWAL + 4, "ask again: new session withdrawn");
    while (tick <= fall_tick + overshoot_bound()) @(posedge clk);
    expect_true(!tile_active[late], $sformatf("ask again: tile %0d loads at cost %0d past the overshoot bound",
                                              late, cost));

    set_budget(32'h1FFF);
    await_idle(20000);
    for (int t = 0; t < TILES; t++) tile_period[t] = tile_period_of(t);
    load_longest = loads_saved;
    cycles(8);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  // Oldest waiting tile that is no longer charged, the first one granted
  // when the budget returns
  function automatic int oldest_waiting();
    int oldest = -1;
    for (int t = 0; t < TILES; t++) begin
      if (model.waiting(t) && !model.charged[t] && (oldest < 0 || model.older(t, oldest))) oldest = t;
    end
    return oldest;
  endfunction

  // A budget below the granted costs pauses some sessions or only the
  // newest ones, or a full one grants them all. Most sessions past their
  // grant then end together as the budget returns. Once a paused tile is
  // the first to be granted, its request falls just after the last edge
  // that samples it for that decision. This decides grants as requests
  // fall, and the tiles ask again quickly while many grants are dropped.
  task automatic burst();
    int unsigned granted = model.granted_cost();
    int          oldest = -1;
    longint      tile_fall;
    longint      fall_edge;
    longint      budget_at;
    budget_random = 0;
    case (rnd(3))
      0:       set_budget(rnd(granted + 1));
      1:       set_budget((granted > 0) ? granted - 1 - rnd(granted / 4) : 0);
      default: set_budget(COST_LIMIT * TILES);
    endcase
    for (int c = 0; c < int'(model.hold_limit) + RELEASE + 200; c++) begin
      @(posedge clk);
      oldest = oldest_waiting();
      if (oldest >= 0 && model.withdrawn[oldest] && c > 20) break;
    end
    tiles_quick = 100;

    @(posedge clk);
    fall_edge = $time + {32'b0, 4 + rnd(4)} * CLK_TIME;
    if (oldest >= 0 && model.withdrawn[oldest]) begin
      tile_fall = tile_edge[oldest];
      while (tile_fall < $time + 4 * CLK_TIME) tile_fall += {32'b0, tile_period[oldest]};
      stop_time[oldest] = tile_fall;
      fall_edge = tile_fall + CLK_TIME - (tile_fall - CLK_TIME / 2) % CLK_TIME;
    end
    for (int t = 0; t < TILES; t++) begin
      if (t != oldest && chance(80)) stop_time[t] = fall_edge - CLK_TIME + 1 + {32'b0, rnd(2)} * CLK_TIME;
    end
    budget_at = fall_edge + S_TIME - 3 * CLK_TIME;
    if (chance(30)) budget_at += {32'b0, rnd(3)} * CLK_TIME - CLK_TIME;
    while ($time + CLK_TIME < budget_at) @(posedge clk);
    budget_next = budget_t'(COST_LIMIT * TILES);
    cycles(RELEASE + 20);
    tiles_quick   = 30;
    budget_random = 1;
  endtask

  task automatic random_traffic(longint unsigned length);
    longint unsigned start = tick;
    int              t;
    tiles_random  = 1;
    tiles_over    = (COST_LIMIT < 255) ? 2 : 0;
    tiles_timeout = 3;
    tiles_abort   = 5;
    tiles_quick   = 30;
    budget_random = 1;
    apb_random    = 1;
    while (tick - start < length) begin
      cycles(200);
      if (chance(15)) burst();
      if ((tick - start) % 5000 < 200) begin
        $display("random traffic: cycle %0d, grants %0d, APB %0d", tick - start, grants_made, apb_done);
      end
      if (chance(1)) sched_reset(1 + rnd(12));
      if (chance(4)) begin
        t = rnd(TILES);
        for (int w = 0; w < TILES; w++) if (model.withdrawn[w] && model.charged[w] && chance(50)) t = w;
        tile_reset(t, 1 + rnd(6 * tile_period[t]));
      end

      // Tiles stuck on an over-limit request are reset
      for (t = 0; t < TILES; t++) begin
        if (model.over[t] && chance(20)) tile_reset(t, 2 * tile_period[t]);
      end
    end
    tiles_random  = 0;
    tiles_quick   = 0;
    budget_random = 0;
    apb_random    = 0;
    for (t = 0; t < TILES; t++) if (model.over[t]) tile_reset(t, 2 * tile_period[t]);
    set_budget(COST_LIMIT * TILES);
    apb_write(ADDR_CAP, 32'h1FFF);
    await_idle(200000);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin : main
    logic [31:0] data;
    rnd_seed(64'(seed) * 64'd7919 + 64'd17);
    $display("tb_amb_sched TILES=%0d COST_LIMIT=%0d SYNC_STAGES=%0d SEED=%0d CYCLES=%0d", TILES,
             COST_LIMIT, SYNC_STAGES, seed, CYCLES);
    for (int t = 0; t < TILES; t++) req_low_edge[t] = -1;

    // Power-up reset with a CAP write held through it
    reset_hold = 6;
    access_after_reset = 1;
    while (!rst_n) @(posedge clk);
    cycles(4);
    apb_read(ADDR_ID, data);
    expect_true(data == ID_VALUE, $sformatf("ID 0x%08h", data));
    apb_read(ADDR_ERR_LOG, data);

    case_key_on();
    if (TILES >= 3) begin
      case_drop();
      age_probe(60, 59, 1);
      age_probe(60, 60, 0);
      age_probe(60, 61, 0);
      age_probe(0, 40, 0);
      apb_write(ADDR_AGE, 32'h100);
      case_sched_reset();
    end
    case_tile_reset();
    case_tile_reset_again();
    case_ask_again();

    fork
      random_traffic({32'b0, CYCLES});
      begin
        tiles_random = 1;
        budget_next  = BUDGET_W'(COST_LIMIT * TILES / 2 + 1);
        case_cap(3);
      end
    join

    $display("grants %0d, withdrawals %0d, bypasses %0d, APB transfers %0d, longest overshoot %0d cycles",
             grants_made, withdrawals_made, bypasses, apb_done, max_overshoot);
    $display("grants decided as the request fell %0d, requests seen while dropped %0d, takes after a charge %0d",
             grants_as_falls, asks_while_dropped, takes_after_charge);
    for (int t = 0; t < TILES; t++) begin
      $display("tile %0d: period %0d ps, sessions %0d, pauses %0d, timeouts %0d, aborts %0d, stops %0d, quick %0d",
               t, tile_period[t], tile_sessions[t], tile_pauses[t], tile_timeouts[t], tile_aborts[t],
               tile_stops[t], tile_quick[t]);
    end
    if (errors == 0) $display("PASS tb_amb_sched");
    else $display("FAIL tb_amb_sched (%0d errors)", errors);
    $finish;
  end

  // Watchdog in scheduler cycles
  initial begin
    #({32'b0, CYCLES + 400000} * longint'(CLK_PS));
    $display("FAIL tb_amb_sched (watchdog, APB state %0d, queue %0d, psel %b penable %b pready %b, model phase %0d)",
             apb_state, apb_queue.size(), psel, penable, pready, model.apb_phase);
    $finish;
  end

endmodule
