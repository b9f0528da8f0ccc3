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

`else

  `define AMB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
  `define AMB_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
  `define AMB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)

`endif

`endif
