# Top-level failures

Each case below is a disagreement between the block and the specification
found by the top-level testbench. The build is one of the configurations of
`dv/tb/tb.mk`, the seed is the test's `+SEED`, and the cycle counts from the
start of the simulation. Every case is reproduced with
`make tb-run TEST=<test> CFG=<build> SEED=<seed>`.

| Test | Build | Seed | Cycle | Expected | Seen |
|------|-------|------|-------|----------|------|
| topup | small | 25 | 239 | `scan_in_o` of load 0 tick 0 from the decompressor (model bits, first difference at chain 0) | all zero |
| topup | default | 26 | 262 | as above | all zero |
| sig_unload | default | 34 | 669 | with MODE.SIG_UNLOAD, 8 words per interval with `chan_sig_o` high (24 for 3 intervals) | none |

The testbench drives the TAP at TCK = `clk_i`/10. The state inputs change
one clock after a TCK rising edge, so Capture-DR always spans a falling edge
as in a real TAP controller, TDI changes on the falling edge, and `tdo_o` is
taken on the falling edge of TCK.
