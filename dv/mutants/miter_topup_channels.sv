// ============================================================================
// miter_topup_channels.sv : original and mutated topup_channels
// ============================================================================

module miter_topup_channels (
  input logic [31:0] width_i,
  input logic [31:0] channels_i
);

  // Every 32-bit argument, a superset of the parameter ranges
  always_comb begin
    assert (amb_pkg::topup_channels(width_i, channels_i) ==
            amb_pkg_mutant::topup_channels(width_i, channels_i));
  end

endmodule
