.. ===========================================================================
.. results.rst : measured results of Amble-LBIST and their conditions
.. ===========================================================================

==============================
Amble-LBIST Measured Results
==============================

1 Conditions
============

The figures were measured on the default build (256 chains, 64-bit ring and
MISR, 8 groups) unless a row states another build. Each row names the make
target and the test that measured it. A figure that comes from a run outside
the make targets says so, with the reason. Where a commit is named, the
figure is that of the run at that commit.

The coverage and diagnosis sessions use L = 16, a single simultaneous
capture pulse, the X chains statically masked and, for k > 0, HOLD = 51 with
stride 7. The coverage sessions run 64 intervals of 64 patterns with 16
seeds, and the diagnosis session 256 patterns in 8 intervals with the dump
enabled.

2 Sessions
==========

2.1 Pattern timing and power
----------------------------

The results of session timing, shift power and top-up loading are listed
below.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Target
     - Measured
     - Measured by
   * - Key-on session, 4,096 patterns
     - signatures match, isolation released after reset ack
     - pass
     - ``make test``, test ``keyon_full``
   * - Per-pattern overhead, BIST
     - at most 6 cycles
     - 2 cycles at every boundary, d = 1, 2, 4, 8
     - ``make test``, tests ``keyon_short``, ``keyon_full``,
       ``overhead_worst``
   * - Per-pattern overhead, launch-on-shift (Amble-LBIST Interface
       Specification, section 4.3)
     - at most 6 cycles
     - 2 cycles at every boundary, d = 1, 2, 4, 8, with one, several and all
       groups, split loads, reseeds, masks and held chains, at ``SE_PIPE`` 1,
       2 and 4
     - ``make test``, tests ``los_groups``, ``los_hold``,
       ``keyon_los_short`` (mixed, default and wide builds)
   * - Stuck-at and launch-on-capture windows at the scan cells with the
       scan-enable pipeline
     - unchanged from ``SE_PIPE`` 0, overhead 2
     - the same windows and 2 cycles at every boundary at ``SE_PIPE`` 0 to 4
     - ``make test``, test ``se_pipe_modes`` (small, mixed, default, wide
       and ``chan3`` builds)
   * - Top-up with committed ticks
     - no tick held back after ``scan_en_o`` falls
     - never held back after the fall. From the pins and from the store
       under APB reads, one channel word per tick and no stall at
       ``SE_PIPE`` 1, 2 and 4, d = 1. Stalls counted when the pins are
       starved
     - ``make test``, tests ``los_topup``, ``los_topup_throughput``,
       ``topup_throughput``
   * - Per-pattern overhead, top-up
     - WARMUP x d plus the BIST figure
     - WARMUP x d + 2 cycles at every boundary, d = 1, 2, 4, 8, from the pins
       and from the store with APB reading it, no tick held back
     - ``make test``, test ``topup_throughput`` (default and wide builds)
   * - Scan-input toggle probability, k = 1 to 4
     - within 5% of 0.5 x 2^-k
     - 0.24988, 0.12488, 0.06241, 0.03116
     - ``make test``, tests ``toggle_k1`` to ``toggle_k4``
   * - Scan-cell toggles, k = 1, 20% non-shift, 1,024 patterns
     - at most 60% of plain
     - 53.7% (held fraction 0.195, response toggle rate 0.480)
     - ``make test``, test ``toggle_hold``
   * - Encoded cubes loaded through the RTL
     - every care bit correct
     - every solved cube loaded from the pins and from the store with all
       care bits correct at ``scan_in_o``
     - ``make test``, test ``topup_cubes`` (small, default, wide and
       ``chan3``, the last with 3 channels at 128 chains and ``SE_PIPE`` 3)

2.2 Control, errors and resets
------------------------------

The results of the session rules at the ports are listed below.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Target
     - Measured
     - Measured by
   * - Abort to idle
     - at most 64 cycles
     - checked by a top-level assertion in every test against the bound of
       specification section 3.6, 64 cycles plus the tile's reset
       acknowledge time beyond 16 cycles. Worst 24 cycles with the
       acknowledge within 16 cycles, and 35 cycles against a bound of 73
       with an acknowledge of 25 cycles (``meet_abort_tile``). APB and
       ``sm_abort_i`` aborts of sessions are measured, TDR and 1687 client
       aborts and aborts of bisection runs are not, because their request
       or idle cycle is not seen at the ports. Proved on ``amb_seq``, and
       an abort in each port-visible sequencer state checked by
       ``abort_states``
     - ``make test``, checker ``amb_abort_check``. ``make formal-ci``,
       proof ``amb_seq:abort_to_idle``
   * - Handshakes after a reset (Amble-LBIST Interface Specification,
       sections 3.3 and 14)
     - no request until its acknowledge has been sampled low after the reset
     - the grant and both acknowledges held high across ``rst_ni`` for 0 to
       420 cycles. No request rises early, the next session waits in HS_WAIT
       and passes with the model's signatures, and an APB access in the
       first cycle after the reset is served. The acknowledge sampled after
       reset is proved on ``amb_hs4`` with its synchronizer
     - ``make test``, test ``reset_acks_high`` and unit test ``amb_hs4``.
       ``make formal-ci``, proof ``amb_hs4:ack_sampled_after_reset``
   * - Full error log (Amble-LBIST Interface Specification, section 13)
     - eight entries, then the overflow flag
     - filled inside a session and inside a bisection run, every entry, the
       flag and the clear checked, and the error interrupt bit set again by
       an error past the eighth
     - ``make test``, tests ``err_log_full``, ``bisect_err_log_full``,
       ``err_log_overflow_irq``
   * - Watchdog acting cycle (Amble-LBIST Interface Specification,
       section 19.6)
     - ``A + 1024*W + 2 + z``, ``z`` the zero low bytes of ``W``
     - exactly that cycle, read from the fall of ``pwr_active_o`` and from
       the posting before isolation, at ``W`` = 255, 256 and 257 in
       sessions, 255 and 256 before isolation and 256 in a bisection run,
       the load number of ERR_WATCHDOG checked in each. Sessions at 0x200,
       0x300 and 0x10000 (``z`` = 2) also act in their cycles, each run
       once, 0x10000 in 32 minutes
     - ``make test``, test ``watchdog_wide_counts``. Its three lines in
       ``make tb-long``
   * - Requests that meet (Amble-LBIST Interface Specification, sections
       11.2 and 15)
     - the outcome that the specification gives for each meeting
     - every meeting matches the model: TDR and 1687 client bisect requests
       against an ``sm_start_i`` and an APB start while idle, 3 cycles
       before to 3 after the meeting cycle (28 meetings), an ``sm_start_i``
       start against bisect requests from each port while busy (offsets -2
       to +2), the watchdog acting one cycle before, in and after the
       posting cycle, STALLS cleared while idle from a non-zero value, a
       CTRL write without ``PSTRB[0]`` during a session, each injection bit
       set one cycle before, in and after the write or shadow load it acts
       on (section 3.2), a power grant seen at ``16*T`` cycles taken and one
       cycle later refused, at step 3 and in a pause, for a session and a
       bisection run (section 3.6), and aborts with a tile reset acknowledge
       of 1 to 24 cycles. Each test was seen failing against a wrong
       expectation planted in a copy, as were the ``regs_*`` tests
     - ``make test``, tests ``meet_bisect_idle``, ``meet_start_busy``,
       ``meet_watchdog_post``, ``meet_inject``, ``meet_grant_timeout``,
       ``meet_abort_tile``, ``regs_stalls_clear``,
       ``regs_ctrl_strobe_busy``
   * - ``rst_ni`` pulse inside one cycle
     - the block clears and no check fires
     - passes at seeds 55 to 57
     - ``make test``, test ``reset_short_pulse`` (seed 55 in the suite)
   * - Result outputs hold from the posting to the next accepted start or
       clear while idle (section 13.2)
     - no change in between
     - checked in every top-level test, and ``result_hold`` fails an
       interval in mid-session with ``sm_fail_interval_o`` held at 0 until
       the posting
     - ``make test``, test ``result_hold``
   * - Store and register writes at both edges of the lock (sections 10.1
       and 11)
     - a write performed in the first idle cycle is taken, one performed in
       the cycle after the start or bisect request acts is refused and
       takes no injection bit
     - APB, TDR and 1687 client writes swept around both edges of sessions
       and bisection runs on the default and small builds
     - ``make test``, test ``meet_store_lock``
   * - Store writes when ``rst_ni`` falls (section 14)
     - no timing path from ``rst_ni`` through an asynchronous clear to a
       store macro's enable, write-enable or address pin
     - none of 40 pins reached in the synthesized default build (all 40
       reached before the store macro inputs were registered)
     - ``make synth-timing``, ``make pnr-report``
   * - Invariants of the requirements
     - hold in every test
     - checked at the ports in every top-level test by
       ``amb_invariant_check``. Chains that are held, masked or outside a
       tick return random bits instead of the CUT response, and every
       signature still matches
     - ``make test``
   * - Test-point enables (Amble-LBIST Interface Specification,
       section 17.2)
     - change only at the first tick of a load, equal the masks of the
       pattern's phase, low outside test mode and after an abort
     - held in every top-level test, checked at the ports by
       ``amb_tp_check``, and every interval signature matched with the test
       points switching. An ``sm_abort_i`` abort requested in the last
       cycle in which it acts and in the first in which it is ignored
       (sections 3.6 and 19.6), at every divider on the small and mixed
       builds, after the split final unload of a session and after load E
       of a run's last replay, both of a replay that ends the run whatever
       its verdict and of replay 1 ending it by passing. In a session the
       enables tell the two cases apart. In a run ``test_mode_o`` falls in
       the second cycle after an ignored request, so there BISECT_STATUS
       and the error log do. The watchdog at that boundary, top-up sessions
       and a split load E are not tested there
     - ``make test``, tests ``tp_*``, ``bisect_tp_drain_abort`` and every
       session test
   * - 1687 client at the TCK limits (Amble-LBIST Interface Specification,
       section 18.3)
     - every bit of the network correct at the limits
     - no bit lost or borrowed at 2 high and 2 low ``clk_i`` cycles with a
       plain segment after the client and at 4 high and 2 low, the TCK phase
       swept over 1.25 ``clk_i`` periods, the neighbouring segments' bits
       checked. The 4 and 2 limit straight into a falling-edge TDO flop is
       run by the unit test only
     - ``make test``, test ``ijtag_timing`` and
       ``bash scripts/test.sh unit-amb_ijtag``
   * - Session cost check (Amble-LBIST Design Review, L9)
     - a zero and an over-limit cost refused
     - refused with check 23 on the small (``PWR_LIMIT`` 1), mixed (100) and
       default (255) builds, nothing raised at the ports, legal costs run
       passing sessions
     - ``make test``, test ``pwr_units_check``

