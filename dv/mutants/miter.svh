// ============================================================================
// miter.svh : original and mutant copies of one miter
// ============================================================================

// The including miter defines MITER_PARAMS, the parameter overrides of both
// copies, and MITER_PORTS(COPY), their port connections with every output
// taken into element COPY (0 for the original, 1 for the mutant)

`define MITER_PAIR(MODULE) \
  MODULE #(`MITER_PARAMS) u_original (`MITER_PORTS(0)); \
  MODULE``_mutant #(`MITER_PARAMS) u_mutant (`MITER_PORTS(1));

// Outputs are compared from the cycle after the first reset on
`define MITER_RESET_SEEN \
  logic reset_seen = 1'b0; \
  always_ff @(posedge clk_i) begin \
    if (!rst_ni) reset_seen <= 1'b1; \
  end
