// ============================================================================
// amb_sched_fv.sv : formal harness of the power scheduler
// ============================================================================

// Requests rise at any time in the stale-grant proof, which the induction
// steps do not cover
`ifdef CHECK_NO_STALE_GRANT
`define FORMAL_NO_STEPS
`endif

module amb_sched_fv
  import amb_pkg::PWR_UNITS_W;
  import amb_sched_pkg::*;
#(
    parameter int unsigned TILES       = 2,
    parameter int unsigned COST_LIMIT  = 6,
    parameter int unsigned SYNC_STAGES = 2,
    // Cycles from a grant falling at a tile to its active level falling
    parameter int unsigned PAUSE       = 2,
    // HOLD and AGE written after reset
    parameter int unsigned HOLD        = 4,
    parameter int unsigned AGE         = 3
) (
    input logic                                 clk_i,
    input logic [BUDGET_W-1:0]                  budget_i,
    input logic [   TILES-1:0]                  tile_req_i,
    input logic [   TILES-1:0][PWR_UNITS_W-1:0] tile_units_i,
    input logic [   TILES-1:0]                  tile_active_i
);

  localparam int unsigned N = TILES;
  localparam int unsigned S = SYNC_STAGES;
  localparam int unsigned RELEASE = S + 2 * N;
  localparam int unsigned GAP = RELEASE + HOLD;
  localparam int unsigned OVERSHOOT = 4 * N + 2 + ((HOLD > PAUSE + S) ? HOLD : PAUSE + S);
  localparam int unsigned PROGRESS = RELEASE + S + 6;
  localparam int unsigned HISTORY = S + 3;
  localparam int unsigned RUN_W = 6;
  localparam int unsigned SUM_W = BUDGET_W + 1;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // ==========================================================================
  // HOLD and AGE writes after reset
  // ==========================================================================

  logic [ 2:0] apb_step_q;
  logic        psel;
  logic        penable;
  logic [11:0] paddr;
  logic [31:0] pwdata;

  always_ff @(posedge clk_i) begin
    if (!rst_n) apb_step_q <= '0;
    else if (apb_step_q != 3'd6) apb_step_q <= apb_step_q + 3'd1;
  end

  assign psel    = apb_step_q != 3'd6;
  assign penable = apb_step_q inside {3'd1, 3'd2, 3'd4, 3'd5};
  assign paddr   = (apb_step_q < 3'd3) ? SCHED_HOLD : SCHED_AGE;
  assign pwdata  = (apb_step_q < 3'd3) ? 32'(HOLD) : 32'(AGE);

  // ==========================================================================
  // Scheduler
  // ==========================================================================

  logic [TILES-1:0] grant;
  logic             pready;
  logic [     31:0] prdata;
  logic             pslverr;
  logic             irq;

  amb_sched #(
      .TILES      (TILES),
      .COST_LIMIT (COST_LIMIT),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (1'b1),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (4'hF),
      .pprot_i      ('0),
      .pready_o     (pready),
      .prdata_o     (prdata),
      .pslverr_o    (pslverr),
      .budget_i     (budget_i),
      .tile_req_i   (tile_req_i),
      .tile_units_i (tile_units_i),
      .tile_active_i(tile_active_i),
      .tile_grant_o (grant),
      .irq_o        (irq)
  );

  // ==========================================================================
  // Tile view
  // ==========================================================================

  logic [TILES-1:0]                  grant_q;
  logic [TILES-1:0]                  req_q;
  logic [TILES-1:0]                  active_q;
  logic [TILES-1:0][PWR_UNITS_W-1:0] units_q;
  logic [TILES-1:0][PWR_UNITS_W-1:0] cost_q;
  logic [TILES-1:0][    HISTORY-1:0] req_seen_q;
  logic [TILES-1:0][      RUN_W-1:0] grant_low_q;
  logic [TILES-1:0][      RUN_W-1:0] idle_q;
  logic [TILES-1:0][      TILES-1:0] older_q;

  // The cost a tile draws is the one it showed with its request
  logic [TILES-1:0][PWR_UNITS_W-1:0] cost;
  logic [TILES-1:0]                  rise;

  always_comb begin
    for (int t = 0; t < TILES; t++) begin
      cost[t] = tile_req_i[t] ? tile_units_i[t] : cost_q[t];
    end
  end

  assign rise = tile_req_i & ~req_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      grant_q     <= '0;
      req_q       <= tile_req_i;
      active_q    <= tile_active_i;
      units_q     <= tile_units_i;
      cost_q      <= '0;
      req_seen_q  <= '0;
      grant_low_q <= '0;
      idle_q      <= '0;
      for (int t = 0; t < TILES; t++) begin
        for (int j = 0; j < TILES; j++) older_q[t][j] <= t < j;
      end
    end else begin
      grant_q  <= grant;
      req_q    <= tile_req_i;
      active_q <= tile_active_i;
      units_q  <= tile_units_i;
      cost_q   <= cost;
      for (int t = 0; t < TILES; t++) begin
        req_seen_q[t] <= {req_seen_q[t][HISTORY-2:0], tile_req_i[t]};
        if (grant[t]) grant_low_q[t] <= '0;
        else if (grant_low_q[t] != '1) grant_low_q[t] <= grant_low_q[t] + RUN_W'(1);
        if (tile_req_i[t] || tile_active_i[t] || grant[t]) idle_q[t] <= '0;
        else if (idle_q[t] != '1) idle_q[t] <= idle_q[t] + RUN_W'(1);
        for (int j = 0; j < TILES; j++) begin
          if (j != t) begin
            if (rise[t]) older_q[t][j] <= rise[j] && t < j;
            else if (rise[j]) older_q[t][j] <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Tile rules
  // ==========================================================================

  // Costs run from 0 to 7, 7 being over the limit, and the budget from 0 to
  // 15, which keeps the sums small enough for the solvers
  always_comb begin
    assume (budget_i < BUDGET_W'(16));
    for (int t = 0; t < TILES; t++) assume (tile_units_i[t] < PWR_UNITS_W'(8));
  end

  // Each tile behaves as an instance: the cost settles before the request,
  // the active level is high only with the request and rises only on a grant,
  // it falls PAUSE cycles after a grant falls, and a new request waits until
  // the last charge has been released
  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < TILES; t++) begin
        assume (!(tile_req_i[t] || req_q[t]) || tile_units_i[t] == units_q[t]);
        assume (!tile_active_i[t] || tile_req_i[t]);
        assume (!(tile_active_i[t] && !active_q[t]) || grant_q[t]);
        assume (32'(grant_low_q[t]) < PAUSE || !tile_active_i[t]);
`ifndef CHECK_NO_STALE_GRANT
        assume (!rise[t] || 32'(idle_q[t]) >= GAP);
`endif
      end
    end
  end

  // ==========================================================================
  // Sums and limit
  // ==========================================================================

  logic [BUDGET_W-1:0] budget_q;
  logic [BUDGET_W-1:0] limit_q;
  logic [BUDGET_W-1:0] limit_past_q;
  logic [   SUM_W-1:0] charged;
  logic [   SUM_W-1:0] granted;
  logic [   SUM_W-1:0] granted_q;
  logic [   SUM_W-1:0] charged_q;
  logic [   RUN_W-1:0] since_drop_q;

  always_comb begin
    charged = '0;
    granted = '0;
    for (int t = 0; t < TILES; t++) begin
      if (grant[t] || tile_active_i[t]) charged = charged + SUM_W'(cost[t]);
      if (grant[t]) granted = granted + SUM_W'(cost[t]);
    end
  end

  // The cap stays at its reset value, so the limit is the budget two
  // cycles late
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      budget_q     <= '0;
      limit_q      <= '0;
      limit_past_q <= '0;
      granted_q    <= '0;
      charged_q    <= '0;
      since_drop_q <= '0;
    end else begin
      budget_q     <= budget_i;
      limit_q      <= budget_q;
      limit_past_q <= limit_q;
      granted_q    <= granted;
      charged_q    <= charged;
      if (budget_q < limit_q) since_drop_q <= '0;
      else if (since_drop_q != '1) since_drop_q <= since_drop_q + RUN_W'(1);
    end
  end

  // ==========================================================================
  // Progress view
  // ==========================================================================

  // Cycles in which a tile has been the oldest waiting request and has fitted
  logic [TILES-1:0]            waiting;
  logic [TILES-1:0]            oldest_fit;
  logic [TILES-1:0][RUN_W-1:0] fit_run_q;

  always_comb begin
    for (int t = 0; t < TILES; t++) begin
      waiting[t] = tile_req_i[t] && !grant[t] && 32'(cost[t]) <= COST_LIMIT;
    end
    for (int t = 0; t < TILES; t++) begin
      oldest_fit[t] = waiting[t] && !tile_active_i[t] &&
          charged + SUM_W'(cost[t]) <= SUM_W'(limit_q);
      for (int j = 0; j < TILES; j++) begin
        if (j != t && waiting[j] && older_q[j][t]) oldest_fit[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      fit_run_q <= '0;
    end else begin
      for (int t = 0; t < TILES; t++) begin
        if (!oldest_fit[t]) fit_run_q[t] <= '0;
        else if (fit_run_q[t] != '1) fit_run_q[t] <= fit_run_q[t] + RUN_W'(1);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [TILES-1:0] rose;
  logic [TILES-1:0] fell;
  logic [TILES-1:0] seen_request;
  logic [TILES-1:0] stale_q;
  logic             overdrawn;
  logic             overdraw_grant;
  logic             early_grant;
  logic             lost_grant;
  logic             stalled;

  assign rose      = grant & ~grant_q;
  assign fell      = ~grant & grant_q;
  assign overdrawn = 32'(since_drop_q) >= OVERSHOOT && charged > SUM_W'(limit_q);

  // A grant that has been high while the synchronized request was low
  always_comb begin
    for (int t = 0; t < TILES; t++) seen_request[t] = req_seen_q[t][S-1];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) stale_q <= '0;
    else stale_q <= grant & (stale_q | ~seen_request);
  end

  // A grant that rises in cycle k was decided in cycle k-1 on requests that
  // were at the tile inputs S and S+1 cycles before that
  always_comb begin
    overdraw_grant = 1'b0;
    early_grant    = 1'b0;
    lost_grant     = 1'b0;
    stalled        = 1'b0;
    for (int t = 0; t < TILES; t++) begin
      if (rose[t] && charged_q + SUM_W'(cost[t]) > SUM_W'(limit_past_q)) overdraw_grant = 1'b1;
      if (rose[t] && (!req_seen_q[t][S] || !req_seen_q[t][S+1] || 32'(cost[t]) > COST_LIMIT)) begin
        early_grant = 1'b1;
      end
      if (fell[t] && req_seen_q[t][S] && granted_q <= SUM_W'(limit_past_q)) lost_grant = 1'b1;
      if (32'(fit_run_q[t]) > PROGRESS) stalled = 1'b1;
    end
  end

`ifndef FORMAL_NO_STEPS
  // Steps for the induction: the synchronizers hold the inputs of the last S
  // cycles, the sums follow the marks, the costs agree with the tiles', a
  // grant or a hold is charged, and once decisions run every tile that is
  // active at its port or inside the synchronizer is charged
  logic [TILES-1:0][S-1:0]                  active_seen_q;
  logic [TILES-1:0][S-1:0][PWR_UNITS_W-1:0] units_seen_q;
  logic [SUM_W-1:0]                         marked_charge;
  logic [SUM_W-1:0]                         marked_grant;
  logic                                     pipes_match;
  logic                                     costs_match;
  logic                                     draws_charged;
  logic                                     grants_valid;
  logic                                     ranges_ok;
  logic                                     orders_ok;
  logic [TILES-1:0]                         core_grant;
  logic [TILES-1:0]                         core_dropped;
  logic [TILES-1:0]                         core_charged;
  logic [TILES-1:0]                         core_taken;
  logic [TILES-1:0]                         core_holding;

  assign core_grant   = u_sched.u_core.grant_q;
  assign core_dropped = u_sched.u_core.dropped_q;
  assign core_charged = u_sched.u_core.charged_q;
  assign core_taken   = u_sched.u_core.taken_q;
  assign core_holding = u_sched.u_core.holding;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      active_seen_q <= '0;
      units_seen_q  <= '0;
    end else begin
      for (int t = 0; t < TILES; t++) begin
        active_seen_q[t] <= {active_seen_q[t][S-2:0], tile_active_i[t]};
        units_seen_q[t]  <= {units_seen_q[t][S-2:0], tile_units_i[t]};
      end
    end
  end

  always_comb begin
    marked_charge = '0;
    marked_grant  = '0;
    pipes_match   = 1'b1;
    costs_match   = 1'b1;
    draws_charged = 1'b1;
    grants_valid  = 1'b1;
    ranges_ok     = 1'b1;
    orders_ok     = (u_sched.u_core.pick_q & (u_sched.u_core.pick_q - TILES'(1))) == '0 &&
        (u_sched.u_core.withdraw_q & (u_sched.u_core.withdraw_q - TILES'(1))) == '0 &&
        (u_sched.u_core.pick_q == '0 || u_sched.u_core.withdraw_q == '0);
    for (int i = 0; i < TILES; i++) begin
      for (int j = i + 1; j < TILES; j++) begin
        if (core_taken[i] && core_taken[j] &&
            u_sched.u_core.older_q[i][j] == u_sched.u_core.older_q[j][i]) begin
          orders_ok = 1'b0;
        end
        if (core_grant[i] && core_grant[j] &&
            u_sched.u_core.newer_q[i][j] == u_sched.u_core.newer_q[j][i]) begin
          orders_ok = 1'b0;
        end
      end
    end
    for (int t = 0; t < TILES; t++) begin
      if (u_sched.u_core.cost_q[t] >= PWR_UNITS_W'(8) || cost_q[t] >= PWR_UNITS_W'(8) ||
          32'(u_sched.u_core.hold_q[t]) > HOLD) begin
        ranges_ok = 1'b0;
      end
      if (core_charged[t]) marked_charge = marked_charge + SUM_W'(u_sched.u_core.cost_q[t]);
      if (core_grant[t] || core_dropped[t]) begin
        marked_grant = marked_grant + SUM_W'(u_sched.u_core.cost_q[t]);
      end
      for (int i = 0; i < S; i++) begin
        if (u_sched.u_sync_req.stage_q[i][t] != req_seen_q[t][i] ||
            u_sched.u_sync_active.stage_q[i][t] != active_seen_q[t][i] ||
            u_sched.u_sync_units.stage_q[i][t*PWR_UNITS_W+:PWR_UNITS_W] != units_seen_q[t][i]) begin
          pipes_match = 1'b0;
        end
      end
      if (core_grant[t] && (32'(u_sched.u_core.cost_q[t]) > COST_LIMIT || u_sched.u_core.over_q[t] ||
                            !(core_taken[t] || !u_sched.u_core.req_i[t]))) begin
        grants_valid = 1'b0;
      end
      if (core_taken[t] && u_sched.u_core.over_q[t] != (32'(u_sched.u_core.cost_q[t]) > COST_LIMIT) ||
          u_sched.u_core.over_q[t] && !core_taken[t]) begin
        grants_valid = 1'b0;
      end
      if ((core_charged[t] || core_taken[t]) && u_sched.u_core.cost_q[t] != cost[t]) begin
        costs_match = 1'b0;
      end
      if (u_sched.u_core.settled && (tile_active_i[t] || active_seen_q[t] != '0) &&
          !core_charged[t]) begin
        draws_charged = 1'b0;
      end
    end
  end

  step_pipes : assert property (@(posedge clk_i) !rst_n || pipes_match);
  step_sums :
  assert property (@(posedge clk_i)
      !rst_n || (SUM_W'(u_sched.u_core.charged_sum_d) == marked_charge &&
                 SUM_W'(u_sched.u_core.granted_sum_d) == marked_grant));
  step_marks :
  assert property (@(posedge clk_i)
      !rst_n || (((core_grant | core_dropped | core_holding) & ~core_charged) == '0 &&
                 (core_grant & core_dropped) == '0));
  step_costs : assert property (@(posedge clk_i) !rst_n || costs_match);
  step_quiet_until_settled :
  assert property (@(posedge clk_i)
      !rst_n || u_sched.u_core.settled || (core_grant == '0 && core_holding == '0));
  step_ranges : assert property (@(posedge clk_i) !rst_n || ranges_ok);
  step_orders : assert property (@(posedge clk_i) !rst_n || orders_ok);
  step_settings :
  assert property (@(posedge clk_i)
      !rst_n || (u_sched.u_regs.cap_q == CAP_RESET &&
                 (apb_step_q < 3'd2 || 32'(u_sched.u_regs.hold_q) == HOLD) &&
                 (apb_step_q < 3'd6 || 32'(u_sched.u_regs.age_q) == AGE) &&
                 (apb_step_q == 3'd6 || (32'(u_sched.u_core.settle_q) == 32'(apb_step_q) &&
                                          u_sched.u_regs.apb_state_q ==
                                          (apb_step_q inside {3'd1, 3'd4} ? 2'd1 :
                                           apb_step_q inside {3'd2, 3'd5} ? 2'd2 : 2'd0))) &&
                 (apb_step_q != 3'd6 || (32'(u_sched.u_core.settle_q) >= 6 &&
                                          u_sched.u_regs.apb_state_q == 2'd0))));
  step_grants : assert property (@(posedge clk_i) !rst_n || grants_valid);
  step_draws : assert property (@(posedge clk_i) !rst_n || draws_charged);
`endif

`ifdef CHECK_CHARGED_WITHIN_LIMIT
  charged_within_limit :
  assert property (@(posedge clk_i) !rst_n || !overdrawn);
`endif

`ifdef CHECK_GRANT_WITHIN_LIMIT
  grant_within_limit :
  assert property (@(posedge clk_i) !rst_n || !overdraw_grant);
`endif

`ifdef CHECK_NO_EARLY_GRANT
  no_early_grant :
  assert property (@(posedge clk_i) !rst_n || !early_grant);
`endif

`ifdef CHECK_NO_LOST_GRANT
  no_lost_grant :
  assert property (@(posedge clk_i) !rst_n || !lost_grant);
`endif

`ifdef CHECK_NO_STALE_GRANT
  no_stale_grant :
  assert property (@(posedge clk_i) !rst_n || (stale_q & grant & seen_request) == '0);
`endif

`ifdef CHECK_ONE_GRANT
  one_grant :
  assert property (@(posedge clk_i) !rst_n || (rose & (rose - TILES'(1))) == '0);
`endif

`ifdef CHECK_OLDEST_PROGRESS
  oldest_progress :
  assert property (@(posedge clk_i) !rst_n || !stalled);
`endif

endmodule
