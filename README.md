# Amble-LBIST

Amble-LBIST is a logic BIST and scan-compression controller for one CPU
cluster or accelerator tile. It drives up to 1,024 scan chains of up to
4,096 cells from a programmable ring generator through a low-toggle shaper,
holds a rotating fraction of the chains during shift, captures in up to
eight at-speed groups and compacts the responses into an X-masked MISR whose
interval signatures are compared with goldens from an SRAM store. The block
is written in SystemVerilog for ASAP7 at 320 MHz. The Amble-LBIST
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
   │          SRAM macros)      ▼
   │  seeds ──────────────► amb_prpg ──► amb_shape ──────────► scan_in_o
   │                        (ring, phase shifter)
   │  masks ──────────────► amb_xmask ◄─ amb_hold ───────────► chain_shift_en_o
   │                        (drop vector,            amb_occ ─► scan_en_o
   │                         compactors)                       capture_en_o
   │  goldens, dumps ─────► amb_misr ──► amb_status ─────────► sm_*, irq_o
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
| Top-up sessions, continuous-flow decompressor, channel outputs, signature unload | not built (see known issues) |

## Build and test

The test command is `make ci`. It runs the targets below and ends with the
line `N passed, M failed`. Tests listed in `dv/tests/known_issues.txt` are
run and reported as `KNOWN` without failing the run.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build of `syn/builds.txt` |
| `make elab` | Yosys (`read_slang`) on the default build, failing on latches, loops, undriven or multiply driven nets |
| `make test` | unit tests (`dv/unit`), the CUT self-test, the C reference model self-test, the galois checks and the top-level fast suite |
| `make mutants` | the one-line RTL mutants of `dv/mutants/mutants.tsv`, each against its unit test |

`make setup` installs the Python packages that the checks import (galois
0.4.12 and kyupy 0.0.5, pinned). `make tb-long` runs the long top-level
tests. `make synth` and `make pnr` run the OpenROAD flow on ASAP7 for the
default build (`PNR_PARAMS` sets other parameters) outside CI.

## Measured results

The figures below were measured on the default build (256 chains, 64-bit
ring and MISR, 8 groups) unless stated. Each names the make target and test
that measured it.

| Requirement | Target | Measured | Measured by |
|---|---|---|---|
| Key-on session, 4,096 patterns | signatures match, isolation released after reset ack | pass | `make test`, test `keyon_full` |
| Per-pattern overhead | at most 6 cycles | 2 cycles at every boundary, d = 1, 2, 4, 8 | `make test`, tests `keyon_short`, `keyon_full`, `overhead_worst` |
| Scan-input toggle probability, k = 1 to 4 | within 5% of 0.5 x 2^-k | 0.24988, 0.12494, 0.06249, 0.03117 | `make test`, test `toggle_k` |
| Scan-cell toggles, k = 1, 20% non-shift, 1,024 patterns | at most 60% of plain | 53.8% (held fraction 0.195, response toggle rate 0.480) | `make test`, test `toggle_hold` |
| Stuck-at coverage against plain mode | within 1.0 point | not measured | |
| Diagnosis dumps against the C model | at least 98% | not measured | |
| Top-up encoding | at least 95% of cubes | not met in the model (see known issues) | `make model-selftest` |
| 320 MHz on ASAP7, default build | no negative slack at the slow and fast corners | after global route: worst setup slack +1,280 ps at the slow corner, hold met at both corners; 28,173 cells and four macros after synthesis | `make pnr` (detailed routing not completed, see known issues) |

## Known issues

| Issue | Reason |
|---|---|
| Top-up sessions, decompressor, channel outputs and signature unload are not built | `chan_in_req_o`, `chan_out_o`, `chan_out_valid_o` and `chan_sig_o` stay at their idle values, and a top-up session shifts zeros |
| Top-up encoding below target in the reference model | with injectors at `floor(ch*PRPG_W/CHANNELS)` the channels above the tap span merge into one bit per tick before reaching the phase shifter, so dense cubes fail. The injector positions must move inside the tap span |
| Phase-shifter separation is below `MAX_LEN` | the guaranteed separation `SEP` is 2 to 113 ticks depending on the build, so two chains can repeat each other within one load |
| Stuck-at coverage and diagnosis runs with kyupy not built | the CUT netlist script exists, the fault-simulation flow does not |
| Coverage and formal targets not built | no `make coverage` or `make formal` yet |
| Layout not signed off | `make pnr` on the default build completed global route; detailed routing was killed (signal 9) at 50% of its first iteration while other builds shared the machine, so routed timing, router DRC and the netlist simulation from X are not done |
| Mutants M11 and M31 survive | both change a reset or clear value that is reloaded before it is read, so they are equivalent by reasoning, but neither is proved with eqy and the two allowed waivers are used by M04 and M22 |
