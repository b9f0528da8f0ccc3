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

// Clock, reset and the sequencer's configuration, load and tick, as the
// miter declares them and as both copies take them
`define MITER_LOOP_INPUTS \
  input logic      clk_i, \
  input logic      rst_ni, \
  input cfg_t      cfg_i, \
  input load_ctl_t load_ctl_i, \
  input tick_t     tick_i

`define MITER_LOOP_PORTS \
    .clk_i     (clk_i), \
    .rst_ni    (rst_ni), \
    .cfg_i     (cfg_i), \
    .load_ctl_i(load_ctl_i), \
    .tick_i    (tick_i)
