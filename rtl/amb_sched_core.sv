// ============================================================================
// amb_sched_core.sv : power scheduler charges, age order and decisions
// ============================================================================

`include "amb_assert.svh"

module amb_sched_core
  import amb_pkg::PWR_UNITS_W;
  import amb_sched_pkg::*;
#(
    parameter int unsigned TILES       = 8,
    parameter int unsigned COST_LIMIT  = 255,
    parameter int unsigned SYNC_STAGES = 2
) (
    input logic clk_i,
    // Reset also gates the assertions, which Verilator takes for a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Synchronized tile inputs
    input logic [TILES-1:0]                  req_i,
    input logic [TILES-1:0]                  active_i,
    input logic [TILES-1:0][PWR_UNITS_W-1:0] units_i,

    // Settings
    input logic [BUDGET_W-1:0] limit_i,
    input logic [  WAIT_W-1:0] age_i,
    input logic [  HOLD_W-1:0] hold_i,

    // Grants and state
    output logic        [   TILES-1:0]                  grant_o,
    output logic        [BUDGET_W-1:0]                  charged_sum_o,
    output logic        [BUDGET_W-1:0]                  granted_sum_o,
    output tile_flags_t [   TILES-1:0]                  flags_o,
    output logic        [   TILES-1:0][PWR_UNITS_W-1:0] cost_o,
    output logic        [   TILES-1:0][     WAIT_W-1:0] wait_o,
    output over_event_t                                 over_event_o,
    output logic                                        withdraw_o
);

  localparam int unsigned COST_W = PWR_UNITS_W;
  localparam int unsigned READY_W = $clog2(SYNC_STAGES + 2);

  // ==========================================================================
  // Start after reset
  // ==========================================================================

  // The first synchronized sample shows in cycle SYNC_STAGES-1 after reset.
  // The servers start one cycle later, once the costs have been loaded.
  logic [READY_W-1:0] ready_count_q;
  logic               running;

  assign running = ready_count_q == READY_W'(SYNC_STAGES + 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_count_q <= '0;
    end else if (!running) begin
      ready_count_q <= ready_count_q + READY_W'(1);
    end
  end

  // A tile that saw its grant just before the reset may still raise its
  // active level, so decisions also wait for the hold time
  logic [HOLD_W-1:0] settle_q;
  logic              settled;

  assign settled = running && settle_q >= hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (settle_q != '1) begin
      settle_q <= settle_q + HOLD_W'(1);
    end
  end

  // ==========================================================================
  // Tile state
  // ==========================================================================

  logic [   TILES-1:0]             taken_q;
  logic [   TILES-1:0]             over_q;
  logic [   TILES-1:0]             grant_q;
  logic [   TILES-1:0]             charged_q;
  logic [   TILES-1:0]             dropped_q;
  logic [   TILES-1:0]             withdrawn_q;
  logic [   TILES-1:0][COST_W-1:0] cost_q;
  logic [   TILES-1:0][WAIT_W-1:0] wait_q;
  logic [   TILES-1:0][HOLD_W-1:0] hold_q;
  logic [BUDGET_W-1:0]             charged_sum_q;
  logic [BUDGET_W-1:0]             granted_sum_q;

  logic [   TILES-1:0]             free;
  logic [   TILES-1:0]             take;
  logic [   TILES-1:0]             over_take;
  logic [   TILES-1:0]             waiting;

  assign free    = ~taken_q & ~charged_q;
  assign take    = req_i & free;
  assign waiting = taken_q & req_i & ~grant_q & ~over_q;

  // A limit of 255 leaves no cost above it
  if (COST_LIMIT < 2 ** COST_W - 1) begin : g_over_limit
    always_comb begin
      for (int t = 0; t < TILES; t++) begin
        over_take[t] = take[t] && units_i[t] > COST_W'(COST_LIMIT);
      end
    end
  end else begin : g_no_over_limit
    assign over_take = '0;
  end

  // ==========================================================================
  // Order matrices
  // ==========================================================================

  // older_q[i][j]: request i was taken before request j.
  // newer_q[i][j]: tile i was granted after tile j.
  logic [TILES-1:0][TILES-1:0] older_q;
  logic [TILES-1:0][TILES-1:0] newer_q;
  logic [TILES-1:0][TILES-1:0] older_d;
  logic [TILES-1:0][TILES-1:0] newer_d;

  // Columns: older_by[j][i] is older_q[i][j]
  logic [TILES-1:0][TILES-1:0] older_by;
  logic [TILES-1:0][TILES-1:0] newer_by;

  logic [TILES-1:0]            grant_pick;

  always_comb begin
    for (int i = 0; i < TILES; i++) begin
      for (int j = 0; j < TILES; j++) begin
        older_by[j][i] = older_q[i][j];
        newer_by[j][i] = newer_q[i][j];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < TILES; i++) begin
      for (int j = 0; j < TILES; j++) begin
        if (i == j) begin
          older_d[i][j] = 1'b0;
          newer_d[i][j] = 1'b0;
        end else begin
          older_d[i][j] = take[i] ? (take[j] && i < j) : (take[j] || older_q[i][j]);
          newer_d[i][j] = grant_pick[i] || (!grant_pick[j] && newer_q[i][j]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
      newer_q <= '0;
    end else begin
      older_q <= older_d;
      newer_q <= newer_d;
    end
  end

  // ==========================================================================
  // Drop and charge servers
  // ==========================================================================

  logic [TILES-1:0] need_drop;
  logic [TILES-1:0] holding;
  logic [TILES-1:0] need_charge;
  logic [TILES-1:0] drop_pick;
  logic [TILES-1:0] charge_pick;

  // A withdrawn tile may start a load on the grant it saw before the
  // withdrawal reached it, so its charge is held for hold_i cycles
  always_comb begin
    for (int t = 0; t < TILES; t++) begin
      holding[t] = hold_q[t] != '0;
    end
  end

  // A grant falls in the cycle its request is seen low. The drop server then
  // takes its cost out of the granted sum, and the tile stays charged until
  // it has, so the cost is kept and a new request is not taken meanwhile.
  assign need_drop   = (grant_q & ~req_i) | dropped_q;
  assign need_charge = charged_q ^ (grant_q | dropped_q | active_i | holding);

  amb_sched_rr #(
      .WIDTH(TILES)
  ) u_drop_server (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(running),
      .need_i  (need_drop),
      .pick_o  (drop_pick)
  );

  amb_sched_rr #(
      .WIDTH(TILES)
  ) u_charge_server (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(running),
      .need_i  (need_charge),
      .pick_o  (charge_pick)
  );

  // ==========================================================================
  // Decision bar
  // ==========================================================================

  // Changes of the last cycle, which the sums take in this cycle
  logic [TILES-1:0] pick_q;
  logic [TILES-1:0] withdraw_q;
  logic [TILES-1:0] drop_q;
  logic [TILES-1:0] charge_q;
  logic             charge_add_q;

  logic             barred;
  logic             unbooked;
  logic             grant_barred;

  assign unbooked = (active_i & ~charged_q) != '0;
  assign barred = !settled || pick_q != '0 || withdraw_q != '0 || drop_q != '0 || charge_q != '0;
  assign grant_barred = barred || unbooked;

  // ==========================================================================
  // Withdrawal
  // ==========================================================================

  logic             over_granted;
  logic             withdraw_due;
  logic [TILES-1:0] newest;
  logic [TILES-1:0] withdraw_pick;

  assign over_granted = granted_sum_q > limit_i;
  assign withdraw_due = !barred && over_granted && need_drop == '0;

  always_comb begin
    for (int t = 0; t < TILES; t++) begin
      newest[t] = grant_q[t] && (grant_q & newer_by[t]) == '0;
    end
  end

  assign withdraw_pick = withdraw_due ? newest : '0;

  // ==========================================================================
  // Grant
  // ==========================================================================

  logic [BUDGET_W:0] headroom;
  logic [ TILES-1:0] fits;
  logic [ TILES-1:0] aged;
  logic [ TILES-1:0] blocked;
  logic [ TILES-1:0] eligible;
  logic [ TILES-1:0] winner;

  assign headroom = {1'b0, limit_i} - {1'b0, charged_sum_q};

  always_comb begin
    for (int t = 0; t < TILES; t++) begin
      fits[t] = !headroom[BUDGET_W] && BUDGET_W'(cost_q[t]) <= headroom[BUDGET_W-1:0];
      aged[t] = waiting[t] && wait_q[t] >= age_i;
    end
  end

  always_comb begin
    for (int t = 0; t < TILES; t++) begin
      blocked[t] = (aged & older_by[t]) != '0;
    end
  end

  assign eligible = waiting & ~charged_q & ~active_i & fits & ~blocked;

  always_comb begin
    for (int t = 0; t < TILES; t++) begin
      winner[t] = eligible[t] && (eligible & older_by[t]) == '0;
    end
  end

  assign grant_pick = grant_barred ? '0 : winner;

  // ==========================================================================
  // Tile state update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q     <= '0;
      over_q      <= '0;
      grant_q     <= '0;
      charged_q   <= '0;
      dropped_q   <= '0;
      withdrawn_q <= '0;
      cost_q      <= '0;
      wait_q      <= '0;
      hold_q      <= '0;
    end else begin
      taken_q     <= req_i & (taken_q | take);
      over_q      <= req_i & (over_q | over_take);
      grant_q     <= (grant_q & req_i & ~withdraw_pick) | grant_pick;
      charged_q   <= (charged_q ^ charge_pick) | grant_pick;
      dropped_q   <= need_drop & ~drop_pick;
      withdrawn_q <= req_i & ((withdrawn_q & ~grant_pick) | withdraw_pick);
      for (int t = 0; t < TILES; t++) begin
        if (free[t]) cost_q[t] <= units_i[t];
        if (take[t]) wait_q[t] <= '0;
        else if (waiting[t] && wait_q[t] != '1) wait_q[t] <= wait_q[t] + WAIT_W'(1);
        if (withdraw_pick[t]) hold_q[t] <= hold_i;
        else if (holding[t]) hold_q[t] <= hold_q[t] - HOLD_W'(1);
      end
    end
  end

  // ==========================================================================
  // Charged and granted sums
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q       <= '0;
      withdraw_q   <= '0;
      drop_q       <= '0;
      charge_q     <= '0;
      charge_add_q <= 1'b0;
    end else begin
      pick_q       <= grant_pick;
      withdraw_q   <= withdraw_pick;
      drop_q       <= drop_pick;
      charge_q     <= charge_pick;
      charge_add_q <= (charge_pick & ~charged_q) != '0;
    end
  end

  // One-hot selects of the costs, one reduction per bit
  logic [COST_W-1:0][TILES-1:0] cost_bits;
  logic [COST_W-1:0]            pick_cost;
  logic [COST_W-1:0]            withdraw_cost;
  logic [COST_W-1:0]            drop_cost;
  logic [COST_W-1:0]            charge_cost;

  always_comb begin
    for (int b = 0; b < COST_W; b++) begin
      for (int t = 0; t < TILES; t++) begin
        cost_bits[b][t] = cost_q[t][b];
      end
      pick_cost[b]     = (pick_q & cost_bits[b]) != '0;
      withdraw_cost[b] = (withdraw_q & cost_bits[b]) != '0;
      drop_cost[b]     = (drop_q & cost_bits[b]) != '0;
      charge_cost[b]   = (charge_q & cost_bits[b]) != '0;
    end
  end

  logic [BUDGET_W-1:0] charge_step;
  logic [BUDGET_W-1:0] charged_sum_d;
  logic [BUDGET_W-1:0] granted_sum_d;

  assign charge_step = charge_add_q ? BUDGET_W'(charge_cost) : -BUDGET_W'(charge_cost);
  assign charged_sum_d = charged_sum_q + BUDGET_W'(pick_cost) + charge_step;
  assign granted_sum_d = granted_sum_q + BUDGET_W'(pick_cost) - BUDGET_W'(withdraw_cost) -
      BUDGET_W'(drop_cost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charged_sum_q <= '0;
      granted_sum_q <= '0;
    end else begin
      charged_sum_q <= charged_sum_d;
      granted_sum_q <= granted_sum_d;
    end
  end

  // ==========================================================================
  // Over-limit report
  // ==========================================================================

  // The lowest tile is reported, and several in one cycle set the flag
  logic [       TILES-1:0] over_seen;
  logic [       TILES-1:0] over_first;
  logic [TILE_INDEX_W-1:0] over_tile;
  logic [      COST_W-1:0] over_cost;

  always_comb begin
    over_seen = over_take;
    for (int step = 1; step < TILES; step = step * 2) begin
      over_seen = over_seen | (over_seen << step);
    end
  end

  assign over_first = over_seen & ~(over_seen << 1);

  always_comb begin
    over_tile = '0;
    over_cost = '0;
    for (int t = 0; t < TILES; t++) begin
      over_tile = over_tile | (over_first[t] ? TILE_INDEX_W'(t) : '0);
      over_cost = over_cost | (over_first[t] ? units_i[t] : '0);
    end
  end

  assign over_event_o = '{
          valid: over_take != '0,
          several: (over_take & ~over_first) != '0,
          tile: over_tile,
          cost: over_cost
      };

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign grant_o = grant_q;
  assign charged_sum_o = charged_sum_q;
  assign granted_sum_o = granted_sum_q;
  assign cost_o = cost_q;
  assign wait_o = wait_q;
  assign withdraw_o = withdraw_pick != '0;

  always_comb begin
    for (int t = 0; t < TILES; t++) begin
      flags_o[t] = '{
          taken: taken_q[t],
          over_limit: over_q[t],
          withdrawn: withdrawn_q[t],
          waiting: waiting[t],
          charged: charged_q[t],
          grant: grant_q[t],
          active: active_i[t],
          request: req_i[t]
      };
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

`ifndef SYNTHESIS
  // Independent sums over the tile marks
  function automatic int unsigned total(input logic [TILES-1:0] marks);
    total = 0;
    for (int t = 0; t < TILES; t++) begin
      if (marks[t]) total += 32'(cost_q[t]);
    end
  endfunction

  function automatic int unsigned picked_cost(input logic [TILES-1:0] onehot);
    picked_cost = 0;
    for (int t = 0; t < TILES; t++) begin
      if (onehot[t]) picked_cost = 32'(cost_q[t]);
    end
  endfunction

  function automatic logic order_consistent();
    order_consistent = 1'b1;
    for (int i = 0; i < TILES; i++) begin
      for (int j = i + 1; j < TILES; j++) begin
        if (taken_q[i] && taken_q[j] && older_q[i][j] == older_q[j][i]) order_consistent = 1'b0;
      end
    end
  endfunction

  // Cycles since the limit last fell, reset counting as a fall
  localparam int unsigned WITHDRAW_BOUND = 3 * TILES + 2;

  logic [         7:0] since_drop_q;
  logic [BUDGET_W-1:0] limit_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_drop_q <= '0;
      limit_last_q <= '0;
    end else begin
      limit_last_q <= limit_i;
      if (limit_i < limit_last_q) since_drop_q <= '0;
      else if (since_drop_q != '1) since_drop_q <= since_drop_q + 8'd1;
    end
  end

  logic withdrawals_done;

  assign withdrawals_done = 32'(since_drop_q) > WITHDRAW_BOUND && limit_i >= limit_last_q;
`endif

  // A grant that passes an older waiting request
  logic passed_older;

  always_comb begin
    passed_older = 1'b0;
    for (int t = 0; t < TILES; t++) begin
      if (grant_pick[t] && (waiting & older_by[t]) != '0) passed_older = 1'b1;
    end
  end

  // Nothing lost or counted twice
  `AMB_ASSERT(charged_sum_exact, 32'(charged_sum_d) == total(charged_q))
  `AMB_ASSERT(granted_sum_exact, 32'(granted_sum_d) == total(grant_q | dropped_q))
  `AMB_ASSERT(granted_within_charged, granted_sum_q <= charged_sum_q)
  `AMB_ASSERT(grant_charged, ((grant_q | dropped_q) & ~charged_q) == '0)
  `AMB_ASSERT(dropped_not_granted, (dropped_q & grant_q) == '0)
  `AMB_ASSERT(order_total, order_consistent())

  // Decisions
  `AMB_ASSERT(one_decision, grant_pick == '0 || withdraw_pick == '0)
  `AMB_ASSERT(grant_one_hot, $onehot0(grant_pick))
  `AMB_ASSERT(withdraw_one_hot, $onehot0(withdraw_pick))
  `AMB_ASSERT(grant_to_waiting, (grant_pick & ~waiting) == '0)
  `AMB_ASSERT(grant_not_over_limit, (grant_pick & over_q) == '0)
  `AMB_ASSERT(grant_within_limit, grant_pick != '0 |-> total(charged_q) + picked_cost(grant_pick
                                  ) <= 32'(limit_i))
  `AMB_ASSERT(withdraw_over_limit, withdraw_pick != '0 |-> total(grant_q) > 32'(limit_i))
  `AMB_ASSERT(withdraw_granted, (withdraw_pick & ~grant_q) == '0)
  `AMB_ASSERT(no_idle_decision, !grant_barred && eligible != '0 |-> (grant_pick & eligible) != '0)
  `AMB_ASSERT(
      quiet_until_running,
      !running |-> grant_pick == '0 && withdraw_pick == '0 && drop_pick == '0 && charge_pick == '0)
  `AMB_ASSERT(no_decision_before_hold, !settled |-> grant_pick == '0 && withdraw_pick == '0)
  `AMB_ASSERT(withdrawn_charge_held, (holding & ~charged_q) == '0)
  `AMB_ASSERT(server_exclusive, (drop_pick & charge_pick) == '0)

  // Limit after a drop
  `AMB_ASSERT(granted_within_limit_after_drop, withdrawals_done |-> granted_sum_q <= limit_i)
  `AMB_ASSERT(
      overcharge_only_ungranted,
      withdrawals_done && charged_sum_q > limit_i |-> ((charged_q & ~grant_q) | charge_q) != '0)

  // Grant handshake
  `AMB_ASSERT(grant_follows_request, (grant_q & ~$past(req_i)) == '0)
  `AMB_ASSERT(grant_falls_by_rule, (~grant_q & $past(grant_q) & $past(req_i) & ~$past
              (withdraw_pick)) == '0)
  `AMB_ASSERT(withdrawn_stays_low, (withdrawn_q & grant_q) == '0)

  `AMB_COVER(withdrawal, withdraw_pick != '0)
  `AMB_COVER(age_bypass, passed_older)
  `AMB_COVER(age_block, (eligible == '0) && (waiting & fits & blocked) != '0 && !grant_barred)
  `AMB_COVER(over_limit_taken, over_take != '0)
  `AMB_COVER(charge_rebuilt, running && unbooked)
  `AMB_COVER(drop_and_release, drop_pick != '0 && charge_pick != '0)

endmodule
