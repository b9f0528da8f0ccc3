# Amble-LBIST

Amble-LBIST is a logic BIST and scan-compression controller for one CPU
cluster or accelerator tile. It drives up to 1,024 scan chains of up to
4,096 cells from a programmable ring generator through a low-toggle shaper,
holds a rotating fraction of the chains during shift, captures in up to
eight at-speed groups (stuck-at, launch-on-capture, or launch-on-shift
through the tile's pipelined scan enable) and compacts the responses into an X-masked MISR whose
interval signatures are compared with goldens from an SRAM store. In
production it loads deterministic top-up patterns from the tester channels
or the store through the same ring, working as a continuous-flow
decompressor. A BIST session can be split into phases that switch the
tile's control and observe test points, and the block can be reached from
an IEEE 1687 network as well as from APB and the 1149.1 TDR. The block is
written in SystemVerilog for ASAP7 at 320 MHz.
The Amble-LBIST Interface Specification (`doc/interface.rst`) defines everything seen at the
ports and registers, and the design review table (`doc/design_review.rst`)
lists each review finding with the test that covers it.

## Block diagram

```
   APB4 ─────► amb_regs ◄───── amb_tdr ◄── TAP (TCK domain, synchronized)
                 │  ▲  ▲
                 │  │  └───────── amb_ijtag ◄─► 1687 network (SIB, command, status)
                 │  ▲   cfg, cmd
     store window│  │ status            pwr_req/grant, quiesce_req/ack,
                 ▼  │                   isolate, test_mode, tile_reset_req/ack
   ┌────────► amb_mem          amb_seq ◄──────────────────────────────────►
   │         (2 banks of        │ load_ctl, tick, occ_start, abort
   │          SRAM macros)      ▼        ▲ word_ready, sig_room
   │  stream ─────────────► amb_decomp ◄──────────────────────► chan_in_i,
   │                          │ inject                            chan_in_req_o
   │  seeds ──────────────► amb_prpg ──► amb_shape ──────────► scan_in_o
   │                        (ring, phase shifter, top-up taps)
   │  masks ──────────────► amb_xmask ◄─ amb_hold ───────────► chain_shift_en_o
   │                        (drop vector,            amb_occ ─► scan_en_o
   │                         compactors)                       capture_en_o
   │  goldens, dumps ─────► amb_misr ───────────────────────► chan_out_o, chan_sig_o
   │                          └────────► amb_status ─────────► sm_*, irq_o
   └──────────────────────────┘       phase table ─► amb_tp ─► tp_ctrl_en_o, tp_obs_en_o
                        POWER, amb_seq state, tick ─► amb_power ─► pwr_units_o, pwr_active_o
   amb_seq ◄──► amb_bisect (search bounds, m, replay count, compare, results)
                  ▲ replay signature and golden m from amb_misr
```

The companion block `amb_sched` sits between the PMU and up to 32 instances.

```
                 APB4 ─► amb_sched_regs (CAP, AGE, HOLD, tile state, error log, IRQ)
                               │ cap, age, hold                 budget_i (PMU clock)
                               ▼                                   │
  pwr_req_o,   ─► amb_sync ─► amb_sched_core ◄─────────────────────┘
  pwr_units_o,                 (charge and drop servers, amb_sched_rr,
  pwr_active_o                  running sums, age order, decisions)
  of each tile                 │
                               └──► tile_grant_o ─► pwr_grant_i of each tile
```

## Features

The status of each feature is listed below. This is release 2.0, which the
ID register reports in its revision field. Release 1.2 added the test-point
enables, release 1.3 the 1687 client, release 1.4 the session cost and
activity outputs for a power scheduler and release 1.5 on-chip bisection.
Release 2.0 has the features of release 1.5, and its handshake requesters
leave reset only after a pin sample of their acknowledge (Amble-LBIST Design
Review, section 8).
The power-budget scheduler `amb_sched` is a companion block with its own
top, specification (`doc/sched.rst`, the Amble-LBIST Power Scheduler
Specification) and register header (`sw/amb_sched_regs.h`).

| Feature | Status |
|---|---|
| BIST session: ring generator with programmable polynomial, seed store and reseeding | built, tested at the top level |
| Phase shifter with the specification's tap rule (rank and separation by construction) | built, tested |
| Low-toggle shaper, AND of k = 0 to 4 control outputs per group, plain mode | built, tested |
| Hold rotation with split first and last loads | built, tested, invariants proved on the unit |
| Capture groups: stuck-at and launch-on-capture, simultaneous or staggered | built, tested, settle and abort rules proved on the unit |
| Launch-on-shift capture on every enabled group one cycle after the last tick, with the scan enable driven `SE_PIPE` (0 to 4) cycles ahead of the tile's pipeline and the last ticks of every load committed | built, tested at the top level at `SE_PIPE` 0 to 4, launch edge, settle and abort rules proved on the unit |
| Static and per-pattern X masks, MISR compactor, interval signatures, golden compare, dump | built, tested, dropped-chain independence proved on the unit |
| Session sequencer: 4-phase handshakes that leave reset only after a pin sample of each acknowledge, timeouts, watchdog, abort, grant pause, post-test reset | built, tested, abort bound and handshake rules proved on the unit |
| APB4 registers with lock and shadow, TDR port, status, error log, interrupt, safety-manager outputs | built, tested |
| Store on `fakeram7_256x32` macros, two banks with fixed-priority arbitration | built, tested, arbitration proved on the unit |
| Top-up sessions: continuous-flow decompressor from the pins or the store, running sum on odd chains, injectors spaced for the programmed channel count, tick hold-back | built, tested, buffer order proved on the unit |
| Channel outputs: top-up slices and interval signature unload through a two-signature queue | built, tested, queue order proved on the unit |
| Test-point enables per phase: up to `PHASES` (1 to 8) phases from a locked, shadowed phase table in registers, `TP_CTRL` and `TP_OBS` (1 to 64) enables switched only at the first tick of a load, phase 0 in top-up sessions, configuration check 22 | built, tested at the top level at `PHASES` 1, 3, 4 and 8 and enable counts 1 to 64, switching rule proved on the unit |
| IEEE 1687 client: SIB, command register in the TDR's format and a status register, rising-edge segment timing, own reset, ICL (`rtl/amb_ijtag.icl`) and PDL (`rtl/amb_ijtag.pdl`) | built, tested in a network with plain segments before and after it at the TCK limits, PDL run by a retargeting script (`dv/ijtag/amb_retarget.tcl`), update and closed-segment rules proved on the unit |
| On-chip bisection to the first failing pattern of a failing interval: CTRL `bisect` from APB, the TDR and the 1687 client, replays of the session from pattern 0 under one grant, quiesce and isolation, a binary search over prefix goldens from a table in the store, result registers and an interrupt bit of its own, the failing session's results untouched, checks 24 to 27 (`amb_bisect`, specification section 19) | built, tested at the top level (`bisect_*`, every scan-in bit of every replay, the result, the replay gap and the run length against the model), search proofs on `amb_bisect`, 208-fault run `make bisect` |
| Power-budget scheduler `amb_sched` for 2 to 32 tiles on the PMU's clock: synchronized requests, costs and active levels, a charged sum kept incrementally, grants within the lower of the PMU budget and a software cap, withdrawal of the newest grants after a drop, oldest first with an age bypass, over-limit costs logged and never granted, no grant after its reset until every input has been sampled, APB4 registers | built, tested by its own unit testbench against a transaction-level model at `TILES` 2, 8 and 32 and by three small-build instances under one scheduler (`make sched-int`), proofs at `TILES` 2 |
| Session cost and activity for a power scheduler shared across tiles: `pwr_units_o` from the locked, shadowed POWER register, held through the power handshake, `pwr_active_o` over the granted loads, `PWR_LIMIT` (1 to 255) in BUILD3 and configuration check 23 | built; port rules checked by the top-level checkers in every top-level test and by assertions in `amb_power`, check 23 tested in `config_errors` and the `amb_seq` unit test |

## Build and test

`make setup` installs the pinned Python packages (galois 0.4.12, kyupy
0.0.5 and numba 0.68.1), and `.ci/run` installs them before it calls
`make ci`. The CI run ends with the line `N passed, M failed`. Tests listed
in `dv/tests/known_issues.txt` print as `KNOWN` and do not fail the run, and
a step that exits non-zero without a FAIL line of its own counts as failed.
From four cores up the CI steps run side by side, and job counts follow
`nproc`. The build folder of a whole run grows to about 17 GB, so
`.ci/run` stops at once with a FAIL line when less than 20 GB is free.

The CI targets are listed below. The times are those of one whole
`.ci/run` of release 2.0 (commit ecaaf80) on a clean clone with an empty
HOME, on an otherwise idle 8-core machine, with the steps side by side.
Such figures differ between machines of the same kind. Whole runs of
release 1.5 in the same conditions took about 17 minutes on one 8-core
machine (commit 4fdbf73) and 34 minutes (2,034 s) on another (commit
5a8fe35, whose checks are the same).

| Command | What it checks | Time |
|---|---|---|
| `make ci` | the six targets below, 803 passed, 0 failed and 8 known in that run | 37 minutes (2,221 s) |
| `make lint` | Verilator `-Wall` and slang on every build of `syn/builds.txt` | 736 s |
| `make elab` | Yosys (`read_slang`) on the default and largest builds and on `amb_sched` at `TILES` 2, 8 and 32, failing on latches, loops, undriven or multiply driven nets | 360 s |
| `make formal-ci` | every SymbiYosys proof of the formal verification notes except the five slowest (the signature word order, the 13-chain rotation, the two test-point proofs at four phases and the bounded charged-sum proof of the scheduler) | 1,828 s |
| `make test` | unit tests, the CUT self-test, the C model self-test, the top-up encoding sample (21 rows), the galois checks and the top-level fast suite (`dv/tests/cases/fast.cfg`), built with coverage in CI, and the kyupy cross-check, a 10,000-fault stuck-at sample, a 2,000-fault transition sample of both launch modes, the diagnosis and bisection samples and `make sched-int` (three small-build instances under one `amb_sched`) | 2,065 s (8,259 CPU s), of which the top-level suite 1,829 s and the fault samples 1,834 s |
| `make mutants` | every row of `dv/mutants/mutants.tsv` against its test, and the miter proofs that take seconds | 1,195 s (6,986 CPU s) |
| `make coverage` | line and branch coverage per RTL file (at least 90% each, exclusions in `dv/coverage/exclusions.txt` with their reasons), every `AMB_COVER` point, the top's port toggles and the covergroups of the top level and the scheduler. In CI it reports on the data of the test step | 152 s |

The runs below stay outside CI because of their length. A time is given
only where a run was measured, with its conditions.

| Command | What it checks | Time |
|---|---|---|
| `make formal` | every proof, 52 of them, two at a time | 9 minutes (1,013 CPU s) at commit 07d9ae5, whose RTL is that of the release, two jobs beside a layout run and other builds with a load average of up to 18: 52 of 52 proved |
| `make formal-mutants` | that each proof with a row in `dv/formal/mutants.tsv` (49 of the 52) fails on a broken copy of its unit | not measured for this release |
| `make mutants-proofs` | every equivalence proof of the mutant table, among them the seven that take minutes (M04, M11, M113, M117, M167, M168, M169) | 23 minutes (1,375 CPU s) at commit 07d9ae5, one proof at a time beside a layout run and other builds: 16 of 16 proved |
| `make coverage` alone | the unit tests and the fast suite with coverage, then the report | not measured |
| `make tb-checker-mutants` | deliberate one-line bugs in copies of the testbench (`dv/tb/checker_mutants.tsv`), each of which the port checkers must catch, in each capture mode | not measured |
| `make tb-long` | the long top-level tests on the largest builds and the 4,096-pattern launch-on-shift key-on session | not measured |
| `make topup-sweep` | the whole top-up encoding sweep, 587 rows | 19.0 minutes with three processes on a shared machine |
| `make fault-coverage` | the whole stuck-at fault list at 4,096 patterns | 42 minutes, two runs side by side |
| `make fault-transition` | transition-fault coverage of the whole list at 4,096 patterns, both launch modes, plain and at k = 1 with 0% and 20% non-shift chains | 33 minutes on two cores |
| `make diag`, `make bisect` | every fault of the 208-fault diagnosis table, diagnosed and then bisected | `make bisect` 12.7 minutes on a shared machine, `make diag` not measured |
| `make sched-long` | the scheduler testbench at `TILES` 2, 8 and 32, eight seeds of 400,000 cycles | not measured |
| `make synth`, `make synth-timing`, `make pnr` | the OpenROAD flow on ASAP7 for one row of `syn/builds.txt` (`PNR_BUILD`, default `default`). `make pnr` ends with `make pnr-report`, which fails on a missing report or any breach of the release rule. `make synth-timing` fails when a port lacks its own minimum or maximum delay and names it | `make pnr` of the default build 152 minutes and 19.5 GB at the peak step (commit 69e0500) and 94 minutes and 19.3 GB (commit ff671ca), of `sched32` 77 minutes and 11.3 GB (commit f6ff816), of `xmask_full` 144 minutes and 16.8 GB |
| `make gate-sim`, `make gate-x` | `smoke`, `keyon_short`, `bisect_found` and `tp_phases` on the default build's netlist (routed once the layout has run, else synthesized), and the check in Icarus that every output is known and at its reset value after `rst_ni` from an unknown state | not measured |
| `make gate-sched-sim`, `make gate-sched-x` | the scheduler's unit testbench (seed 1, its directed cases and 5,000 random cycles) and the check from X on the `sched32` netlist (routed once the layout has run, else synthesized) | 4 minutes and 10 s on the routed netlist, on an otherwise idle 8-core machine |
| `make ps-separation` | the measured phase-shifter separation of every tested build | not measured |

The mutant table holds 170 one-line RTL faults, drawn with shuf by
`scripts/mutants.py draw` from a fixed operator list, first over every RTL
file but the generated polynomial table and the assertion macros, and then
over the lines that each later feature added or changed.
Rows that do not build or whose line is gone move to
`dv/mutants/dropped.tsv`. Mutants that no test can kill are proved
equivalent by SymbiYosys miters (`dv/mutants/miter_*.sby`). The miters of
amb_hold, amb_tp and amb_misr assume the load order of the sequencer. That
assumption is proved on amb_seq for the amb_tp miter
(`amb_seq:no_shift_before_load`) and not for the others. One row is waived:
M179, a reset value in amb_seq_loop that every session and replay start
overwrites before it is read, whose miter proof was stopped undecided.

## Measured results

The figures below were measured on the default build (256 chains, 64-bit
ring and MISR, 8 groups) unless stated. Each names the make target and test
that measured it.

| Requirement | Target | Measured | Measured by |
|---|---|---|---|
| Key-on session, 4,096 patterns | signatures match, isolation released after reset ack | pass | `make test`, test `keyon_full` |
| Per-pattern overhead, BIST | at most 6 cycles | 2 cycles at every boundary, d = 1, 2, 4, 8 | `make test`, tests `keyon_short`, `keyon_full`, `overhead_worst` |
| Per-pattern overhead, launch-on-shift (specification section 4.3) | at most 6 cycles | 2 cycles at every boundary, d = 1, 2, 4, 8, with one, several and all groups, split loads, reseeds, masks and held chains, at `SE_PIPE` 1, 2 and 4 | `make test`, tests `los_groups`, `los_hold`, `keyon_los_short` (mixed, default and wide builds) |
| Stuck-at and launch-on-capture windows at the scan cells with the scan-enable pipeline | unchanged from `SE_PIPE` 0, overhead 2 | the same windows and 2 cycles at every boundary at `SE_PIPE` 0 to 4 | `make test`, test `se_pipe_modes` (small, mixed, default, wide and `chan3` builds) |
| Top-up with committed ticks | no tick held back after `scan_en_o` falls | never held back after the fall; from the pins and from the store under APB reads, one channel word per tick and no stall at `SE_PIPE` 1, 2 and 4, d = 1; stalls counted when the pins are starved | `make test`, tests `los_topup`, `los_topup_throughput`, `topup_throughput` |
| Per-pattern overhead, top-up | WARMUP x d plus the BIST figure | WARMUP x d + 2 cycles at every boundary, d = 1, 2, 4, 8, from the pins and from the store with APB reading it, no tick held back | `make test`, test `topup_throughput` (default and wide builds) |
| Scan-input toggle probability, k = 1 to 4 | within 5% of 0.5 x 2^-k | 0.24988, 0.12488, 0.06241, 0.03116 | `make test`, tests `toggle_k1` to `toggle_k4` |
| Scan-cell toggles, k = 1, 20% non-shift, 1,024 patterns | at most 60% of plain | 53.7% (held fraction 0.195, response toggle rate 0.480) | `make test`, test `toggle_hold` |
| Stuck-at coverage, k = 1 with 20% non-shift against plain, 4,096 patterns | within 1.0 point | whole list of 189,226 faults (stuck-at 0 and 1 on every stem and fanout branch, the test-point gates and enables included, all enables low): 98.73% against 98.69% (+0.04 points) | `make fault-coverage` |
| Stuck-at coverage at k = 2, 3 and 4, 20% non-shift, 4,096 patterns | reported | 98.69%, 98.60% and 98.66% over the whole list | `make fault-coverage` |
| Stuck-at coverage with phased test points, k = 1, 20% non-shift, 4,096 patterns | reported | 98.91% with the phase table of `doc/fault_flow.rst` (phases from patterns 0, 2,048, 2,731 and 3,414, observe points on throughout, half of the control points in each middle phase) against 98.73% without, 2,055 faults left undetected against 2,396 | `make fault-coverage` |
| Same, sampled in CI | within 1.0 point | 10,000 faults drawn on seed 1: 98.75% against 98.63% (+0.12 points) | `make test` (`make fault-coverage-ci`) |
| kyupy and SystemVerilog CUT models agree | equal responses over 64 patterns | 264,540 and 261,260 known scan-out bits agree (k = 1 and plain), and the session with phased test points agrees too, X flags equal | `make test` (`make fault-coverage-ci`) |
| Transition-fault coverage, 4,096 patterns, whole list of 188,142 faults of the CUT netlist before the test points were added (design review L6) | reported | launch-on-capture 95.62% (plain), 95.39% (k = 1, 0% non-shift), 95.49% (k = 1, 20% non-shift); launch-on-shift 98.11%, 97.78% and 97.88%; 33 minutes on two cores. Not measured again on the netlist with test points | `make fault-transition` |
| Same, sampled in CI | reported | sample of 2,000 faults drawn on seed 1: launch-on-capture 95.35% (plain), 94.85% (k = 1, 0% non-shift), 95.15% (k = 1, 20% non-shift); launch-on-shift 98.35%, 97.85% and 98.00% | `make test` (`make fault-transition-ci`) |
| Diagnosis: dumped signatures against the C model | at least 98% of detected faults | whole table of 208 faults on the gate-level CUT with test points, the netlist driving the observe cells: 200 of 200 detected faults match (100%), failing interval and fail map as predicted, 8 of 8 undetected faults pass, 0 misses (commit 0f276c3, two jobs, 499 s with the build) | `make diag` (gate-level CUT with the faulty net forced) |
| Same, sampled in CI | at least 98% | every tenth fault of the table and every undetected fault | `make test` (`make diag-ci`) |
| Top-up encoding, 80% care-bit fill, across the parameter range | at least 95% of cubes | every one of 587 rows passes (CHAINS 8 to 1,024, PRPG_W 24 to 128, every C from 1 to 16 within the channel limit, L 16 to 4,096, separations 0 and 1 included). Worst row 97.0% (8 chains, PRPG_W 128, 16 channels, C = 1, L = 4,096). 19 minutes with 3 jobs | `make topup-sweep` |
| Same, sampled in CI | at least 95% | 21 rows, among them the formerly failing builds, worst 97.0% | `make test` (`make topup-sweep-ci`) |
| Encoded cubes loaded through the RTL | every care bit correct | every solved cube loaded from the pins and from the store with all care bits correct at `scan_in_o` | `make test`, test `topup_cubes` (small, default, wide and `chan3`, the last with 3 channels at 128 chains and `SE_PIPE` 3) |
| Abort to idle | at most 64 cycles | checked by a top-level assertion in every test; worst 23 cycles over the 57 aborts of the fast suite that meet the bound's preconditions (TDR aborts are not seen at the ports). Proved on amb_seq, and an abort in each port-visible sequencer state checked by `abort_states` | `make test`, checker `amb_abort_check`; `make formal-ci`, proof `amb_seq:abort_to_idle` |
| Handshakes after a reset (specification sections 3.3 and 14) | no request until its acknowledge has been sampled low after the reset | the grant and both acknowledges held high across `rst_ni` for 0 to 420 cycles: no request rises early, the next session waits in HS_WAIT and passes with the model's signatures, an APB access in the first cycle after the reset is served; the acknowledge sampled after reset proved on `amb_hs4` with its synchronizer | `make test`, test `reset_acks_high` and unit test `amb_hs4`; `make formal-ci`, proof `amb_hs4:ack_sampled_after_reset` |
| Meetings of bisection (specification sections 15, 19.5 and 19.6) | the stated outcome, compared by the scoreboard | bisect requests from two and three ports and with `sm_start_i` swept across their meeting, aborts and the watchdog at the posting cycle and the cycle after, every timeout that ends a run, the watchdog inside a replay and in every cycle from four before the last tick of one replay to four after the ISOLATE cycle of the next, and the load number of ERR_WATCHDOG and ERR_GRANT_TIMEOUT predicted by the model in every test | `make test`, tests `bisect_start_meet`, `bisect_abort_post`, `bisect_timeouts`, `bisect_watchdog_replay`, `bisect_watchdog_gap` |
| Full error log (specification section 13) | eight entries, then the overflow flag | filled inside a session and inside a bisection run, every entry, the flag and the clear checked, and the error interrupt bit set again by an error past the eighth | `make test`, tests `err_log_full`, `bisect_err_log_full`, `err_log_overflow_irq` |
| Watchdog acting cycle (specification section 19.6) | `A + 1024*W + 2 + z`, `z` the zero low bytes of `W` | exactly that cycle, read from the fall of `pwr_active_o` and from the posting before isolation, at `W` = 255, 256 and 257 in sessions, 255 and 256 before isolation and 256 in a bisection run, the load number of ERR_WATCHDOG checked in each. Sessions at 0x200, 0x300 and 0x10000 (`z` = 2) also act in their cycles, each run once, 0x10000 in 32 minutes | `make test`, test `watchdog_wide_counts`; its three lines in `make tb-long` |
| `rst_ni` pulse inside one cycle | the block clears and no check fires | passes at seeds 55 to 57 | `make test`, test `reset_short_pulse` (seed 55 in the suite) |
| Invariants of the requirements | hold in every test | checked at the ports in every top-level test by `amb_invariant_check`; chains that are held, masked or outside a tick return random bits instead of the CUT response, and every signature still matches | `make test` |
| Test-point enables (specification section 17.2) | change only at the first tick of a load, equal the masks of the pattern's phase, low outside test mode and after an abort | held in every top-level test, checked at the ports by `amb_tp_check`, and every interval signature matched with the test points switching | `make test`, tests `tp_*` and every session test |
| 1687 client at the TCK limits (specification section 18.3) | every bit of the network correct at the limits | no bit lost or borrowed at 2 high and 2 low `clk_i` cycles with a plain segment after the client and at 4 high and 2 low, the TCK phase swept over 1.25 `clk_i` periods, the neighbouring segments' bits checked. The 4 and 2 limit straight into a falling-edge TDO flop is run by the unit test only | `make test`, test `ijtag_timing` and `bash scripts/test.sh unit-amb_ijtag` |
| Bisection after a failing session (design review L7, specification section 19) | first failing pattern, its signature and the replay count match the model; safety-manager outputs, fail map, failing interval and dumps unchanged; a passing CUT gives not reproduced after one replay | every one matches in the 21 `bisect_*` lines of the fast suite (small, mixed and default builds) in the CI run of commit ecaaf80: every scan-in bit of every replay checked, the results against the model, the safety outputs every cycle, every store word after the run | `make test`, tests `bisect_found`, `bisect_ends` and the other `bisect_*` tests |
| Bisection table and watchdog (design review L8) | an oversized table refused; the largest table that fits runs with the key-on watchdog | 505 entries at word 7 of the small build's store accepted, 506 refused with check 26; the run at 505 entries takes 10 replays and 272,585 cycles with the watchdog at the key-on session's 31 units | `make test`, test `bisect_table` |
| Bisection run length (specification section 19.7) | the gap between replays stated and the run length given by a formula | gap 96 cycles; every timed run's length from the first tick to the last equals the formula (for example 745 cycles for 3 replays and 5,947 for 4) | `make test`, tests `bisect_found`, `bisect_ends`, `bisect_modes` |
| Per-pattern overhead inside a replay | at most 6 cycles | 2 cycles at every boundary of the sessions and replays of the bisection tests | `make test`, checker `amb_tb_checkers` in the `bisect_*` tests |
| Bisection on a faulty CUT | every run of a failing session matches the model | 208 diagnosis-table faults injected into the gate-level CUT, the netlist driving the observe cells: 200 failing sessions give cause found with the model's first failing pattern, signature and replay count (95 runs of four replays, 105 of five), the 8 passing sessions give not reproduced after one replay, 208 of 208 runs match, 0 misses; the expectation comes from kyupy's faulty-circuit responses through the C model (commit 0f276c3, 432 s on two jobs) | `make bisect` |
| Same, sampled in CI | every run matches | the first 6 faults of the table, 6 of 6 match | `make test` (`make bisect-ci`) |
| Scheduler against its reference model (`amb_sched`, Amble-LBIST Power Scheduler Specification) | every grant and withdrawal as the model predicts; the charged sum within the limit except within the stated bound after a drop | every cycle matches at `TILES` 2, 8 and 32 (seeds 1 and 2 of 40,000 cycles each in CI, seeds 1 to 10 once), with random costs, sessions, pauses, budget and cap changes, APB errors and wait states and resets of the scheduler and of tiles; the directed cases of design review L1, L3 and L10, the age bypass at AGE - 1, AGE and AGE + 1 and the cap lowered in mid-traffic | `make test` (suite `unit-amb_sched`), `make sched-long` |
| Scheduler with real instances (design review L1) | every session passes; the charged sum within the limit except within the stated bound after a drop | three small-build instances with clocks of 3,125, 2,903 and 3,571 ps under a scheduler at 4,013 ps: every session passes with matching signatures and dumps, the L1 case and a drop inside a split final unload directed, the charged sum asserted in every scheduler cycle | `make test` (`make sched-int`) |
| Scheduler grant latency (specification section 4.1) | stated and measured | `S + 1` scheduler cycles from the edge that first samples the request (3 at two synchronizer stages), checked cycle by cycle against the model | `make test` (suite `unit-amb_sched`) |
| Session cost check (design review L9) | a zero and an over-limit cost refused | refused with check 23 on the small (`PWR_LIMIT` 1), mixed (100) and default (255) builds, nothing raised at the ports, legal costs run passing sessions | `make test`, test `pwr_units_check` |
| 320 MHz on ASAP7, `amb_sched` before placement | no negative slack | `TILES` 8: +1,902.7 ps, 4,829 cells; `TILES` 32: +1,644.3 ps, 22,632 cells. Release 2.0 at `TILES` 8: +1,902.7 ps, 191 of 191 ports with a minimum and a maximum delay | `make synth PNR_BUILD=sched8` and `sched32`, `make synth-timing` |
| Routed `amb_sched` netlist (`TILES` 32, commit f6ff816, the routed row) | one unit test passes; every output known after reset from X | the unit testbench's seed 1 passes on the routed netlist, every grant and withdrawal checked against the model; every output known and zero in reset and for 48 cycles after it in Icarus | `make gate-sched-sim`, `make gate-sched-x` |
| 320 MHz on ASAP7, `amb_sched` at `TILES` 32, routed (commit f6ff816, whose scheduler RTL is that of release 2.0) | every net routed, no DRC or antenna violation, no max slew, capacitance or fanout violation, no negative setup or hold slack at WC and BC, minimum and maximum delays on every port | every net routed, 0 DRC, 0 antenna, 0 slew, capacitance and fanout violations; setup slack +1,104.4 ps (WC) and +1,824.9 ps (BC); hold slack +60.5 ps (WC) and +18.5 ps (BC); 455 ports with minimum and maximum delays; 320 unconstrained endpoints, the first synchronizer stages of the tile requests, costs and active levels behind the false path that `syn/sched_constraints.sdc` gives with its reason. 8,697 um2 at 45.3% utilization, 29,428 cells, 4.9 mW (WC, default activity), 77 minutes of flow steps and 11.3 GB at the peak step, beside other builds at two jobs | `make pnr PNR_BUILD=sched32`, `make pnr-report PNR_BUILD=sched32` |
| Code coverage of the RTL | at least 90% of lines and of branches in every file | every file at or above 93.1% of lines and 94.6% of branches, all files 2,539 of 2,542 lines (99.9%) and 2,734 of 2,738 branches (99.9%); lowest `amb_hs4`, whose branch for an acknowledge raised unasked in idle no bench reaches, then `amb_misr` (99.4% and 99.1%); every other file 100% of lines and branches. 123 of the 125 `AMB_COVER` points hit, and `replay_golden_late` and `hs4_stale_ack` listed as unreachable with their reasons. Port toggles of `amb_top`: 2,155 of 2,170 transitions (the upper bits of `sm_fail_interval_o` stay low in the default build's tests). The scheduler's files, from its own testbench: `amb_sched_core` 100% of lines and 99.4% of branches, `amb_sched_regs` 99.1% and 99.2%, the others 100%, 11 of 11 cover points, every port toggle | `make coverage` (the CI run of commit ecaaf80) |
| Functional coverage at the top level | every bin hit or listed | 313 of 313 bins hit: session kind x divider, k x hold ratio x capture mode, abort in every port-visible sequencer state, every configuration check, every timeout and the watchdog, the requirements' corner cases, phase boundaries on a reseed, an interval end and a masked pattern, every phase, the test-point range ends, SIB state x scan operation, each reset x client state, the three-way register meeting and the meetings of bisection (`cg_bisect_meet`) | `make coverage` (`dv/scripts/fcov.py`, the CI run of commit ecaaf80) |
| Functional coverage of the scheduler | every bin hit or listed | 68 of 68 bins hit: tile state x limit change, withdrawals, the age bypass, each reset, a scheduler reset with a grant withdrawn (directed) | `make coverage` (`make sched-coverage`, the CI run of commit ecaaf80) |
| Formal proofs | complete proofs of the unit invariants | 52 proofs at small builds (`doc/formal.rst`), among them the handshake acknowledge sampled after reset on `amb_hs4` with its synchronizer, the bisection search on `amb_bisect` (replay limit, result inside interval `k`, the found prefix failed and the one below it passed, bounds narrowing with every replay) and four complete proofs on `amb_sched` at `TILES` 2 (grants within the limit, no lost grant, no grant to an unsynchronized or over-limit request, one grant per cycle), each also shown to fail on a broken copy. Two scheduler proofs are bounded, not complete: the charged sum after a drop and the progress of the oldest fitting request, by BMC to 30 cycles. `make formal-ci` runs 47 of them; the four slowest of earlier releases and the bounded charged-sum proof run in `make formal`. `make formal` at commit 07d9ae5, whose RTL is that of the release, proved all 52 | `make formal`, `make formal-ci`, `make formal-mutants` |
| Mutants | every one killed or proved equivalent, at most two waived | 170 rows, one waived (M179); M129 moved to `dv/mutants/dropped.tsv` when its line of `amb_ijtag` moved into `amb_tck_edge`. In the CI run of commit ecaaf80 every row ran: 162 killed or proved by the fast miters, seven proofs left to `make mutants-proofs` (M04, M11, M113, M117, M167 to M169) and M179 waived. `make mutants-proofs` at commit 07d9ae5, whose RTL is that of the release, proved all 16 equivalences of the table, M04, M11, M113 and M117 among them | `make mutants`, `make mutants-proofs` |
| 320 MHz on ASAP7, full-size build of release 1.5, before placement | no negative slack | worst setup slack +1,400.3 ps at the slow corner, at `pwr_active_o` against its half-period output delay; inside the units `u_regs` +1,632.5 ps, `u_seq` +1,684.0 ps, `u_bisect` +1,735.6 ps, `u_power` +2,238.1 ps, `u_tp` +2,099.2 ps, `u_ijtag` +2,097.5 ps; 106,853 cells, 15,486 flip-flops and 32 macros (RTL of commit cd90952) | `make synth PNR_BUILD=large`, `make synth-timing PNR_BUILD=large` |
| 320 MHz on ASAP7, default build of release 2.0, before placement | no negative slack, a minimum and a maximum delay on every port | worst setup slack +1,409.1 ps at the slow corner, at `pwr_active_o` against its half-period output delay; inside the units `u_regs` +1,639.5 ps, `u_seq` +1,617.5 ps, `u_bisect` +1,725.8 ps, `u_power` +2,207.1 ps, `u_tp` +2,041.3 ps, `u_ijtag` +2,097.5 ps, `u_tdr` +2,591.5 ps; 50,350 cells and four macros; 974 of 974 ports with a minimum and a maximum delay (RTL of commit 2dc4bd6, whose RTL is that of the release) | `make synth`, `make synth-timing` |
| 320 MHz on ASAP7, default build of release 1.5, before placement | no negative slack | worst setup slack +1,409.1 ps at the slow corner, at `pwr_active_o` and `pwr_units_o` against their half-period output delay; inside the units `u_regs` +1,698.7 ps, `u_seq` +1,748.2 ps, `u_bisect` +1,732.2 ps, `u_power` +2,238.1 ps, `u_tp` +2,075.0 ps, `u_ijtag` +2,097.5 ps; 50,450 cells, 7,302 flip-flops and four macros (RTL of commit cd90952) | `make synth`, `make synth-timing` |
| 320 MHz on ASAP7, default build, routed (commit 69e0500, the RTL of release 1.5 with the handshake reset rule of specification section 3.3; the differences from release 2.0 are in the known issues) | every net routed, no DRC or antenna violation, no max slew, capacitance or fanout violation, no negative setup or hold slack at WC and BC, minimum and maximum delays on every port | every net routed, 0 DRC, 0 antenna, 0 slew, capacitance and fanout violations; setup slack +1,016.8 ps (WC) and +1,239.5 ps (BC); hold slack +69.8 ps (WC) and +11.1 ps (BC); 974 ports with minimum and maximum delays; 10 unconstrained endpoints, all behind the false paths that `syn/constraints.sdc` names. 20,024 um2 at 42.9% utilization, 59,196 cells and 4 macros, 10.0 mW (WC, default activity), 150 minutes of flow steps and 19.5 GB at the peak step (detailed routing), beside other builds at two jobs | `make pnr`, `make pnr-report` (the report also run again with the port check of release 2.0 on the same results, same figures) |
| 320 MHz on ASAP7, default build, routed from the release 2.0 RTL (commit ff671ca, whose `rtl/` and `syn/` are those of this release) | the release rule of the routed row above | not met: hold slack -2.9 ps at BC on 5 endpoints, each an input pin of a store macro driven from a flip-flop (worst `u_prpg.seed_req_o[144]` to `addr_in[3]` of a store macro). Everything else meets the rule: every net routed, 0 DRC, 0 antenna, 0 slew, capacitance and fanout violations; setup slack +1,030.3 ps (WC) and +1,241.6 ps (BC); hold slack +67.6 ps (WC); 974 ports with minimum and maximum delays; 10 unconstrained endpoints, all behind the false paths that `syn/constraints.sdc` names. 20,103 um2 at 42.8% utilization, 59,428 cells and 4 macros, 9.4 mW (WC, default activity), 94 minutes of flow steps and 19.3 GB at the peak step. The miss is listed in the known issues | `make pnr`, `make pnr-report` (FAIL) |
| 320 MHz on ASAP7, `amb_xmask` alone at full size (1,024 chains, MISR_W 128, 16 channels), routed (commit 0bbdbc4, whose `amb_xmask` RTL is that of this release) | the release rule of the routed row | every net routed, 0 DRC, 0 antenna, 0 slew, capacitance and fanout violations; setup slack +687.2 ps (WC) and +958.7 ps (BC); hold slack +71.8 ps (WC) and +20.6 ps (BC); minimum and maximum delays on all 5,240 ports but the clock; no unconstrained endpoint. 21,439 um2 at 20.8% utilization (placed at 18%, because its 5,241 ports need a die perimeter of about 503 um), 35,538 cells, 6.6 mW (WC, default activity), 144 minutes and 16.8 GB | `make pnr PNR_BUILD=xmask_full`, `make pnr-report PNR_BUILD=xmask_full` |
| Routed netlist simulation (commit 69e0500, the routed row) | `smoke`, `keyon_short`, one bisection and one test-point test pass | `smoke`, `keyon_short`, `bisect_found` and `tp_phases` pass under the testbench of release 2.0, every scan-in bit and signature checked, 14 s to 53 s each | `make gate-sim` |
| Routed netlist from X (commit 69e0500, the routed row) | every output known and at its reset value after reset | pass in Icarus, every output known and zero for 32 cycles after reset, the power, 1687 and test-point outputs included, widths taken from the netlist's ports | `make gate-x` |
| Routed netlist of the release 2.0 RTL (commit ff671ca, the layout that misses hold by 2.9 ps) | the same runs as the two rows above | `smoke`, `keyon_short`, `bisect_found` and `tp_phases` pass (17 s to 72 s each), and every output is known and zero for 32 cycles after reset in Icarus | `make gate-sim`, `make gate-x` |
| Synthesized netlist of release 1.5 from X | every output known and at its reset value after reset | pass in Icarus, the 1687 client, test-point and power outputs included (netlist of `make synth` at commit cd90952) | `make gate-x` |
| Synthesized netlist simulation of release 1.5 (netlist of `make synth` at commit cd90952) | `smoke` and `keyon_short` pass | both pass under the testbench with the tile's scan-enable pipeline, every scan-in bit and signature checked | `make gate-sim` |

The reachable holes of an earlier CI run (commit fa87db3) are reached by
directed unit tests, which the CI run of commit ecaaf80 shows. The grant withdrawn while the
sequencer waits at a pattern boundary for a late prefetch, and granted again
while the prefetch is still late (`amb_seq.sv` lines 411 to 413 and 426 to
428), is reached by the `amb_seq` unit test, which withdraws the grant at
every cycle from three before to ten after the end of the capture ahead of a
late load. A command dropped in the cycle in which its predecessor
completes, so that nothing is in flight (the else branch of `amb_tdr.sv`
line 173 and of `amb_ijtag.sv` line 272), is reached by the `amb_tdr` and
`amb_ijtag` unit tests, which sweep the update across the done cycle of the
command before it. The check-count function of `amb_seq_check.sv` only
fills a localparam at elaboration and is excluded. Two holes are left.
`amb_hs4.sv` lines 64 and 65 need an acknowledge raised unasked in idle,
which only a PMU or tile that breaks the 4-phase protocol gives, and the
specification states no outcome for it. `amb_misr.sv` lines 289 and 290
need a golden read still waiting for the store when a session or replay
starts. No test reaches them, because the store grants that read within a
few slots and the next start comes much later, but this rests on the store
arbitration, so the lines are not excluded. What each proof leaves out is
listed in section 4 of `doc/formal.rst`.

The coverage and diagnosis sessions use L = 16, a single simultaneous
capture pulse, the X chains statically masked and, for k > 0, HOLD = 51
with stride 7. The coverage sessions run 64 intervals of 64 patterns with
16 seeds, and the diagnosis session 256 patterns in 8 intervals with the
dump enabled.

The full-size build has more than 40,000 cells, so its layout runs at
reduced sizes (the default build) or unit by unit from the same
`syn/config.mk` and `syn/constraints.sdc`. A hierarchical synthesis puts
every unit under 40,000 cells, the largest being `amb_xmask` with about
26,000, which has a row of its own (`xmask_full`).

## Known issues

| Issue | Reason |
|---|---|
| Layout of the release 2.0 RTL of `amb_top` misses hold at BC by 2.9 ps, and the routed row that meets the release rule is of commit 69e0500 | the layout of commit ff671ca (the release 2.0 `rtl/` and `syn/`) ended with hold slack -2.9 ps at BC on 5 flip-flop to store-macro endpoints. Hold is repaired to 25 ps above zero at CTS and global route (`HOLD_SLACK_MARGIN` in `syn/config.mk`), so detailed routing took at least 28 ps from these paths. A larger margin is the expected fix, as a flow setting with its reason, but a second layout (94 minutes) was not run, so the figure is unconfirmed. The layout of commit 69e0500 meets the rule. Its RTL differs from release 2.0 as follows: in `amb_seq`, an abort or the watchdog in the cycle of an early posting is ignored and a 17-flop register holds the load of the last tick for the error details; in `amb_tdr` and `amb_ijtag`, the TCK edge front end moved into `amb_tck_edge` (the new and old `amb_tdr` and `amb_ijtag` were proved equivalent by a SymbiYosys miter at the default build's parameters, a run that is not part of the project's targets); the ID registers read release 2.0; the rest is simulation-only assertion code. The routed netlist of commit ff671ca passes the same routed-netlist runs (`make gate-sim`, `make gate-x`) |
| Store macro nets of the full-size build unbuffered after synthesis | the address, write-enable and write-data nets drive 8 or 16 macro pins there and carry every max-slew and max-capacitance violation of the full-size netlist. In the routed default build they drive one or two pins and have no violation |
| Phase-shifter outputs repeat within a load at PRPG_W 24 | with 256 and 1,024 chains two outputs repeat each other 13 and 12 ticks apart (`make ps-separation`). Every other tested build shows no repeat within 4,096 ticks |
| Rules of the specification with no exact test | an audit of sections 11.2, 15, 10.1 and 19 found these checked loosely or not at all: a TDR or 1687 client bisect request meeting an `sm_start_i` or APB start while idle, an `sm_start_i` start meeting a bisect request while busy, a watchdog acting in the posting cycle of a session or the cycle after, and STALLS cleared by a clear while idle from a non-zero value. The testbench checkers decode an APB abort without looking at `PSTRB`, so the tests avoid a CTRL write without `PSTRB[0]` while a session runs. The seven `regs_*` tests were seen failing only through mistakes made while writing them, not through a planted wrong expectation |
| CI run time above the half hour | a whole `.ci/run` of release 2.0 (commit ecaaf80) on a clean clone with an empty HOME, on an otherwise idle 8-core machine, took 2,221 s (37 minutes) and ended with 803 passed, 0 failed and 8 known. Its steps took 2,065 s (test, 8,259 CPU s), 1,828 s (formal-ci), 1,195 s (mutants, 6,986 CPU s), 736 s (lint), 360 s (elab) and 152 s (coverage), side by side; within the test step the top-level suite took 1,829 s and the fault samples 1,834 s. Release 1.5 took 34 minutes on one such machine and about 17 on another, so the figure depends on the machine; the limit of 120 minutes is met. The mutants step runs at low priority beside the test step, so its time varies more: 1,195 s in this run and 2,223 s in a run of commit f6ff816, in which one unit row waited more than 420 s, the row limit then, and failed. The row limit is now 1,500 s |
