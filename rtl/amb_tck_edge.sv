// ============================================================================
// amb_tck_edge.sv : synchronized TCK edges and TAP-side samples
// ============================================================================

`include "amb_assert.svh"

module amb_tck_edge #(
  parameter int unsigned             WIDTH       = 1,
  parameter int unsigned             SYNC_STAGES = 2,
  // Bits set here are given as sampled with the last TCK sample before an
  // edge, the others as sampled with the first one after it
  parameter logic        [WIDTH-1:0] BEFORE_EDGE = '0
) (
  input  logic             clk_i,
  // Reset also gates the assertions, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic             rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic             tck_i,
  input  logic [WIDTH-1:0] data_i,
  output logic [WIDTH-1:0] data_o,
  output logic             rise_o,
  output logic             fall_o
);

  // ==========================================================================
  // Synchronizer
  // ==========================================================================

  logic             tck_sync;
  logic [WIDTH-1:0] data_sync;

  amb_sync #(
    .WIDTH (WIDTH + 1),
    .STAGES(SYNC_STAGES)
  ) u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   ({tck_i, data_i}),
    .q_o   ({tck_sync, data_sync})
  );

  // ==========================================================================
  // Edges and samples
  // ==========================================================================

  // The synchronizer shows its reset value for SYNC_STAGES cycles, so edges
  // are counted only from the second real sample to avoid a false edge when
  // rst_ni ends with TCK high.
  logic [SYNC_STAGES:0] primed_q;
  logic                 tck_q;
  logic [    WIDTH-1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= '0;
      tck_q    <= 1'b0;
      data_q   <= '0;
    end else begin
      primed_q <= {primed_q[SYNC_STAGES-1:0], 1'b1};
      tck_q    <= tck_sync;
      data_q   <= data_sync;
    end
  end

  assign rise_o = primed_q[SYNC_STAGES] && tck_sync && !tck_q;
  assign fall_o = primed_q[SYNC_STAGES] && !tck_sync && tck_q;
  assign data_o = (data_q & BEFORE_EDGE) | (data_sync & ~BEFORE_EDGE);

  // ==========================================================================
  // Checks
  // ==========================================================================

  `AMB_ASSERT(no_edge_unprimed, !primed_q[SYNC_STAGES] |-> !rise_o && !fall_o)
  `AMB_ASSERT(one_edge_at_a_time, !(rise_o && fall_o))
  `AMB_ASSERT(before_edge_lags, primed_q[1] |-> ((data_o ^ $past(data_sync)) & BEFORE_EDGE) == '0)
  `AMB_ASSERT(after_edge_direct, ((data_o ^ data_sync) & ~BEFORE_EDGE) == '0)
  `AMB_ASSERT_KNOWN(edges_known, {rise_o, fall_o})
  `AMB_COVER(rise_seen, rise_o)
  `AMB_COVER(fall_seen, fall_o)

endmodule