2.3 Integrity of the store and configuration
---------------------------------------------

The results of the parity checks and of injection (Amble-LBIST Interface
Specification, section 20) are listed below. Every top-level test runs two
checkers of ``dv/tb/amb_parity_check.sv``. The ending checker requires the
enables low from ``F + 1``, the sequencer idle within 64 cycles of
``F - 1`` and a posted result with ``sm_error_o`` high and no pass. The
store-read monitor flags every sequencer-side read outside the words of
section 20.1. Each test checks the error entry and the bisection cause of
the endings that it causes.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Target
     - Measured
     - Measured by
   * - Parity error to idle (sections 20.3 and 3.6)
     - at most 64 cycles from ``F - 1``, with ERR_STORE_PARITY or
       ERR_CONFIG_PARITY, the result incomplete (fail when an interval
       failed before), ``sm_error_o`` high and cause 6 for a run
     - worst 18 cycles from ``F`` to idle over the 252 parity endings of
       ``upset_timing``. ``upset_timing`` pass
     - ``make test``, test ``upset_timing``, checker in every parity test
   * - Store reads of a session or run (section 20.1)
     - no read outside the listed words
     - sessions and a bisection run among words of bad parity.
       ``store_reads_in_regions`` pass, and the monitor runs in every
       test
     - ``make test``, test ``store_reads_in_regions``
   * - Store upsets at the point of use (section 20.2)
     - every reader's upset word ends the session with its detail, and
       nothing is reported in a later session
     - ``upset_buffers`` and ``upset_store_regions`` pass, and
       ``upset_smask`` at the mixed build and seed 207 fails only on the
       dumped signature of an interval whose last load meets the upset (a
       known issue keyed to that run and message). At the heaviest store
       traffic ``upset_smask_boundary`` spent no cycle in BOUNDARY, with
       STALLS 0 and every boundary at 2 cycles, on the mixed, wide and big
       builds (the big build in the long suite)
     - ``make test``, tests ``upset_smask``, ``upset_smask_boundary``,
       ``upset_buffers``, ``upset_store_regions``
   * - Port-side reads and store injection from APB, the TDR and the 1687
       client (sections 20.4 and 20.6)
     - a failing lane returned with PSLVERR or the error flag and logged,
       and a later session that reads it ended
     - each injection bit alone on each lane of both banks from every port.
       ``inject_store_lanes`` pass, a TDR or client read-back logged twice
       because it is performed again by the scan that shifts its result out
     - ``make test``, test ``inject_store_lanes``
   * - Injection and key-on (Amble-LBIST Design Review, I1)
     - a golden written with injection fails its read-back, and the key-on
       session after the rewrite starts and passes
     - ``inject_keyon`` pass
     - ``make test``, test ``inject_keyon``
   * - Register and shadow injection (section 20.6)
     - an injected register write fails check 28 at the next start and
       bisect request, and an injected shadow ends the session before
       ``pwr_req_o`` rises
     - ``inject_reg`` pass, with a write from each port. ``inject_shadow``
       pass
     - ``make test``, tests ``inject_reg``, ``inject_shadow``
   * - Injection bits across resets (section 20.6)
     - ``rst_ni`` clears every pending bit, the TAP and 1687 resets keep
       them
     - ``inject_reset`` pass
     - ``make test``, test ``inject_reset``
   * - Shadow latencies (section 20.5)
     - MODE, CAPTURE and DUMP_BASE with no register stage, every other
       register within two cycles
     - each timing field of MODE and CAPTURE upset at each cycle around a
       capture window with the invariant checkers on, and each shadowed
       register upset in a session. ``upset_timing`` and
       ``upset_shadow_regs`` pass
     - ``make test``, tests ``upset_timing``, ``upset_shadow_regs``
   * - Store parity check on ``amb_mem``
     - a read of a word with one upset bit or two adjacent upset bits
       always flagged, a word written since never flagged
     - proved (Amble-LBIST Formal Verification Notes, section 4.7)
     - ``make formal-ci``, proofs ``amb_mem:upset_flagged``,
       ``amb_mem:written_not_flagged``

