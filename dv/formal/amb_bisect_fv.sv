// ============================================================================
// amb_bisect_fv.sv : formal harness of the bisection search
// ============================================================================

module amb_bisect_fv
  import amb_pkg::*;
#(
  parameter int unsigned MISR_W       = 16,
  parameter int unsigned LENGTH_LIMIT = 12,
  parameter int unsigned K_LIMIT      = 255
) (
  input logic                clk_i,
  input logic [PREFIX_W-1:0] length_i,
  input logic [ INDEX_W-1:0] interval_i,
  input logic                accept_i,
  input logic                search_i,
  input logic                replay_i,
  input logic                stop_i,
  input logic [         2:0] stop_cause_i,
  input logic                post_i,
  input logic                clear_i,
  input logic                answer_valid_i,
  input logic                answer_fail_i
);

  // Base ready after eight steps of the multiplier, and a replay is always
  // longer than that
  localparam int unsigned BASE_STEPS = 8;
  localparam int unsigned AGE_W = 4;

  // ==========================================================================
  // Reset and settings
  // ==========================================================================

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic [PREFIX_W-1:0] length_q;
  logic [ INDEX_W-1:0] interval_q;

  always_ff @(posedge clk_i) begin
    length_q   <= length_i;
    interval_q <= interval_i;
  end

  always_comb begin
    assume (length_i != '0 && 32'(length_i) <= LENGTH_LIMIT);
    assume (32'(interval_i) <= K_LIMIT);
    if (!init_q) assume (length_i == length_q && interval_i == interval_q);
  end

  // ==========================================================================
  // Sequencer protocol
  // ==========================================================================

  // accept, then search once, then replays one at a time, each answered at
  // most once and only after the previous verdict has settled. A stop may
  // come at any point of the run and the post after the stop or the end.
  logic                       busy_q;
  logic                       searched_q;
  logic                       stopped_q;
  logic                       open_q;
  logic                       answered_q;
  logic           [AGE_W-1:0] age_q;
  logic                       verdict;
  logic                       complete;
  logic           [PREFIX_W-1:0] prefix;
  bisect_result_t             result;
  logic                       post;
  replay_sig_t                replay_sig;

  always_comb begin
    if (init_q) begin
      assume (!accept_i && !search_i && !replay_i && !stop_i && !post_i && !answer_valid_i);
    end else begin
      if (accept_i) assume (!busy_q && !search_i && !replay_i && !stop_i && !post_i);
      if (search_i) assume (busy_q && !searched_q && !stopped_q);
      if (replay_i) begin
        assume (busy_q && searched_q && !stopped_q && !complete && !open_q);
        assume (answered_q ? verdict : 1'b1);
      end
      if (answer_valid_i) assume (open_q && !answered_q && 32'(age_q) >= BASE_STEPS);
      if (stop_i) assume (busy_q && !accept_i);
      if (post_i) assume (busy_q && (stopped_q || stop_i || complete));
      assume (stop_cause_i >= 3'd3 && stop_cause_i <= 3'd5);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      searched_q <= 1'b0;
      stopped_q  <= 1'b0;
      open_q     <= 1'b0;
      answered_q <= 1'b0;
      age_q      <= '0;
    end else begin
      if (age_q != '1) age_q <= age_q + AGE_W'(1);
      if (accept_i) begin
        busy_q     <= 1'b1;
        searched_q <= 1'b0;
        stopped_q  <= 1'b0;
        open_q     <= 1'b0;
        answered_q <= 1'b0;
      end
      if (search_i) begin
        searched_q <= 1'b1;
        age_q      <= '0;
      end
      if (stop_i) stopped_q <= 1'b1;
      if (replay_i) begin
        open_q     <= 1'b1;
        answered_q <= 1'b0;
      end
      if (answer_valid_i) begin
        open_q     <= 1'b0;
        answered_q <= 1'b1;
      end
      if (post_i) busy_q <= 1'b0;
    end
  end

  always_comb begin
    replay_sig                = '0;
    replay_sig.valid          = answer_valid_i;
    replay_sig.signature[0]   = answer_fail_i;
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  amb_bisect #(
    .MISR_W(MISR_W)
  ) u_bisect (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .length_i    (length_i),
    .interval_i  (interval_i),
    .accept_i    (accept_i),
    .search_i    (search_i),
    .replay_i    (replay_i),
    .stop_i      (stop_i),
    .stop_cause_i(bisect_cause_e'(stop_cause_i)),
    .post_i      (post_i),
    .clear_i     (clear_i),
    .replay_sig_i(replay_sig),
    .prefix_o    (prefix),
    .verdict_o   (verdict),
    .complete_o  (complete),
    .result_o    (result),
    .post_o      (post)
  );

  // ==========================================================================
  // Answers seen
  // ==========================================================================

  // Bit m of passed and failed records the answers given for prefix m
  localparam int unsigned SLOTS = LENGTH_LIMIT + 2;

  logic [SLOTS-1:0] passed_q;
  logic [SLOTS-1:0] failed_q;
  int unsigned      replays_q;
  logic             judged_q;
  logic [PREFIX_W:0] width_q;
  logic [PREFIX_W:0] width;
  int unsigned      limit;
  int unsigned      first;
  int unsigned      answer;

  always_ff @(posedge clk_i) begin
    if (!rst_n || accept_i) begin
      passed_q  <= '0;
      failed_q  <= '0;
      replays_q <= 0;
      judged_q  <= 1'b0;
    end else begin
      judged_q <= answer_valid_i && !stop_i && !stopped_q;
      if (replay_i) replays_q <= replays_q + 1;
      if (answer_valid_i && 32'(prefix) < SLOTS) begin
        if (answer_fail_i) failed_q[prefix] <= 1'b1;
        else passed_q[prefix] <= 1'b1;
      end
    end
  end

  assign width = u_bisect.hi_q - u_bisect.lo_q;

  always_ff @(posedge clk_i) width_q <= width;

  // 1 + ceil(log2 I)
  always_comb begin
    limit = 1;
    for (int unsigned b = 0; b < PREFIX_W; b++) begin
      if (((32'(length_i) - 1) >> b) != 0) limit = b + 2;
    end
  end

  // The m of the result, whose pattern the interval proof ties to kI + m - 1
  assign first  = 32'(interval_i) * 32'(length_i);
  assign answer = 32'(u_bisect.hi_q);

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef CHECK_REPLAY_LIMIT
  replay_limit : assert property (@(posedge clk_i) !rst_n || replays_q <= limit);
`endif

`ifdef CHECK_ANSWER_IN_INTERVAL
  answer_in_interval :
  assert property (@(posedge clk_i)
      !(rst_n && post && result.cause == BISECT_FOUND) ||
      (32'(result.pattern) == first + answer - 1 && answer >= 1 && answer <= 32'(length_i)));

`ifndef FORMAL_NO_STEPS
  // Steps of the induction: the product is ready eight cycles after the
  // search, and the bounds stay ordered within I + 1
  step_base :
  assert property (@(posedge clk_i)
      !(rst_n && searched_q && age_q >= AGE_W'(BASE_STEPS)) ||
      (u_bisect.multiplier_q == '0 && 32'(u_bisect.base_q) == first));
  step_bounds :
  assert property (@(posedge clk_i)
      !rst_n || (u_bisect.lo_q < u_bisect.hi_q || !searched_q) &&
                (32'(u_bisect.hi_q) <= 32'(length_i) + 1 || !searched_q) &&
                (!u_bisect.complete_q || u_bisect.missing_q ||
                 32'(u_bisect.hi_q) <= 32'(length_i)) &&
                (!u_bisect.searching_q || (!u_bisect.complete_q &&
                 u_bisect.lo_q < 17'(u_bisect.prefix_q) && 17'(u_bisect.prefix_q) < u_bisect.hi_q)));
  step_search :
  assert property (@(posedge clk_i)
      !(rst_n && (u_bisect.searching_q || u_bisect.complete_q)) || searched_q);
  step_protocol :
  assert property (@(posedge clk_i)
      !rst_n || (u_bisect.stopped_q == stopped_q && result.busy == busy_q &&
                 (!stopped_q || u_bisect.stop_cause_q inside {BISECT_REFUSED, BISECT_ABORTED,
                                                              BISECT_TIMEOUT})));
  step_age :
  assert property (@(posedge clk_i) !(rst_n && u_bisect.complete_q) || age_q >= AGE_W'(BASE_STEPS));
`endif
`endif

`ifdef CHECK_ANSWER_EDGE
  logic lo_passed;
  logic hi_failed;

  assign lo_passed = u_bisect.lo_q == '0 || (32'(u_bisect.lo_q) < SLOTS && passed_q[u_bisect.lo_q]);
  assign hi_failed = 32'(u_bisect.hi_q) == 32'(length_i) + 1 ||
                     (32'(u_bisect.hi_q) < SLOTS && failed_q[u_bisect.hi_q]);

`ifndef FORMAL_NO_STEPS
  // Steps of the induction: lo has passed and hi has failed, and the end
  // leaves them adjacent
  step_edge :
  assert property (@(posedge clk_i)
      !(rst_n && searched_q) || (lo_passed && hi_failed &&
                                 (!u_bisect.complete_q || u_bisect.hi_q - u_bisect.lo_q == 17'd1) &&
                                 (!u_bisect.complete_q ||
                                  u_bisect.missing_q == (32'(u_bisect.hi_q) == 32'(length_i) + 1))));
  step_order :
  assert property (@(posedge clk_i)
      !rst_n || (u_bisect.lo_q < u_bisect.hi_q || !searched_q) &&
                (32'(u_bisect.hi_q) <= 32'(length_i) + 1 || !searched_q) &&
                (!u_bisect.searching_q || (!u_bisect.complete_q &&
                 u_bisect.lo_q < 17'(u_bisect.prefix_q) && 17'(u_bisect.prefix_q) < u_bisect.hi_q)) &&
                (!(u_bisect.searching_q || u_bisect.complete_q) || searched_q) &&
                (!u_bisect.missing_q || u_bisect.complete_q) &&
                u_bisect.stopped_q == stopped_q && result.busy == busy_q &&
                (!stopped_q || u_bisect.stop_cause_q inside {BISECT_REFUSED, BISECT_ABORTED,
                                                             BISECT_TIMEOUT}));

`endif

  answer_edge :
  assert property (@(posedge clk_i)
      !(rst_n && post && result.cause inside {BISECT_FOUND, BISECT_NOT_REPRODUCED}) ||
      (result.cause == BISECT_FOUND ?
       (answer < SLOTS && failed_q[answer] && (answer == 1 || passed_q[answer-1])) :
       passed_q[length_i]));
`endif

`ifdef CHECK_BOUNDS_NARROW
  bounds_narrow : assert property (@(posedge clk_i) !(rst_n && judged_q) || width < width_q);
`endif

endmodule
