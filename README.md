# Amble-LBIST

Amble-LBIST is a logic BIST and scan-compression controller for one CPU
cluster or accelerator tile. It drives up to 1,024 scan chains of up to
4,096 cells from a programmable ring generator through a low-toggle shaper,
holds a rotating fraction of the chains during shift, captures in up to
eight at-speed groups and compacts the responses into an X-masked MISR whose
interval signatures are compared with goldens from an SRAM store. In
production it loads deterministic top-up patterns from the tester channels
or the store through the same ring, working as a continuous-flow
decompressor. The block is written in SystemVerilog for ASAP7 at 320 MHz. The Amble-LBIST
Interface Specification (`doc/interface.rst`) defines everything seen at the
ports and registers, and the design review table (`doc/design_review.rst`)
lists each review finding with the test that covers it.

## Block diagram

```
   APB4 ─────► amb_regs ◄───── amb_tdr ◄── TAP (TCK domain, synchronized)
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
   └──────────────────────────┘
```
## Features

The status of each feature is listed below.

| Feature | Status |
|---|---|
| BIST session: ring generator with programmable polynomial, seed store and reseeding | built, tested at the top level |
| Phase shifter with the specification's tap rule (rank and separation by construction) | built, tested |
| Low-toggle shaper, AND of k = 0 to 4 control outputs per group, plain mode | built, tested |
| Hold rotation with split first and last loads | built, tested |
| Capture groups: stuck-at and launch-on-capture, simultaneous or staggered | built, tested |
| Static and per-pattern X masks, MISR compactor, interval signatures, golden compare, dump | built, tested |
| Session sequencer: 4-phase handshakes, timeouts, watchdog, abort, grant pause, post-test reset | built, tested |
| APB4 registers with lock and shadow, TDR port, status, error log, interrupt, safety-manager outputs | built, tested |
| Store on `fakeram7_256x32` macros, two banks with fixed-priority arbitration | built, tested |
| Top-up sessions: continuous-flow decompressor from the pins or the store, top-up data taps, tick hold-back | built, tested |
| Channel outputs: top-up slices and interval signature unload through a two-signature queue | built, tested |

## Build and test

The test command is `make ci`. It runs the targets below and ends with the
line `N passed, M failed`. Tests listed in `dv/tests/known_issues.txt` are
run and reported as `KNOWN` without failing the run.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build of `syn/builds.txt` |
| `make elab` | Yosys (`read_slang`) on the default and largest builds, failing on latches, loops, undriven or multiply driven nets |
| `make test` | unit tests (`dv/unit`), the CUT self-test, the C reference model self-test, the galois checks, the top-level fast suite, the kyupy cross-check and sampled coverage run, and the sampled diagnosis run |
| `make mutants` | the one-line RTL mutants of `dv/mutants/mutants.tsv`, each against its unit test |

`make setup` installs the Python packages that the checks import (galois
0.4.12, kyupy 0.0.5 and numba 0.68.1, pinned). Outside CI, `make tb-long` runs the long
top-level tests, `make fault-coverage` the whole stuck-at fault list at
4,096 patterns and `make diag` every fault of the diagnosis table.
`make synth`, `make synth-timing` and `make pnr` run the OpenROAD flow on
ASAP7 for one row of `syn/builds.txt` (`PNR_BUILD`, default `default`, for
example `make synth PNR_BUILD=large`). `make ps-separation` prints the
measured phase-shifter separation of every tested build.

## Measured results

The figures below were measured on the default build (256 chains, 64-bit
ring and MISR, 8 groups) unless stated. Each names the make target and test
that measured it.