3 Bisection
===========

The results of on-chip bisection are listed below. The expectation of the
faulty-CUT runs comes from kyupy's faulty-circuit responses through the C
model.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Target
     - Measured
     - Measured by
   * - Bisection after a failing session (Amble-LBIST Design Review, L7,
       Amble-LBIST Interface Specification, section 19)
     - first failing pattern, its signature and the replay count match the
       model. Safety-manager outputs, fail map, failing interval and dumps
       unchanged. A passing CUT gives not reproduced after one replay
     - every one matches in the 21 ``bisect_*`` lines of the fast suite
       (small, mixed and default builds) in the CI run of commit ecaaf80.
       Every scan-in bit of every replay checked, the results against the
       model, the safety outputs every cycle and every store word after the
       run
     - ``make test``, tests ``bisect_found``, ``bisect_ends`` and the other
       ``bisect_*`` tests
   * - Meetings of bisection (Amble-LBIST Interface Specification,
       sections 15, 19.5 and 19.6)
     - the stated outcome, compared by the scoreboard
     - bisect requests from two and three ports and with ``sm_start_i``
       swept across their meeting, aborts and the watchdog at the posting
       cycle and the cycle after, every timeout that ends a run, the
       watchdog inside a replay and in every cycle from four before the last
       tick of one replay to four after the ISOLATE cycle of the next, and
       the load number of ERR_WATCHDOG and ERR_GRANT_TIMEOUT predicted by
       the model in every test
     - ``make test``, tests ``bisect_start_meet``, ``bisect_abort_post``,
       ``bisect_timeouts``, ``bisect_watchdog_replay``,
       ``bisect_watchdog_gap``
   * - Bisection table and watchdog (Amble-LBIST Design Review, L8)
     - an oversized table refused, and the largest table that fits runs with
       the key-on watchdog
     - 505 entries at word 7 of the small build's store accepted, 506
       refused with check 26. The run at 505 entries takes 10 replays and
       272,585 cycles with the watchdog at the key-on session's 31 units
     - ``make test``, test ``bisect_table``
   * - Bisection run length (Amble-LBIST Interface Specification,
       section 19.7)
     - the gap between replays stated and the run length given by a formula
     - gap 96 cycles. Every timed run's length from the first tick to the
       last equals the formula (for example 745 cycles for 3 replays and
       5,947 for 4)
     - ``make test``, tests ``bisect_found``, ``bisect_ends``,
       ``bisect_modes``
   * - Per-pattern overhead inside a replay
     - at most 6 cycles
     - 2 cycles at every boundary of the sessions and replays of the
       bisection tests
     - ``make test``, checker ``amb_tb_checkers`` in the ``bisect_*`` tests
   * - Bisection on a faulty CUT
     - every run of a failing session matches the model
     - 208 diagnosis-table faults injected into the gate-level CUT, the
       netlist driving the observe cells. 200 failing sessions give cause
       found with the model's first failing pattern, signature and replay
       count (95 runs of four replays, 105 of five), and the 8 passing
       sessions give not reproduced after one replay. 208 of 208 runs
       match, 0 misses (commit 0f276c3, 432 s on two jobs)
     - ``make bisect``
   * - Same, sampled in CI
     - every run matches
     - the first 6 faults of the table, 6 of 6 match
     - ``make test`` (``make bisect-ci``)

4 Fault coverage and diagnosis
==============================

The fault coverage, diagnosis and top-up encoding results are listed below.
The whole stuck-at list holds 189,226 faults (stuck-at 0 and 1 on every stem
and fanout branch, the test-point gates and enables included, all enables
low).

.. list-table::
   :header-rows: 1

   * - Requirement
     - Target
     - Measured
     - Measured by
   * - Stuck-at coverage, k = 1 with 20% non-shift against plain, 4,096
       patterns
     - within 1.0 point
     - whole list: 98.73% against 98.69% (+0.04 points)
     - ``make fault-coverage``
   * - Stuck-at coverage at k = 2, 3 and 4, 20% non-shift, 4,096 patterns
     - reported
     - 98.69%, 98.60% and 98.66% over the whole list
     - ``make fault-coverage``
   * - Stuck-at coverage with phased test points, k = 1, 20% non-shift,
       4,096 patterns
     - reported
     - 98.91% with the phase table of the Amble-LBIST Fault Flow, section
       4.4 (phases from patterns 0, 2,048, 2,731 and 3,414, observe points
       on throughout, half of the control points in each middle phase)
       against 98.73% without, 2,055 faults left undetected against 2,396
     - ``make fault-coverage``
   * - Same, sampled in CI
     - within 1.0 point
     - 10,000 faults drawn on seed 1: 98.75% against 98.63% (+0.12 points)
     - ``make test`` (``make fault-coverage-ci``)
   * - kyupy and SystemVerilog CUT models agree
     - equal responses over 64 patterns
     - 264,540 and 261,260 known scan-out bits agree (k = 1 and plain), and
       the session with phased test points agrees too, X flags equal
     - ``make test`` (``make fault-coverage-ci``)
   * - Transition-fault coverage, 4,096 patterns, whole list of 188,142
       faults of the CUT netlist before the test points were added
       (Amble-LBIST Design Review, L6)
     - reported
     - launch-on-capture 95.62% (plain), 95.39% (k = 1, 0% non-shift) and
       95.49% (k = 1, 20% non-shift). Launch-on-shift 98.11%, 97.78% and
       97.88%. 33 minutes on two cores. Not measured again on the netlist
       with test points
     - ``make fault-transition``
   * - Same, sampled in CI
     - reported
     - sample of 2,000 faults drawn on seed 1. Launch-on-capture 95.35%
       (plain), 94.85% (k = 1, 0% non-shift) and 95.15% (k = 1, 20%
       non-shift). Launch-on-shift 98.35%, 97.85% and 98.00%
     - ``make test`` (``make fault-transition-ci``)
   * - Diagnosis, dumped signatures against the C model
     - at least 98% of detected faults
     - whole table of 208 faults on the gate-level CUT with test points, the
       netlist driving the observe cells. 200 of 200 detected faults match
       (100%), failing interval and fail map as predicted, 8 of 8 undetected
       faults pass, 0 misses (commit 0f276c3, two jobs, 499 s with the
       build)
     - ``make diag`` (gate-level CUT with the faulty net forced)
   * - Same, sampled in CI
     - at least 98%
     - every tenth fault of the table and every undetected fault
     - ``make test`` (``make diag-ci``)
   * - Top-up encoding, 80% care-bit fill, across the parameter range
     - at least 95% of cubes
     - every one of 587 rows passes (CHAINS 8 to 1,024, PRPG_W 24 to 128,
       every C from 1 to 16 within the channel limit, L 16 to 4,096,
       separations 0 and 1 included). Worst row 97.0% (8 chains, PRPG_W
       128, 16 channels, C = 1, L = 4,096). 19 minutes with 3 jobs
     - ``make topup-sweep``
   * - Same, sampled in CI
     - at least 95%
     - 21 rows, among them the formerly failing builds, worst 97.0%
     - ``make test`` (``make topup-sweep-ci``)

