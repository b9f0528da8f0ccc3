// ============================================================================
// amb_sched_rr.sv : round-robin one-hot pick with log-depth search
// ============================================================================

`include "amb_assert.svh"

module amb_sched_rr #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,
    // Reset also gates the assertions, which Verilator takes for a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             enable_i,
    input  logic [WIDTH-1:0] need_i,
    output logic [WIDTH-1:0] pick_o
);

  // ==========================================================================
  // First set bit at or above the pointer
  // ==========================================================================

  // above_q holds ones from the pointer upwards
  logic [WIDTH-1:0] above_q;
  logic [WIDTH-1:0] upper;
  logic [WIDTH-1:0] upper_seen;
  logic [WIDTH-1:0] any_seen;
  logic [WIDTH-1:0] pick;
  logic [WIDTH-1:0] pick_seen;

  assign upper = need_i & above_q;

  // Prefix OR in log2(WIDTH) levels
  always_comb begin
    upper_seen = upper;
    any_seen   = need_i;
    for (int step = 1; step < WIDTH; step = step * 2) begin
      upper_seen = upper_seen | (upper_seen << step);
      any_seen   = any_seen | (any_seen << step);
    end
  end

  assign pick_seen = (upper != '0) ? upper_seen : any_seen;
  assign pick      = pick_seen & ~(pick_seen << 1);
  assign pick_o    = enable_i ? pick : '0;

  // ==========================================================================
  // Pointer
  // ==========================================================================

  // After a pick at the top bit every bit clears, so the next search wraps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (pick_o != '0) begin
      above_q <= pick_seen << 1;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `AMB_ASSERT(pick_one_hot, $onehot0(pick_o))
  `AMB_ASSERT(pick_needed, (pick_o & ~need_i) == '0)
  `AMB_ASSERT(pick_not_idle, enable_i && need_i != '0 |-> pick_o != '0)

endmodule