| Requirement | Target | Measured | Measured by |
|---|---|---|---|
| Key-on session, 4,096 patterns | signatures match, isolation released after reset ack | pass | `make test`, test `keyon_full` |
| Per-pattern overhead, BIST | at most 6 cycles | 2 cycles at every boundary, d = 1, 2, 4, 8 | `make test`, tests `keyon_short`, `keyon_full`, `overhead_worst` |
| Per-pattern overhead, top-up | WARMUP x d plus the BIST figure | WARMUP x d + 2 cycles at every boundary, d = 1, 2, 4, 8, from the pins and from the store with APB reading it, no tick held back | `make test`, test `topup_throughput` (default and wide builds) |
| Scan-input toggle probability, k = 1 to 4 | within 5% of 0.5 x 2^-k | 0.24988, 0.12494, 0.06249, 0.03117 | `make test`, test `toggle_k` |
| Scan-cell toggles, k = 1, 20% non-shift, 1,024 patterns | at most 60% of plain | 53.8% (held fraction 0.195, response toggle rate 0.480) | `make test`, test `toggle_hold` |
| Stuck-at coverage, k = 1 with 20% non-shift against plain, 4,096 patterns | within 1.0 point | whole list of 188,142 faults (stuck-at 0 and 1 on every stem and fanout branch): 98.88% against 98.79% (+0.09 points) | `make fault-coverage` |
| Stuck-at coverage at k = 2, 3 and 4, 20% non-shift, 4,096 patterns | reported | 98.83%, 98.73% and 98.81% over the whole list; the five modes take about 100 minutes on one core | `make fault-coverage` |
| Same, sampled in CI | within 1.0 point | 10,000 faults drawn on seed 1: 98.73% against 98.65% (+0.08 points) | `make test` (`make fault-coverage-ci`) |
| kyupy and SystemVerilog CUT models agree | equal responses over 64 patterns | 264,556 and 261,276 known scan-out bits agree (k = 1 and plain), X flags equal | `make test` (`make fault-coverage-ci`) |
| Diagnosis: dumped signatures against the C model | at least 98% of detected faults | 200 of 200 detected faults match (100%), failing interval and fail map as predicted, 8 of 8 undetected faults pass | `make diag` (gate-level CUT with the faulty net forced) |
| Same, sampled in CI | at least 98% | every tenth fault of the table and every undetected fault | `make test` (`make diag-ci`) |
| Top-up encoding, 80% care-bit fill | at least 95% of cubes | 97 to 100 of 100 cubes at each of 8 builds, among them the default build, PRPG_W 24 and 128, CHANNELS 1 and 16 at their channel limits, and CHAINS 8 and 1,024 | `make model-selftest` |
| Encoded cubes loaded through the RTL | every care bit correct | every solved cube loaded from the pins and from the store with all care bits correct at `scan_in_o` | `make test`, test `topup_cubes` (small, default and wide builds) |
| Abort to idle | at most 64 cycles | checked by a top-level assertion in every test; worst 23 cycles over the 26 aborts of the fast suite that meet the bound's preconditions (TDR aborts are not seen at the ports) | `make test`, checker `amb_abort_check` |
| 320 MHz on ASAP7, full-size build, before placement | no negative slack | worst setup slack +1,791 ps at the slow corner, every unit above +1,790 ps; 88,109 cells and 32 macros, 24,093 um2 | `make synth PNR_BUILD=large`, `make synth-timing PNR_BUILD=large` |
| 320 MHz on ASAP7, default build | no negative slack at the slow and fast corners | after global route: worst setup slack +1,280 ps at the slow corner, hold met at both corners; 28,173 cells and four macros after synthesis | `make pnr` (detailed routing not completed, see known issues) |

The coverage and diagnosis sessions use L = 16, a single simultaneous
capture pulse, the X chains statically masked and, for k > 0, HOLD = 51
with stride 7. The coverage sessions run 64 intervals of 64 patterns with
16 seeds, and the diagnosis session 256 patterns in 8 intervals with the
dump enabled.

The full-size build has more than 40,000 cells, so its layout runs at
reduced sizes (the default build) or unit by unit. A hierarchical synthesis
puts every unit under 40,000 cells, the largest being `amb_xmask` with
about 26,000.

## Known issues

| Issue | Reason |
|---|---|
| Phase-shifter outputs repeat within a load at PRPG_W 24 | with 256 and 1,024 chains two outputs repeat each other 13 and 12 ticks apart (`make ps-separation`). Every other tested build shows no repeat within 4,096 ticks |
| Top-up encoding below 95% on some builds outside the tested set | exploratory solver runs gave 89% at 64 chains, PRPG_W 128, C = 8, L = 16 and 93% at 1,024 chains, PRPG_W 32, C = 16, L = 64. Every build of the encoding test meets the target |
| Coverage and formal targets not built | no `make coverage` or `make formal` yet |
| Layout not signed off | `make pnr` on the default build completed global route; detailed routing was killed (signal 9) at 50% of its first iteration while other builds shared the machine, so routed timing, router DRC and the netlist simulation from X are not done. The full-size figures above are before placement and have no wire delay |
| Store macro nets unbuffered after synthesis | the address, write-enable and write-data nets of the store each drive 8 or 16 macro pins and carry every max-slew and max-capacitance violation of the full-size netlist. They are left to the layout flow's buffering |
| Mutant M11 survives | it changes the clear value of `left_q` on a stop, which is reloaded before it is read. An eqy run proved 178 of 179 partitions; the partition holding `pass_end` was not proved, and the two allowed waivers are used by M04 and M22 |
| Test `reset_short_pulse` fails | an `rst_ni` pulse that spans no rising edge is outside the reset contract of the specification. The flops clear, but the register file's assertion `locked_program_stable` compares with values sampled before the pulse |