5 Power scheduler
=================

The results of ``amb_sched`` against the Amble-LBIST Power Scheduler
Specification are listed below.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Target
     - Measured
     - Measured by
   * - Scheduler against its reference model
     - every grant and withdrawal as the model predicts, and the charged sum
       within the limit except within the stated bound after a drop
     - every cycle matches at ``TILES`` 2, 8 and 32 (seeds 1 and 2 of 40,000
       cycles each in CI, seeds 1 to 10 once), with random costs, sessions,
       pauses, budget and cap changes, APB errors and wait states and resets
       of the scheduler and of tiles. The directed cases of Amble-LBIST
       Design Review L1, L3 and L10, the age bypass at AGE - 1, AGE and
       AGE + 1 and the cap lowered in mid-traffic
     - ``make test`` (suite ``unit-amb_sched``), ``make sched-long``
   * - Scheduler with real instances (Amble-LBIST Design Review, L1)
     - every session passes, and the charged sum within the limit except
       within the stated bound after a drop
     - three small-build instances with clocks of 3,125, 2,903 and 3,571 ps
       under a scheduler at 4,013 ps. Every session passes with matching
       signatures and dumps, the L1 case and a drop inside a split final
       unload directed, the charged sum asserted in every scheduler cycle
     - ``make test`` (``make sched-int``)
   * - Scheduler grant latency (Amble-LBIST Power Scheduler Specification,
       section 4.1)
     - stated and measured
     - ``S + 1`` scheduler cycles from the edge that first samples the
       request (3 at two synchronizer stages), checked cycle by cycle
       against the model
     - ``make test`` (suite ``unit-amb_sched``)
   * - A request raised again right after its grant falls (Amble-LBIST
       Design Review, W4)
     - taken anew with its own cost, never served by the earlier grant
     - the directed case ``case_ask_again`` at ``TILES`` 2, 8 and 32 and
       random bursts of quick requests pass, with pin checks of stale
       grants, of the limit at every rising grant and of the drop bound
       ``S``. Proof ``no_stale_grant`` at ``TILES`` 2
     - ``make test`` (suite ``unit-amb_sched``), ``make formal-ci``

6 Coverage, proofs and mutants
==============================

6.1 Results
-----------

