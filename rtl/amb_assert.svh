// ============================================================================
// amb_assert.svh : assertion and cover macros
// ============================================================================

`ifndef AMB_ASSERT_SVH
`define AMB_ASSERT_SVH

`ifndef SYNTHESIS

  // Concurrent check, disabled while the block is in reset
  `define AMB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
    name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
      else $error("%m: assertion %s failed", `"name`");

  `define AMB_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
    name : cover property (@(posedge clk) disable iff (!rst_n) (prop));

  // Outputs must be known once reset has been released
  `define AMB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
    name : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
      else $error("%m: %s is unknown", `"sig`");

  // An rst_ni pulse that spans no rising edge clears the flops, but the next
  // edge still sees values sampled before it. reset_pulse is high in the
  // cycle after such a pulse (rst_n high at the last edge, low since), and
  // the checks that compare with an earlier sample leave that cycle out.
  `define AMB_RESET_PULSE(clk = clk_i, rst_n = rst_ni) \
    logic reset_high_q; \
    logic reset_edge_q; \
    logic reset_pulse; \
    always_ff @(posedge clk) reset_high_q <= rst_n; \
    always_ff @(posedge clk or negedge rst_n) begin \
      if (!rst_n) reset_edge_q <= 1'b0; \
      else reset_edge_q <= 1'b1; \
    end \
    assign reset_pulse = reset_high_q && !reset_edge_q;

`else

  `define AMB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
  `define AMB_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
  `define AMB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
  `define AMB_RESET_PULSE(clk = clk_i, rst_n = rst_ni)

`endif

`endif
