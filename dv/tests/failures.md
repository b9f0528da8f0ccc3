# Top-level failures

Each case below is a disagreement between the block and the specification
found by the top-level testbench. The build is one of the configurations of
`dv/tb/tb.mk`, the seed is the test's `+SEED`, and the cycle counts from the
start of the simulation. Every case is reproduced with
`make tb-run TEST=<test> CFG=<build> SEED=<seed>`.

| Test | Build | Seed | Cycle | Expected | Seen |
|------|-------|------|-------|----------|------|
| reset_short_pulse | default | 55 | 390 | an `rst_ni` pulse inside one cycle that spans no rising edge resets the block like any other, because `rst_ni` is asynchronous, and no assertion fires | the register file's assertion `locked_program_stable` fails at the first rising edge after the pulse and stops the simulation, comparing the reset programming registers with their values from before the pulse (seeds 56 and 57 fail the same way) |

Other tests hold `rst_ni` low across at least one rising edge.

The testbench drives the TAP at TCK = `clk_i`/10. The state inputs change
one clock after a TCK rising edge, so Capture-DR always spans a falling edge
as in a real TAP controller, TDI changes on the falling edge, and `tdo_o` is
taken on the falling edge of TCK.
