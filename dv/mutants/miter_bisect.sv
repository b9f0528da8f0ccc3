// ============================================================================
// miter_bisect.sv : original and mutated amb_bisect side by side
// ============================================================================

`include "miter.svh"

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

`define MITER_PARAMS \
    .MISR_W(MISR_W)

`define MITER_PORTS(COPY) \
    .clk_i       (clk_i), \
    .rst_ni      (rst_ni), \
    .length_i    (length_i), \
    .interval_i  (interval_i), \
    .accept_i    (accept_i), \
    .search_i    (search_i), \
    .replay_i    (replay_i), \
    .stop_i      (stop_i), \
    .stop_cause_i(stop_cause_i), \
    .post_i      (post_i), \
    .clear_i     (clear_i), \
    .replay_sig_i(replay_sig_i), \
    .prefix_o    (prefix[COPY]), \
    .verdict_o   (verdict[COPY]), \
    .complete_o  (complete[COPY]), \
    .result_o    (result[COPY]), \
    .post_o      (post[COPY])

  `MITER_PAIR(amb_bisect)

  // ==========================================================================
  // Equal outputs from the first reset on
  // ==========================================================================

  `MITER_RESET_SEEN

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

`undef MITER_PARAMS
`undef MITER_PORTS
