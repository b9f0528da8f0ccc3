# Top-level failures

Each case below is a disagreement between the block and the specification
found by the top-level testbench. The build is one of the configurations of
`dv/tb/tb.mk`, the seed is the test's `+SEED`, and the cycle counts from the
start of the simulation. Every case is reproduced with
`make tb-run TEST=<test> CFG=<build> SEED=<seed>`.

The open cases are listed below. The cycle is that of the request.

| Test | Build | Seed | Cycle | Expected | Seen |
|------|-------|------|-------|----------|------|
| bisect_tp_drain_abort | small | 234 | 11641 | `sm_abort_i` requested two cycles after `se` falls after load 8, the last load of the run's last replay (m = 2 with lo = 1 and hi = 3, so the run ends whatever the verdict), falls in step 6 and is ignored. `tp_ctrl_en_o` and `tp_obs_en_o` keep the masks of phase 1 until `test_mode_o` falls in cycle 11644, the run ends found with pattern 8 and nothing is logged | the abort acts. The enables are low from cycle 11643, BISECT_STATUS reads 00000412 (cause aborted after 4 replays), BISECT_PATTERN and BISECT_SIG0 read zero and ERR_ABORT is logged |
| bisect_tp_drain_abort | mixed | 235 | 13338 | as above, with `test_mode_o` falling in cycle 13341 | as above, with the enables low from cycle 13340 |

The last case closed, `reset_short_pulse` (an `rst_ni` pulse inside one
cycle that spans no rising edge), tripped assertions that compared with
values sampled before the pulse. Those assertions now leave out the cycle
after such a pulse (`AMB_RESET_PULSE` in `rtl/amb_assert.svh`), or compare
with copies cleared by `rst_ni`, and the test passes at seeds 55 to 57.

Other tests hold `rst_ni` low across at least one rising edge.

The testbench drives the TAP at TCK = `clk_i`/10. The state inputs change
one clock after a TCK rising edge, so Capture-DR always spans a falling edge
as in a real TAP controller, TDI changes on the falling edge, and `tdo_o` is
taken on the falling edge of TCK.