The coverage, proof and mutant results are listed below. The coverage
figures are those of the CI run of commit 5347b17.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Target
     - Measured
     - Measured by
   * - Code coverage of the RTL
     - at least 90% of lines and of branches in every file
     - every file at or above 92.0% of lines and 92.9% of branches, all
       files 2,922 of 2,943 lines (99.3%) and 3,182 of 3,205 branches
       (99.3%). Lowest ``amb_regfile_tp`` (92.0% and 92.9%), whose missed
       lines are the bodies of two functions evaluated only for constants,
       then ``amb_hs4`` (100% of lines and 94.6% of branches, section 6.2)
       and ``amb_regfile`` (96.6% and 96.9%), every other file 100% of lines
       and branches. 148 of the 149 ``AMB_COVER`` points hit, and
       ``replay_golden_late`` listed as unreachable with its reason.
       ``hs4_stale_ack`` is hit by ``meet_grant_timeout``, whose grant is
       driven at chosen cycles rather than by the 4-phase PMU model. Port
       toggles of ``amb_top``: 2,155 of 2,170 transitions (the upper bits of
       ``sm_fail_interval_o`` stay low in the default build's tests). The
       scheduler's files, from its own testbench: ``amb_sched_core`` 100% of
       lines and 99.4% of branches, ``amb_sched_regs`` 99.1% and 99.2%, the
       others 100%, 11 of 11 cover points, every port toggle
     - ``make coverage``
   * - Functional coverage at the top level
     - every bin hit or listed
     - 350 of 351 bins hit, and ``cg_parity_upset.cp_point.boundary``
       listed, because the sequencer never enters BOUNDARY in range
       (specification section 10): session kind x divider, k x hold ratio x capture
       mode, abort in every port-visible sequencer state, every
       configuration check, every timeout and the watchdog, the
       requirements' corner cases, phase boundaries on a reseed, an interval
       end and a masked pattern, every phase, the test-point range ends, SIB
       state x scan operation, each reset x client state, the three-way
       register meeting, the meetings of bisection (``cg_bisect_meet``)
       and the parity endings and upset points
     - ``make coverage`` (``dv/scripts/fcov.py``)
   * - Functional coverage of the scheduler
     - every bin hit or listed
     - 68 of 68 bins hit: tile state x limit change, withdrawals, the age
       bypass, each reset, a scheduler reset with a grant withdrawn
       (directed)
     - ``make coverage`` (``make sched-coverage``)
   * - Formal proofs
     - complete proofs of the unit invariants
     - 54 proofs at small builds, listed in the Amble-LBIST Formal
       Verification Notes, section 1. Among them are the handshake
       acknowledge sampled after reset on ``amb_hs4`` with its synchronizer,
       the bisection search on ``amb_bisect`` (replay limit, result inside
       interval ``k``, the found prefix failed and the one below it passed,
       bounds narrowing with every replay) and four complete proofs on
       ``amb_sched`` at ``TILES`` 2 (grants within the limit, no lost grant,
       no grant to an unsynchronized or over-limit request, one grant per
       cycle), each also shown to fail on a broken copy. Two scheduler
       proofs are bounded by BMC to 30 cycles, not complete: the charged sum
       after a drop and the progress of the oldest fitting request.
       ``make formal-ci`` runs 49 of them, and all 49 passed on the release
       2.1 RTL in the CI run of commit 357ec79, and the four slowest of earlier
       releases and the bounded charged-sum proof run in ``make formal``.
       ``make formal`` at commit 07d9ae5, whose RTL is that of release 2.0,
       proved all 52 proofs of that release. The two store parity proofs of
       release 2.1 on ``amb_mem`` were run alone and proved, about 5 s each,
       and each fails on its broken copy
     - ``make formal``, ``make formal-ci``, ``make formal-mutants``
   * - Mutants
     - every one killed or proved equivalent, at most two waived
     - 213 rows, two waived (M179 and M201). CI runs every third row in
       table order (71 of 213), and ``make mutants`` runs every row. The
       14 rows M225 to M238, drawn over the lines that the release 2.1
       mends added to ``amb_mem``, ``amb_regs``, ``amb_sched_core`` and
       ``amb_status`` since commit cdbe254, were run on their own with
       ``scripts/mutants.py run`` on the RTL of commit f9139fd. Twelve were
       killed by their unit benches, and M227 and M228 were proved
       equivalent by the new ``amb_mem`` miter in about 20 s each. The
       rows of ``amb_mem`` and ``amb_regs`` that were re-pointed to their
       moved lines (M10, M46, M66, M190 and M203) were run in the same way
       and killed. These 14 new rows have not yet run in a CI run or in
       ``make mutants``. In the
       CI run of commit ac416ce the 67 rows of the sample of 199 were
       killed or proved by the fast miters, with six proofs left to
       ``make mutants-proofs``. The
       rows of the files changed since commit 357ec79 (``amb_prpg``,
       ``amb_misr``, ``amb_xmask`` and ``amb_top``) were each run alone
       after their change and killed or proved. In the CI run of commit
       357ec79, 186 rows were killed or proved by the fast miters, ten
       proofs were left to ``make mutants-proofs`` and M212 failed because
       its line had moved. Re-pointed, M212 is killed in a run of its own.
       Of the 29 rows drawn over the parity lines of release 2.1, M192,
       M193, M195, M205 and M214 are reset values proved equivalent by
       their miters, each proof run alone, and M210 and M211 did not build
       and were dropped. M129 moved to
       ``dv/mutants/dropped.tsv`` when its line of ``amb_ijtag`` moved into
       ``amb_tck_edge``. In the CI run of commit ecaaf80 every row ran: 162
       killed or proved by the fast miters, seven proofs left to
       ``make mutants-proofs`` (M04, M11, M113, M117, M167 to M169) and M179
       waived. ``make mutants-proofs`` at commit 07d9ae5, whose RTL is that
       of the release, proved all 16 equivalences of the table, M04, M11,
       M113 and M117 among them
     - ``make mutants``, ``make mutants-proofs``

6.2 Coverage holes
------------------

The reachable holes of an earlier CI run (commit fa87db3) are reached by
directed unit tests, which the CI run of commit ecaaf80 shows. The grant
withdrawn while the sequencer waits at a pattern boundary for a late
prefetch, and granted again while the prefetch is still late
(``amb_seq.sv`` lines 411 to 413 and 426 to 428), is reached by the
``amb_seq`` unit test, which withdraws the grant at every cycle from three
before to ten after the end of the capture ahead of a late load. A command
dropped in the cycle in which its predecessor completes, so that nothing is
in flight (the else branch of ``amb_tdr.sv`` line 173 and of
``amb_ijtag.sv`` line 272), is reached by the ``amb_tdr`` and ``amb_ijtag``
unit tests, which sweep the update across the done cycle of the command
before it. The check-count function of ``amb_seq_check.sv`` only fills a
localparam at elaboration and is excluded.

Two holes are left. ``amb_hs4.sv`` lines 64 and 65 need an acknowledge
raised unasked in idle, which only a PMU or tile that breaks the 4-phase
protocol gives, and the specification states no outcome for it.
``amb_misr.sv`` lines 289 and 290 need a golden read still waiting for the
store when a session or replay starts. No test reaches them, because the
store grants that read within a few slots and the next start comes much
later. This rests on the store arbitration, so the lines are not excluded.
What each proof leaves out is listed in the Amble-LBIST Formal Verification
Notes, section 4.

6.3 Mutant table
----------------

The mutant table holds 213 one-line RTL faults, drawn with shuf by
``scripts/mutants.py draw`` from a fixed operator list, first over every RTL
file but the generated polynomial table and the assertion macros, and then
over the lines that each later feature added or changed. Rows that do not
build or whose line is gone move to ``dv/mutants/dropped.tsv``. Mutants that
no test can kill are proved equivalent by SymbiYosys miters
(``dv/mutants/miter_*.sby``). The miters of ``amb_hold``, ``amb_tp`` and
``amb_misr`` assume the load order of the sequencer. That assumption is
proved on ``amb_seq`` for the ``amb_tp`` miter
(``amb_seq:no_shift_before_load``) and not for the others. In the
``amb_mem`` miter each macro keeps only one watched row, which is free and
the same in both copies, and returns free data for every other read. That
miter compares the handshakes in every cycle, the APB error in every cycle
but the answer to a read of another row, and read data only where the store
answers with the watched word, since no reader takes read data in any other
cycle. The lines that the release 2.1 mends changed in ``amb_seq_loop``
are a simulation check and a cover point, which the draw leaves out, so no
row was drawn there. Two rows are
waived. M201 is the initial value of a function variable in
``amb_regfile_tp`` whose every bit the loop that follows assigns. M179 is a reset value in ``amb_seq_loop`` that every session and
replay start overwrites before it is read, and its miter proof was stopped
undecided.

7 Synthesis and layout
======================

7.1 Reduced sizes
-----------------

The full-size build has more than 40,000 cells, so its layout runs at
reduced sizes (the default build) or unit by unit from the same
``syn/config.mk`` and ``syn/constraints.sdc``. A hierarchical synthesis puts
every unit under 40,000 cells, the largest being ``amb_xmask`` with about
26,000, which has a row of its own (``xmask_full``). These cell counts are
not from a make target, because ``make synth`` synthesizes one row of
``syn/builds.txt`` with the flow's flat synthesis and the hierarchical run
was made outside it.

7.2 Synthesis
-------------

The results of synthesis and timing before placement are listed below, at
the slow corner.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Target
     - Measured
     - Measured by
   * - 320 MHz on ASAP7, default build of release 2.1, before placement
     - no negative slack, a minimum and a maximum delay on every port
     - worst setup slack +1,400.3 ps, at ``pwr_units_o`` against its
       half-period output delay. Inside the units ``u_seq`` +1,577.2 ps,
       ``u_xmask`` +1,655.0 ps, ``u_prpg`` +1,797.9 ps, ``u_misr``
       +1,884.4 ps. 56,720 cells and four ``fakeram7_256x34`` macros. 974
       of 974 ports with a minimum and a maximum delay (RTL of commit
       5347b17)
     - ``make synth``, ``make synth-timing``
   * - 320 MHz on ASAP7, default build of release 2.0, before placement
     - no negative slack, a minimum and a maximum delay on every port
     - worst setup slack +1,409.1 ps, at ``pwr_active_o`` against its
       half-period output delay. Inside the units ``u_regs`` +1,639.5 ps,
       ``u_seq`` +1,617.5 ps, ``u_bisect`` +1,725.8 ps, ``u_power``
       +2,207.1 ps, ``u_tp`` +2,041.3 ps, ``u_ijtag`` +2,097.5 ps, ``u_tdr``
       +2,591.5 ps. 50,350 cells and four macros. 974 of 974 ports with a
       minimum and a maximum delay (RTL of commit 2dc4bd6, which is that of
       the release)
     - ``make synth``, ``make synth-timing``
   * - 320 MHz on ASAP7, default build of release 1.5, before placement
     - no negative slack
     - worst setup slack +1,409.1 ps, at ``pwr_active_o`` and
       ``pwr_units_o`` against their half-period output delay. Inside the
       units ``u_regs`` +1,698.7 ps, ``u_seq`` +1,748.2 ps, ``u_bisect``
       +1,732.2 ps, ``u_power`` +2,238.1 ps, ``u_tp`` +2,075.0 ps,
       ``u_ijtag`` +2,097.5 ps. 50,450 cells, 7,302 flip-flops and four
       macros (RTL of commit cd90952)
     - ``make synth``, ``make synth-timing``
   * - 320 MHz on ASAP7, full-size build of release 1.5, before placement
     - no negative slack
     - worst setup slack +1,400.3 ps, at ``pwr_active_o`` against its
       half-period output delay. Inside the units ``u_regs`` +1,632.5 ps,
       ``u_seq`` +1,684.0 ps, ``u_bisect`` +1,735.6 ps, ``u_power``
       +2,238.1 ps, ``u_tp`` +2,099.2 ps, ``u_ijtag`` +2,097.5 ps. 106,853
       cells, 15,486 flip-flops and 32 macros (RTL of commit cd90952)
     - ``make synth PNR_BUILD=large``,
       ``make synth-timing PNR_BUILD=large``
   * - 320 MHz on ASAP7, ``amb_sched`` before placement
     - no negative slack
     - ``TILES`` 8: +1,902.7 ps, 4,829 cells, 191 of 191 ports with a
       minimum and a maximum delay (release 2.0 RTL). ``TILES`` 32 at commit
       267afd3: +1,787.8 ps, 23,482 cells, 455 of 455 ports with a minimum
       and a maximum delay
     - ``make synth PNR_BUILD=sched8`` and ``sched32``,
       ``make synth-timing``

7.3 Layout
----------

The default build of the release 2.1 RTL was laid out at commit e77144c.
Later commits change only assertions of ``amb_seq_loop``, which synthesis
leaves out, and comments and report printing of ``syn/``.

The routed results are listed below. The release rule is every net routed,
no DRC or antenna violation, no max slew, capacitance or fanout violation,
no negative setup or hold slack at WC and BC, and minimum and maximum delays
on every port.

.. list-table::
   :header-rows: 1

   * - Build
     - Target
     - Measured
     - Measured by
   * - Default build, routed from the release 2.1 RTL (commit e77144c)
     - the release rule, with port delays counted from a reference flop of
       the block's clock tree, a minimum output delay of -30 ps and the
       1687 client inputs bounded to their first synchronizer flops
     - every net routed, 0 DRC, 0 antenna, 0 slew, capacitance and fanout
       violations. Setup slack +33.6 ps (WC) and +58.0 ps (BC), both at the
       80 ps bound of a 1687 client input path. Hold slack +73.6 ps (WC) and
       +22.6 ps (BC), every output's hold checked. 974 ports with minimum
       and maximum delays, 10 unconstrained endpoints, all behind the false
       paths of the acknowledges and TDR inputs. Clock insertion delay 307.7
       to 334.9 ps (WC) and 183.9 to 197.3 ps (BC), the reference flop
       within 3 ps of the median. Client paths 19.5 to 20.0 ps (WC) and
       10.1 to 10.3 ps (BC), skew within 8 ps and 20 ps (printed as 0.0,
       because this run's report clipped a negative skew at zero). No path
       from ``rst_ni`` through an asynchronous clear to any of the 40
       store macro enable, write-enable and address pins. 23,003.8 um2 at
       44.5% utilization, 73,294 cells and 4 macros, 11.0 mW (WC, default
       activity). 123 minutes of flow steps and 22.5 GB at the peak step
       (detailed routing at eight threads, with other builds held back)
     - ``make pnr``, ``make pnr-report``
   * - Default build, routed from the release 2.0 RTL (commit c0e1eec,
       with hold repaired to 35 ps above zero at CTS and global route)
     - the release rule
     - every net routed, 0 DRC, 0 antenna, 0 slew, capacitance and fanout
       violations. Setup slack +1,007.3 ps (WC) and +1,228.4 ps (BC), hold
       slack +75.0 ps (WC) and +2.5 ps (BC), the worst hold path from
       ``u_misr.gold_req_o[144]`` to a store macro. 974 ports with minimum
       and maximum delays. 10 unconstrained endpoints, all behind the false
       paths that ``syn/constraints.sdc`` names. 20,102.5 um2 at 43.9%
       utilization, 62,592 cells (4,198 hold buffers from CTS) and 4
       macros, 9.45 mW (WC, default activity). 78.6 minutes of flow steps
       and 18.4 GB at the peak step (detailed routing at four threads)
     - ``make pnr``, ``make pnr-report``
   * - ``amb_sched`` at ``TILES`` 32, routed (commit 267afd3, the release
       2.1 scheduler RTL)
     - the release rule
     - every net routed, 0 DRC, 0 antenna, 0 slew, capacitance and fanout
       violations. Setup slack +856.6 ps (WC) and +1,693.6 ps (BC), hold
       slack +67.5 ps (WC) and +21.0 ps (BC). 455 ports with minimum and
       maximum delays. Clock insertion delay 183.4 to 201.4 ps (WC) and
       108.4 to 123.9 ps (BC), the reference flop within 3 ps of the
       median. 320 unconstrained endpoints, the first synchronizer stages
       of the tile requests, costs and active levels behind the false path
       that ``syn/sched_constraints.sdc`` gives with its reason. 8,848.8 um2
       at 47.1% utilization, 32,609 cells, 4.97 mW (WC, default activity),
       32.8 minutes of flow steps and 11.3 GB at the peak step, beside
       other builds at two jobs
     - ``make pnr PNR_BUILD=sched32``,
       ``make pnr-report PNR_BUILD=sched32``
   * - ``amb_xmask`` alone at full size (1,024 chains, MISR_W 128, 16
       channels), routed (commit 0bbdbc4, whose ``amb_xmask`` RTL is that
       of this release)
     - the release rule
     - every net routed, 0 DRC, 0 antenna, 0 slew, capacitance and fanout
       violations. Setup slack +687.2 ps (WC) and +958.7 ps (BC), hold
       slack +71.8 ps (WC) and +20.6 ps (BC). Minimum and maximum delays on
       all 5,240 ports but the clock, no unconstrained endpoint. 21,439 um2
       at 20.8% utilization (placed at 18%, because its 5,241 ports need a
       die perimeter of about 503 um), 35,538 cells, 6.6 mW (WC, default
       activity), 144 minutes and 16.8 GB
     - ``make pnr PNR_BUILD=xmask_full``,
       ``make pnr-report PNR_BUILD=xmask_full``

Two earlier layouts of the default build missed or nearly missed hold at BC
at the store macro inputs. With hold repaired to 25 ps above zero at CTS and
global route (commit ff671ca), detailed routing took up to 28 ps of hold
slack from five flip-flop to store-macro paths, which ended at -2.9 ps. A
margin of 50 ps stopped CTS, because it needed more hold buffers than the
resizer's limit of 20% of the instances. The margin of 35 ps in
``syn/config.mk`` meets the rule. Its first detailed routing at eight
threads was ended by the kernel's out-of-memory killer at 15 GB beside other
builds and was run again at four threads from the global route.

7.4 Netlist simulation
----------------------

The results of the gate-level runs are listed below. Every run from X is in
Icarus.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Target
     - Measured
     - Measured by
   * - Routed default build of the release 2.1 RTL (commit e77144c)
     - ``smoke``, ``keyon_short``, one bisection and one test-point test
       pass
     - ``smoke`` (22 s), ``keyon_short`` (78 s), ``bisect_found`` (76 s)
       and ``tp_phases`` (29 s) pass, every scan-in bit and signature
       checked
     - ``make gate-sim``
   * - Routed default build of the release 2.1 RTL from X
     - every output known and at its reset value after reset
     - pass, every output known and zero for 32 cycles after reset
     - ``make gate-x``
   * - Routed default build of the release 2.0 RTL (commit c0e1eec)
     - ``smoke``, ``keyon_short``, one bisection and one test-point test
       pass
     - ``smoke``, ``keyon_short``, ``bisect_found`` and ``tp_phases`` pass
       under the testbench of release 2.0, every scan-in bit and signature
       checked, 12 s to 36 s each
     - ``make gate-sim``
   * - Routed default build from X (commit c0e1eec)
     - every output known and at its reset value after reset
     - pass, every output known and zero for 32 cycles after reset, the
       power, 1687 and test-point outputs included, widths taken from the
       netlist's ports
     - ``make gate-x``
   * - Routed ``amb_sched`` at ``TILES`` 32 (commit 267afd3)
     - one unit test passes, and every output is known after reset from X
     - the unit testbench's seed 1 passes (its directed cases, the
       returning-request cases included, and 5,000 random cycles), every
       grant and withdrawal checked against the model. Every output known
       and zero in reset and for 48 cycles after it. 4 minutes and 11 s
       beside other builds at two jobs
     - ``make gate-sched-sim``, ``make gate-sched-x``
   * - Synthesized netlist of release 1.5 (``make synth`` at commit
       cd90952)
     - ``smoke`` and ``keyon_short`` pass
     - both pass under the testbench with the tile's scan-enable pipeline,
       every scan-in bit and signature checked
     - ``make gate-sim``
   * - Synthesized netlist of release 1.5 from X (``make synth`` at commit
       cd90952)
     - every output known and at its reset value after reset
     - pass, the 1687 client, test-point and power outputs included
     - ``make gate-x``

8 Run times
===========

8.1 Whole CI runs
-----------------

The whole runs of ``.ci/run`` (``make ci``) are listed below. Each ran on a
clean clone with an empty HOME, on an otherwise idle 8-core machine, with
the steps side by side. The runs of commits 2c9c76d and ecaaf80 were on two
different machines, as were the two runs of release 1.5, whose commits have
the same checks. Such figures differ between machines of the same kind. CI
aims at half an hour, and its limit of 120 minutes is met by every run
below. The run of commit d136786 shared the machine with two gate-level
runs for its first 12 minutes.

.. list-table::
   :header-rows: 1

   * - Commit
     - Release
     - Time
     - Result
   * - 5a7ee32
     - 2.1
     - 1,296 s (21.6 minutes)
     - 754 passed, 0 failed, 7 known
   * - 7c420ea
     - 2.1
     - 1,406 s (23.4 minutes)
     - 752 passed, 0 failed, 9 known
   * - d136786
     - 2.1
     - 2,739 s (45.7 minutes)
     - missed the half hour, test step 2,436 s and 11,686 CPU s
   * - ac416ce
     - 2.1
     - 1,168 s (19.5 minutes)
     - 736 passed, 0 failed, 7 known
   * - 5347b17
     - 2.1
     - 1,914 s (31.9 minutes)
     - 735 passed, 1 failed (``hs4_stale_ack`` hit while listed as
       unreachable, taken off the list in commit 454f00a)
   * - 02290e2
     - 2.1
     - 3,725 s (62 minutes)
     - 850 passed, 9 failed, compilers killed by the kernel for lack of
       memory
   * - 357ec79
     - 2.1
     - 2,717 s (45 minutes)
     - 857 passed, 2 failed, 13 known
   * - 2c9c76d
     - 2.0 RTL, later tests
     - about 19 minutes
     - 815 passed, 0 failed, 8 known
   * - ecaaf80
     - 2.0
     - 2,221 s (37 minutes)
     - 803 passed, 0 failed, 8 known
   * - 5a8fe35
     - 1.5
     - 2,034 s (34 minutes)
     - not given
   * - 4fdbf73
     - 1.5
     - about 17 minutes
     - not given

The runs of commits 2c9c76d, ac416ce, 7c420ea and 5a7ee32 met the half hour, and
those of commits ecaaf80, 357ec79, 02290e2, 5347b17 and d136786 missed it.
In the run of commit 02290e2 the two 1,024-chain builds of the ``amb_xmask`` unit bench
took about 4 GB of compiler memory each beside the other steps. Since commit
5347b17 that bench compiles each procedure once and a build takes about
0.4 GB, every compile takes a memory slot of ``scripts/compile.sh``,
simulations stop at CPU-time limits, and CI runs every third mutant row.
Commit ac416ce then gave the compiles a slot per 2 GB and the mutant sample
a job per core.

8.2 CI steps
------------

The steps of the runs of commits 7c420ea, ac416ce, 2c9c76d and ecaaf80 are
listed below side by side. In the run of commit 7c420ea the test step took
6,035 CPU s and the mutant sample 2,918 CPU s, and all steps together 9,891
CPU s, an average of seven busy cores. The test step of commit ac416ce took
5,433 CPU s and its mutant sample 2,251 CPU s. In the run of commit
357ec79 the test step took
2,597 s and 8,079 CPU s, and the whole mutant table 1,768 s and 7,949 CPU s. The test step of commit ecaaf80 took 8,259 CPU s, and within it the
top-level suite took 1,829 s and the fault samples 1,834 s. Its mutants step
took 6,986 CPU s.

.. list-table::
   :header-rows: 1

   * - Command
     - What it checks
     - 7c420ea
     - ac416ce
     - 2c9c76d
     - ecaaf80
   * - ``make lint``
     - Verilator ``-Wall`` and slang on every build of ``syn/builds.txt``
     - 140 s
     - 109 s
     - 370 s
     - 736 s
   * - ``make elab``
     - Yosys (``read_slang``) on the default and largest builds and on
       ``amb_sched`` at ``TILES`` 2, 8 and 32, failing on latches, loops,
       undriven or multiply driven nets
     - 93 s
     - 83 s
     - 174 s
     - 360 s
   * - ``make formal-ci``
     - every SymbiYosys proof of the Amble-LBIST Formal Verification Notes
       except the five slowest (the signature word order, the 13-chain
       rotation, the two test-point proofs at four phases and the bounded
       charged-sum proof of the scheduler)
     - 595 s
     - 231 s
     - 884 s
     - 1,828 s
   * - ``make test``
     - unit tests, the CUT self-test, the C model self-test, the top-up
       encoding sample (21 rows), the galois checks and the top-level fast
       suite (``dv/tests/cases/fast.cfg``), built with coverage in CI, and
       the kyupy cross-check, a 10,000-fault stuck-at sample, a 2,000-fault
       transition sample of both launch modes, the diagnosis and bisection
       samples and ``make sched-int`` (three small-build instances under one
       ``amb_sched``)
     - 1,255 s
     - 1,035 s
     - 1,053 s
     - 2,065 s
   * - ``scripts/mutants.py run --sample`` (``make mutants`` before
       commit 5347b17)
     - every third row of ``dv/mutants/mutants.tsv`` (every row before
       commit 5347b17) against its test, and the miter proofs that take
       seconds
     - 1,220 s
     - 997 s
     - 623 s
     - 1,195 s
   * - ``make coverage``
     - line and branch coverage per RTL file (at least 90% each, exclusions
       in ``dv/coverage/exclusions.txt`` with their reasons), every
       ``AMB_COVER`` point, the top's port toggles and the covergroups of
       the top level and the scheduler. In CI it reports on the data of the
       test step
     - 149 s
     - 131 s
     - 83 s
     - 152 s

The mutants step runs at low priority beside the test step, so its time
varies more than the others. It took 1,195 s in the run of commit ecaaf80
and 2,223 s in a run of commit f6ff816, in which one unit row waited more
than 420 s, the row limit then, and failed. A row now has a wall-clock
backstop of 4,000 s, above the backstop of the top-level tests, and its
simulations stop at their CPU-time limits. Each result line of the mutant
run ends with the row's wall-clock and CPU seconds. In the run of commit
7c420ea the 71 rows of the sample took 2,911 CPU s, and the longest row,
M224, took 633 s and 536 CPU s, because
``upset_timing`` runs every session to its end when the shadow timing
check is cut off.

In the run of commit 7c420ea the test step took 1,255 s, 217 s more than
its longest suite, the top-level suite (1,038 s, 2,600 CPU s), which ran
beside the fault samples (831 s, 688 CPU s). Four suites run side by side,
so the later unit suites start only as places free up.

8.3 CPU time of the test step
-----------------------------

The CPU seconds of the test step of commits ac416ce and f9139fd are listed
below by suite. Both were measured on the same machine
with ``SUITES=1 JOBS=2``, coverage on and a new build folder, beside other
work on the machine. The right column gives the two suites whose builds
changed in commit 7791b97, measured on the tree of commit f9139fd with that
change. Suites of less than 100 CPU s are summed in
one row.

.. list-table::
   :header-rows: 1

   * - Suite
     - ac416ce
     - f9139fd
     - 7791b97
   * - ``top`` (214 runs at f9139fd, 207 at ac416ce, 6 builds)
     - 2,258
     - 2,469
     -
   * - ``fault``
     - 607
     - 717
     -
   * - ``unit-amb_misr`` (8 builds)
     - 972
     - 965
     - 302
   * - ``unit-amb_seq`` (5 builds)
     - 386
     - 395
     - 269
   * - ``cut``
     - 308
     - 281
     -
   * - ``unit-amb_regs``
     - 268
     - 276
     -
   * - ``unit-amb_prpg``
     - 243
     - 263
     -
   * - ``unit-amb_sched``, ``unit-amb_mem``, ``unit-amb_occ``,
       ``unit-amb_xmask``, ``unit-amb_status``, ``sched-int``
     - 630
     - 648
     -
   * - other suites
     - 442
     - 414
     -
   * - whole step
     - 6,114
     - 6,428
     - 5,640, the two suites above measured and the others taken from the f9139fd column

Between commits ac416ce and f9139fd the step grew by 314 CPU s (5%), and
the top-level suite by 211 CPU s. Its seven new runs take 60 CPU s. The 207
runs of both commits took 1,070 and 1,256 CPU s, and six of them run one
after the other on both default builds took 7% more at f9139fd
(``keyon_full`` 36 and 46 CPU s), from the testbench and RTL changes between
the commits, among them the result-hold checker that runs in every test.
The amb_seq replay sweep adds no CPU time that can be measured.

The CPU seconds of one simulation grow with the load of the machine.
``keyon_short`` took 10.4 CPU s alone and 11.5 to 13.5 CPU s as one of
eight copies beside other work, and the figures that
``dv/tests/cases/fast.times`` held before commit bb2d40d were up to 1.75
times those measured here. The test step of commit
d136786 took 11,686 CPU s, twice the figure measured here for the same
tests. What the step runs grew by 5% only, so the rest of that rise comes
from the conditions of that run, in which the load of a shared machine
raised the CPU seconds of every simulation.

The unit simulations of ``amb_misr`` and ``amb_seq`` take seconds while
their builds took minutes at Verilator's default ``-Os``, so these two
benches are compiled at ``-O0``. An ``amb_misr`` build takes 45 s in place of
131 s, and the coverage data of all 18 runs of the two benches are the same
byte for byte. The other benches run longer (``amb_regs`` rose to 1,092 CPU s
at ``-O0``), so they keep ``-Os``.

8.4 Runs outside CI
-------------------

The runs below stay outside CI because of their length. A time is given
only where a run was measured, with its conditions.

.. list-table::
   :header-rows: 1

   * - Command
     - What it checks
     - Time
   * - ``make formal``
     - every proof, 54 of them, two at a time
     - not measured for release 2.1. 9 minutes (1,013 CPU s) for the 52
       proofs of release 2.0 at commit 07d9ae5, two jobs beside a layout
       run and other builds with a load average of up to 18: 52 of 52
       proved
   * - ``make formal-mutants``
     - that each proof with a row in ``dv/formal/mutants.tsv`` (51 of the
       54) fails on a broken copy of its unit
     - not measured for this release
   * - ``make mutants-proofs``
     - every equivalence proof of the mutant table, among them the seven
       that take minutes (M04, M11, M113, M117, M167, M168, M169)
     - 23 minutes (1,375 CPU s) at commit 07d9ae5, one proof at a time
       beside a layout run and other builds: 16 of 16 proved
   * - ``make coverage`` alone
     - the unit tests and the fast suite with coverage, then the report
     - not measured
   * - ``make tb-checker-mutants``
     - deliberate one-line bugs in copies of the testbench
       (``dv/tb/checker_mutants.tsv``), each of which the port checkers
       must catch, in each capture mode
     - not measured
   * - ``make tb-long``
     - the long top-level tests on the largest builds and the 4,096-pattern
       launch-on-shift key-on session
     - not measured as a whole
   * - ``make topup-sweep``
     - the whole top-up encoding sweep, 587 rows
     - 19.0 minutes with three processes on a shared machine
   * - ``make fault-coverage``
     - the whole stuck-at fault list at 4,096 patterns
     - 42 minutes, two runs side by side
   * - ``make fault-transition``
     - transition-fault coverage of the whole list at 4,096 patterns, both
       launch modes, plain and at k = 1 with 0% and 20% non-shift chains
     - 33 minutes on two cores
   * - ``make diag``
     - every fault of the 208-fault diagnosis table, diagnosed
     - 499 s with the build at commit 0f276c3, two jobs
   * - ``make bisect``
     - every fault of the 208-fault diagnosis table, bisected
     - 12.7 minutes on a shared machine, and 432 s on two jobs at commit
       0f276c3
   * - ``make sched-long``
     - the scheduler testbench at ``TILES`` 2, 8 and 32, eight seeds of
       400,000 cycles
     - not measured
   * - ``make synth``, ``make synth-timing``, ``make pnr``
     - the OpenROAD flow on ASAP7 for one row of ``syn/builds.txt``
       (``PNR_BUILD``, default ``default``). ``make pnr`` ends with
       ``make pnr-report``, which fails on a missing report or any breach of
       the release rule. ``make synth-timing`` fails when a port lacks its
       own minimum or maximum delay and names it
     - ``make pnr`` of the default build 79 to 152 minutes and up to 22.5 GB
       at the peak step, of ``sched32`` 34 minutes and 11.3 GB (commit 267afd3), of
       ``xmask_full`` 144 minutes and 16.8 GB
   * - ``make gate-sim``, ``make gate-x``
     - ``smoke``, ``keyon_short``, ``bisect_found`` and ``tp_phases`` on the
       default build's netlist (routed once the layout has run, else
       synthesized), and the check in Icarus that every output is known and
       at its reset value after ``rst_ni`` from an unknown state
     - not measured as a whole, 14 s to 72 s a test (section 7.4)
   * - ``make gate-sched-sim``, ``make gate-sched-x``
     - the scheduler's unit testbench (seed 1, its directed cases and 5,000
       random cycles) and the check from X on the ``sched32`` netlist
       (routed once the layout has run, else synthesized)
     - 4 minutes and 11 s on the routed netlist, beside other builds at two
       jobs
   * - ``make ps-separation``
     - the measured phase-shifter separation of every tested build
     - not measured
