// ============================================================================
// amb_sync.sv : multi-flop synchronizer wrapper
// ============================================================================

`include "amb_assert.svh"

module amb_sync #(
  parameter int unsigned WIDTH  = 1,
  parameter int unsigned STAGES = 2
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [WIDTH-1:0] d_i,
  output logic [WIDTH-1:0] q_o
);

  if (STAGES < 2) begin : g_bad_stages
    $error("amb_sync needs at least two stages");
  end

  // ==========================================================================
  // Flop chain
  // ==========================================================================

  // ASAP7 has no synchronizer cell, so these stay plain flops that placement
  // must keep adjacent with no logic between the stages.
  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = stage_q[STAGES-1];

  // ==========================================================================
  // Checks
  // ==========================================================================

  `AMB_ASSERT_KNOWN(q_known, q_o)

endmodule
