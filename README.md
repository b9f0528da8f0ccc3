# Amble-LBIST

Amble-LBIST is a logic BIST and scan-compression controller for one CPU
cluster or accelerator tile. It drives up to 1,024 scan chains of up to
4,096 cells from a programmable ring generator through a low-toggle shaper,
holds a rotating fraction of the chains during shift, captures in up to
eight at-speed groups (stuck-at, launch-on-capture, or launch-on-shift
through the tile's pipelined scan enable) and compacts the responses into
an X-masked MISR whose interval signatures are compared with goldens from an SRAM store. In
production it loads deterministic top-up patterns from the tester channels
or the store through the same ring, working as a continuous-flow
decompressor. A BIST session can be split into phases that switch the
tile's control and observe test points, and the block can be reached from
an IEEE 1687 network as well as from APB and the 1149.1 TDR. The store and
the locked configuration carry parity, so an upset in a word that a session
trusts ends the session as a controller error. The block is written in
SystemVerilog for ASAP7 at 320 MHz.

The [Amble-LBIST Interface Specification](doc/interface.rst) defines
everything seen at the ports and registers. The design review table, in
[Amble-LBIST Design Review](doc/design_review.rst), lists each review
finding with the test that covers it.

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

This is release 2.1, which the ID register reports in its revision field
(`0x414D4221`). Release 1.2 added the test-point enables, release 1.3 the
1687 client, release 1.4 the session cost and activity outputs for a power
scheduler and release 1.5 on-chip bisection. In release 2.0 the handshake
requesters leave reset only after a pin sample of their acknowledge
(Amble-LBIST Design Review, section 8). Release 2.1 adds parity on the store
and on the locked configuration. Each 32-bit store lane carries an even and
an odd parity bit, and every word that the sequencer side reads is checked
where it is used. Port-side reads, the programming registers at every start
and the shadow for the whole session are checked as well. A parity error
ends the session or bisection run as an abort with ERR_STORE_PARITY or
ERR_CONFIG_PARITY and `sm_error_o`, and four one-shot CTRL bits inject an
error into each checker. The power-budget scheduler `amb_sched` is a
companion block with its own top, its own specification
([Amble-LBIST Power Scheduler Specification](doc/sched.rst)) and its own
register header (`sw/amb_sched_regs.h`).

The status of each feature is listed below.

| Feature | Status |
|---|---|
| BIST session with a programmable ring generator, seed store and reseeding | built, tested at the top level |
| Phase shifter with the specification's tap rule | built, tested |
| Low-toggle shaper (k = 0 to 4 per group) and plain mode | built, tested |
| Hold rotation with split first and last loads | built, tested, invariants proved on the unit |
| Stuck-at and launch-on-capture groups, simultaneous or staggered | built, tested, settle and abort rules proved on the unit |
| Launch-on-shift capture through the tile's scan-enable pipeline (`SE_PIPE` 0 to 4) | built, tested at the top level at every `SE_PIPE`, launch edge, settle and abort rules proved on the unit |
| Static and per-pattern X masks, MISR, interval signatures, golden compare and dump | built, tested, dropped-chain independence proved on the unit |
| Session sequencer with 4-phase handshakes, timeouts, watchdog, abort, grant pause and post-test reset | built, tested, abort bound and handshake rules proved on the unit |
| APB4 registers with lock and shadow, TDR port, status, error log, interrupt and safety-manager outputs | built, tested |
| Store on `fakeram7_256x34` macros, two banks with fixed-priority arbitration, two parity bits per lane generated on every write | built, tested, arbitration proved on the unit |
| Top-up sessions through a continuous-flow decompressor from the pins or the store | built, tested, buffer order proved on the unit |
| Channel outputs for top-up slices and signature unload through a two-signature queue | built, tested, queue order proved on the unit |
| Test-point enables per phase (`PHASES` 1 to 8, `TP_CTRL` and `TP_OBS` 1 to 64), configuration check 22 | built, tested at the top level at `PHASES` 1, 3, 4 and 8 and enable counts 1 to 64, switching rule proved on the unit |
| IEEE 1687 client with SIB, command and status registers, ICL (`rtl/amb_ijtag.icl`) and PDL (`rtl/amb_ijtag.pdl`) | built, tested in a network at the TCK limits with the PDL retargeted (`dv/ijtag/amb_retarget.tcl`), update and closed-segment rules proved on the unit |
| On-chip bisection to the first failing pattern from APB, the TDR or the 1687 client, checks 24 to 27 (specification section 19) | built, tested at the top level against the model, search proved on `amb_bisect`, 208-fault run (`make bisect`) |
| Parity of the store, the programming registers and the shadow, with injection from APB, the TDR and the 1687 client (specification section 20) | built, tested by the unit benches of every changed unit and at the top level by `inject_keyon`, `inject_shadow`, `inject_store_lanes`, `inject_reg`, `inject_reset`, `upset_timing`, `upset_smask`, `upset_smask_boundary`, `upset_buffers`, `upset_store_regions`, `upset_shadow_regs` and `store_reads_in_regions`, upset detection proved on `amb_mem` |
| Power-budget scheduler `amb_sched` for 2 to 32 tiles on the PMU's clock | built, tested against its model at `TILES` 2, 8 and 32 and with three instances (`make sched-int`), proofs at `TILES` 2 |
| Session cost and activity outputs for a shared power scheduler (`pwr_units_o`, `pwr_active_o`, `PWR_LIMIT` 1 to 255 in BUILD3), configuration check 23 | built, port rules checked in every top-level test and by assertions in `amb_power`, check 23 tested in `config_errors` and the `amb_seq` unit test |

## Measured results

The results are listed below, one line for each target, on the default
build (256 chains, 64-bit ring and MISR, 8 groups) unless stated. Their
conditions, the test of each figure and the figures of the CI samples are
given in [Amble-LBIST Measured Results](doc/results.rst).

| Target | Measured | Make target |
|---|---|---|
| Key-on session of 4,096 patterns passes | pass | `make test` |
| Per-pattern overhead of at most 6 cycles (BIST, launch-on-shift, replays) | 2 cycles at every boundary | `make test` |
| Capture windows at the scan cells independent of `SE_PIPE` | the same windows at `SE_PIPE` 0 to 4 | `make test` |
| No top-up tick held back after `scan_en_o` falls | never held back | `make test` |
| Per-pattern overhead of top-up, WARMUP x d plus the BIST figure | WARMUP x d + 2 cycles | `make test` |
| Scan-input toggle within 5% of 0.5 x 2^-k, k = 1 to 4 | 0.24988, 0.12488, 0.06241, 0.03116 | `make test` |
| Scan-cell toggles at k = 1 and 20% non-shift, at most 60% of plain | 53.7% | `make test` |
| Stuck-at coverage at k = 1 and 20% non-shift within 1.0 point of plain | 98.73% against 98.69% | `make fault-coverage` |
| Stuck-at coverage with phased test points (reported) | 98.91% against 98.73% without | `make fault-coverage` |
| Transition-fault coverage, plain (reported) | 95.62% launch-on-capture, 98.11% launch-on-shift | `make fault-transition` |
| kyupy and SystemVerilog CUT models agree over 64 patterns | every known scan-out bit agrees | `make test` |
| Diagnosis matches the C model for at least 98% of detected faults | 200 of 200 | `make diag` |
| Top-up encoding of at least 95% of cubes at 80% care-bit fill | every one of 587 rows, worst 97.0% | `make topup-sweep` |
| Encoded cubes loaded through the RTL | every care bit correct | `make test` |
| Abort to idle within 64 cycles | worst 24 cycles, proved on `amb_seq` | `make test`, `make formal-ci` |
| Parity error to idle within 64 cycles | worst 18 cycles over 252 parity endings (`upset_timing`) | `make test` |
| No store read outside the words of specification section 20.1 | held in `store_reads_in_regions` | `make test` |
| One or two adjacent upset bits of a store word flagged, a word written since never flagged | proved on `amb_mem` | `make formal-ci` |
| No handshake request after a reset before its acknowledge is sampled low | held for acknowledges high 0 to 420 cycles, proved on `amb_hs4` | `make test`, `make formal-ci` |
| Watchdog acting cycle `A + 1024*W + 2 + z` | exactly that cycle | `make test`, `make tb-long` |
| Meetings of bisection, starts and the watchdog give the stated outcome | every meeting matches the model | `make test` |
| Full error log holds eight entries, then sets the overflow flag | filled in a session and in a bisection run | `make test` |
| A `rst_ni` pulse inside one cycle clears the block | pass at seeds 55 to 57 | `make test` |
| Bisection finds the first failing pattern as the model does | 208 of 208 fault runs match | `make bisect` |
| Bisection run length and the largest table with the key-on watchdog | gap 96 cycles, 505 entries accepted | `make test` |
| Test-point enables and the invariants of the requirements hold | held in every top-level test | `make test` |
| 1687 client at the TCK limits | no bit lost or borrowed | `make test` |
| Zero and over-limit session costs refused | refused with check 23 | `make test` |
| Scheduler grants as its model predicts | every cycle matches at `TILES` 2, 8 and 32 | `make test`, `make sched-long` |
| Scheduler with three real instances | every session passes | `make sched-int` |
| Scheduler grant latency | `S + 1` scheduler cycles | `make test` |
| A tile's returning request never served by its earlier grant | held at `TILES` 2, 8 and 32, proved at `TILES` 2 | `make test`, `make formal-ci` |
| No path from `rst_ni` through an asynchronous clear to a store macro's enable, write-enable or address pin | none of 40 pins reached | `make synth-timing`, `make pnr-report` |
| Line and branch coverage of at least 90% in every RTL file | lowest 92.0% of lines and 92.9% of branches (`amb_regfile_tp`) | `make coverage` |
| Functional coverage, every bin hit or listed | 350 of 351 bins hit, one listed with its reason, 71 of 71 in the scheduler | `make coverage` |
| Formal proofs of the unit invariants | 50 of 50 in `make formal-ci` on the release 2.1 RTL, the five slowest last proved on release 2.0 | `make formal-ci`, `make formal` |
| Mutants killed or proved equivalent, at most two waived | 213 rows, 2 waived, every other row killed or proved equivalent when last run (rows M225 to M238 on their own, the rest in earlier whole runs, the CI sample of 71 rows in every CI run) | `make mutants`, `make mutants-proofs` |
| 320 MHz before placement, default build of release 2.1 | +1,400.3 ps setup slack | `make synth`, `make synth-timing` |
| 320 MHz before placement, full-size build of release 1.5 | +1,400.3 ps setup slack | `make synth PNR_BUILD=large` |
| Release rule of the layout, default build, release 2.1 RTL (commit e77144c) | met, hold slack +22.6 ps at BC with every output's hold checked, setup slack +33.6 ps at WC (the 1687 client input bound), client skew within its bound, no reset path to the store macros | `make pnr` |
| Release rule of the layout, `amb_sched` at `TILES` 32, release 2.1 RTL (commit 267afd3) | met, hold slack +21.0 ps at BC, setup slack +856.6 ps at WC | `make pnr PNR_BUILD=sched32` |
| Release rule of the layout, `amb_xmask` at full size | met, hold slack +20.6 ps at BC | `make pnr PNR_BUILD=xmask_full` |
| Routed netlists pass their tests and leave reset known from X | default build of release 2.1 (commit e77144c): `smoke`, `keyon_short`, `bisect_found` and `tp_phases` pass, every output known after reset. `amb_sched` at `TILES` 32 (commit 267afd3): the unit test of seed 1 passes, every output known after reset | `make gate-sim`, `make gate-x`, `make gate-sched-sim`, `make gate-sched-x` |
| Whole CI run within half an hour | met, 1,296 s (commit 5a7ee32), 2,739 s at commit d136786 on a shared machine | `make ci` |

The full-size build has more than 40,000 cells, so its layout is run at a
reduced size (the default build) or unit by unit, from the same
`syn/config.mk` and `syn/constraints.sdc`. The largest unit, `amb_xmask`,
has a row of its own (`xmask_full`).

## Build and test

`make setup` installs the pinned Python packages (galois 0.4.12, kyupy
0.0.5 and numba 0.68.1), and `.ci/run` installs them before it calls
`make ci`. The CI run ends with the line `N passed, M failed`. Each line of
`dv/tests/known_issues.txt` names one top-level run by test, build and seed,
with the failure it shows as a regular expression over its error messages.
That run prints as `KNOWN` and does not fail CI only when it ends with its
own FAIL line and every error it printed matches. Any other failure of the
run (another check, a build error, a crash, an assertion or a stop at the
CPU limit) prints `FAIL`. A step that exits non-zero without a FAIL line of
its own counts as failed.
From four cores up the CI steps run side by side, and job counts follow
`nproc`. Every C++ compile of a Verilator build is started by
`scripts/compile.sh`, which takes one of a few compile slots (one per 2 GB of
memory above 8 GB) and waits while less than 4 GB is free, so that the steps
side by side cannot run the machine out of memory. Simulations and proofs
stop at a limit of CPU time, with a wall-clock backstop of four times that
limit, so that a loaded machine stops no run, and a stopped run fails with
its reason. CI runs every third row of the mutant table (`scripts/mutants.py
run --sample`), and `make mutants` runs every row. The build folder of a
whole run grows to about 17 GB, so `.ci/run` stops at once with a FAIL line
when less than 20 GB is free.

The CI targets are listed below. Their times are those of a whole `.ci/run`
of commit 5a7ee32 on a clean clone with an empty HOME, on an otherwise idle
8-core machine, with the steps side by side.

| Command | What it checks | Time |
|---|---|---|
| `make ci` | the six steps below | 1,296 s |
| `make lint` | Verilator `-Wall` and slang on every build of `syn/builds.txt` | 141 s |
| `make elab` | Yosys on the default, largest and scheduler builds, failing on latches, loops and undriven or multiply driven nets | 105 s |
| `make formal-ci` | every proof but the five slowest | 514 s |
| `make test` | unit tests, the top-level fast suite and the model, fault, diagnosis, bisection and scheduler samples | 1,146 s |
| `scripts/mutants.py run --sample` | every third row of the mutant table (71 of 213) and the fast miter proofs of its proved rows | 1,037 s |
| `make coverage` | line, branch, toggle and functional coverage on the data of the test step | 142 s |

The runs below stay outside CI because of their length.

| Command | What it checks | Time |
|---|---|---|
| `make mutants` | every row of the mutant table and the fast miter proofs | 1,768 s in the CI run of commit 357ec79 |
| `make formal` | all 55 proofs, two at a time | 9 minutes for the 52 proofs of release 2.0 |
| `make formal-mutants` | that each proof with a row fails on a broken copy of its unit | not measured |
| `make mutants-proofs` | every equivalence proof of the mutant table | 23 minutes |
| `make tb-checker-mutants` | that the port checkers catch one-line testbench bugs | not measured |
| `make tb-long` | the long top-level tests | not measured as a whole |
| `make topup-sweep` | the whole top-up encoding sweep of 587 rows | 19.0 minutes |
| `make fault-coverage` | stuck-at coverage of the whole fault list | 42 minutes |
| `make fault-transition` | transition-fault coverage of the whole fault list | 33 minutes |
| `make diag` | every fault of the 208-fault diagnosis table | 499 s |
| `make bisect` | the 208 diagnosis faults bisected | 12.7 minutes |
| `make sched-long` | the scheduler testbench on long seeds | not measured |
| `make ps-separation` | phase-shifter separation of every tested build | not measured |
| `make synth`, `make synth-timing` | synthesis and port delays of one build (`PNR_BUILD`) | 167 s for the default build |
| `make pnr` | layout of one build against the release rule, ending with `make pnr-report` | 79 to 152 minutes and up to 22.5 GB for the default build |
| `make gate-sim`, `make gate-x` | four top-level tests and the start from X on the default build's netlist | 14 s to 72 s a test |
| `make gate-sched-sim`, `make gate-sched-x` | the scheduler's unit test and the start from X on the `sched32` netlist | 4 minutes and 11 s |

## Known issues

The known issues are listed below with their reasons.

| Issue | Reason |
|---|---|
| The run of `upset_smask` on the mixed build at seed 207 fails on a dumped signature | A static mask upset in the last load of interval 0 of a launch-on-shift session ends the session with ERR_STORE_PARITY as it should, but the dumped signature of interval 0 differs from the model's. Slices still in the observe pipeline are compacted with the upset mask, and the model assumes the stored one. The specification does not say what such a dump holds. |
| After an abort the sequencer does not wait for the MISR to be idle | Section 3.2 waits at step 6 until the last interval has been compared and dumped, and section 9.7 still compares and dumps the signatures in the observe pipeline after an abort. `amb_seq` goes from its abort state to step 6 at once, so such a compare could land after the result is posted. This was found by reading the RTL, and no test has shown it. |
| Store macro nets of the full-size build are unbuffered after synthesis | The address, write-enable and write-data nets drive 8 or 16 macro pins there and carry every max-slew and max-capacitance violation of the full-size netlist. In the routed default build they drive one or two pins and have no violation. |
| Phase-shifter outputs repeat within a load at PRPG_W 24 | With 256 and 1,024 chains two outputs repeat each other 13 and 12 ticks apart (`make ps-separation`), and every other tested build shows no repeat within 4,096 ticks. |
