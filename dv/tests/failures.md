# Top-level failures

Each case below is a disagreement between the block and the specification
found by the top-level testbench. The build is one of the configurations of
`dv/tb/tb.mk`, the seed is the test's `+SEED`, and the cycle counts from the
start of the simulation. Every case is reproduced with
`make tb-run TEST=<test> CFG=<build> SEED=<seed>`.

No case is open.

The last case closed, `bisect_tp_drain_abort` (an abort in the drain of
a run's last replay), was settled by section 19.6 of the specification,
which gives the cycle from which such an abort is ignored. The test now
requests the abort in the last cycle in which it acts and in the first in
which it is ignored, at every divider.

The case closed before it, `reset_short_pulse` (an `rst_ni` pulse inside one
cycle that spans no rising edge), tripped assertions that compared with
values sampled before the pulse. Those assertions now leave out the cycle
after such a pulse (`AMB_RESET_PULSE` in `rtl/amb_assert.svh`), or compare
with copies cleared by `rst_ni`, and the test passes at seeds 55 to 57.

Other tests hold `rst_ni` low across at least one rising edge.

The testbench drives the TAP at TCK = `clk_i`/10. The state inputs change
one clock after a TCK rising edge, so Capture-DR always spans a falling edge
as in a real TAP controller, TDI changes on the falling edge, and `tdo_o` is
taken on the falling edge of TCK.
