// ============================================================================
// miter_bisect.sv : original and mutated amb_bisect side by side
// ============================================================================

module miter_bisect
  import amb_pkg::*;
#(
  parameter int unsigned MISR_W = 16
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic [PREFIX_W-1:0] length_i,
  input logic [ INDEX_W-1:0] interval_i,
  input logic                accept_i,
  input logic                search_i,
  input logic                replay_i,
  input logic                stop_i,
  input bisect_cause_e       stop_cause_i,
  input logic                post_i,
  input logic                clear_i,
  input replay_sig_t         replay_sig_i
);

  logic [PREFIX_W-1:0] prefix [2];
  logic                verdict [2];
  logic                complete [2];
  bisect_result_t      result [2];
  logic                post [2];

  amb_bisect #(
    .MISR_W(MISR_W)
  ) u_original (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .length_i    (length_i),
    .interval_i  (interval_i),
    .accept_i    (accept_i),
    .search_i    (search_i),
    .replay_i    (replay_i),
    .stop_i      (stop_i),
    .stop_cause_i(stop_cause_i),
    .post_i      (post_i),
    .clear_i     (clear_i),
    .replay_sig_i(replay_sig_i),
    .prefix_o    (prefix[0]),
    .verdict_o   (verdict[0]),
    .complete_o  (complete[0]),
    .result_o    (result[0]),
    .post_o      (post[0])
  );

  amb_bisect_mutant #(
    .MISR_W(MISR_W)
  ) u_mutant (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .length_i    (length_i),
    .interval_i  (interval_i),
    .accept_i    (accept_i),
    .search_i    (search_i),
    .replay_i    (replay_i),
    .stop_i      (stop_i),
    .stop_cause_i(stop_cause_i),
    .post_i      (post_i),
    .clear_i     (clear_i),
    .replay_sig_i(replay_sig_i),
    .prefix_o    (prefix[1]),
    .verdict_o   (verdict[1]),
    .complete_o  (complete[1]),
    .result_o    (result[1]),
    .post_o      (post[1])
  );

  // ==========================================================================
  // Equal outputs from the first reset on
  // ==========================================================================

  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  always_comb begin
    if (reset_seen) begin
      assert (prefix[0] == prefix[1]);
      assert (verdict[0] == verdict[1]);
      assert (complete[0] == complete[1]);
      assert (result[0] == result[1]);
      assert (post[0] == post[1]);
    end
  end

endmodule
