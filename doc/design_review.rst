.. ===========================================================================
.. design_review.rst : design review findings and their coverage
.. ===========================================================================

==========================
Amble-LBIST Design Review
==========================

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. Each finding below was
shown with a failing case. The table gives the case, its severity, the fix
in the design and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - The observe pipeline advanced only on ticks, so the last slices of a
       load were compacted under the next load's masks and held set, the
       last slices of an interval landed in the next interval, and the final
       unload never drained.
     - high
     - The drop vector is applied as ``scan_out_i`` is sampled, the
       compactors and the MISR advance on a valid tag, an interval-end tag
       marks the snapshot, and the pipeline drains after the final unload.
     - top-level tests ``mask_every_pattern`` (masks on every pattern, stride 1, every scan-in bit and signature checked) and ``fault_last_slice``; top-up ``chan_out_o`` checked for every slice and signature word in ``topup``, ``topup_cubes`` and ``sig_unload_full``
   * - R2
     - ``scan_in_o`` kept the previous session's value where the shaper gate
       was 0 on the first ticks, so periodic sessions failed their goldens.
     - high
     - Every gate is forced to 1 on the first tick of a session, and the
       MISR and observe pipeline clear at the session start.
     - top-level test ``back_to_back`` (k = 4 sessions back to back and after an abort, matched from the first scan-in bit)
   * - R3
     - An abort while waiting for the power grant or the quiesce acknowledge
       ran the post-test reset on a tile that was still running.
     - high
     - An abort before ``isolate_o`` withdraws nothing early and never
       requests a tile reset. An abort after it runs the post-test reset. An
       abort during the post-test reset is ignored.
     - top-level test ``abort_handshake`` and the ``amb_seq`` unit test
   * - R4
     - An abort in the final unload after matching intervals could post
       pass, or nothing, and clear could erase a recorded fail mid-session.
     - high
     - Every accepted start posts one result. Pass needs all intervals
       compared and matched. The result cannot be cleared in a session.
     - top-level tests ``abort_final_unload`` and ``clear_mid_session``
   * - R5
     - At 1,024 chains, 128-bit ring and MISR and ``L = 16``, a masked
       pattern on a reseed and an interval end needed more store words than
       one port delivers within the overhead, and a starved top-up stream
       injected stale data.
     - high
     - Two store banks read together, the stream ranked above seed and mask
       reads, and ticks withheld while the stream buffer is empty.
     - top-level test ``overhead_worst`` at 1,024 chains, 128-bit ring and MISR, ``L = 16``, masks and reseeds on every pattern with APB reading the store; top-up from the store under APB traffic in ``topup_starve`` and ``topup_throughput`` (every care bit checked in ``topup_cubes``)
   * - R6
     - At ``PRPG_W = 24`` with 16 channels, dense cubes exceed the ring's
       rank and a third of them fail to encode.
     - high
     - The active channel count is programmable and limited to
       ``PRPG_W - 16`` by the configuration check.
     - model self-test encoding runs at the channel limit of each build (PRPG_W 24 and 128, CHANNELS 1 and 16), and the configuration check in ``config_errors``
   * - R7
     - Distinct or disjoint taps do not make the ``k`` control outputs
       independent, so the gate probability at ``k = 4`` could be 1/8.
     - medium
     - The tap rule gives every shaper window five distinct top cells, so
       its tap vectors are independent by construction.
     - model self-test and ``make galois`` rank checks at the parameter extremes, ``amb_prpg`` unit test, top-level tests ``toggle_k1`` to ``toggle_k4``
   * - R8
     - With fewer odd columns than chains, two equal-column chains failing
       together cancel on ``chan_out_o``.
     - medium
     - The property is stated per build and repeated columns are spread
       ``2^(CHANNELS-1)`` chains apart. Top-up verdicts also use the MISR.
     - model self-test column checks for every tested build, ``amb_xmask`` unit test
   * - R9
     - A reset in mid Shift-DR performed a partial TDR command, and the
       oversampled serial output changed after the TAP sampled it.
     - medium
     - Update-DR acts only after a Capture-DR seen since the last reset, and
       ``tdo_o`` is launched a whole TCK period ahead.
     - ``amb_tdr`` unit test (resets in mid-shift, TCK at ``clk_i/8`` with random phase)
   * - R10
     - The scan-cell toggle target had no margin when responses toggle at
       0.5, and masked chains that are never held lower the held fraction.
     - medium
     - No change to the rule. The specification states the expected ratio
       from the effective held fraction, and the toggle run reports it.
     - top-level test ``toggle_hold`` reports the held fraction and the response toggle rate

2 Second review
===============

A second reading of the plan found the cases below. Each was worked through
the plan as written, and the design was changed where it held.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - Load 0 and the final unload shifted every chain at the same divider,
       about twice the shift power of the held loads that the budget was
       set for.
     - high
     - With ``HOLD > 0`` these two loads are split into an outer pass and an
       inner pass, so no load shifts more than ``CHAINS - HOLD`` chains.
     - ``amb_hold`` unit test (a pass never shifts more than ``CHAINS - HOLD`` chains) and the top-level scoreboard on every split load
   * - C2
     - A 4-phase request withdrawn before its acknowledge let a stale
       acknowledge start the next session's handshake.
     - high
     - A request stays high until its acknowledge is seen, the cycle
       completes in the background, and a new session waits for it.
     - top-level test ``handshake_race``, the ``amb_seq`` and ``amb_hs4`` unit tests
   * - C3
     - One strobe could not mark both ``chan_in_i`` sampling and
       ``chan_out_o`` validity, and it missed the warm-up words.
     - medium
     - ``chan_in_req_o`` leads every sampled word, warm-up included, by two
       cycles, and ``chan_out_valid_o`` marks output words.
     - top-level tests ``topup`` and ``topup_abort`` (tester model driven only from ``chan_in_req_o``, warm-up words included) and ``sig_unload``
   * - C4
     - The tap search had no separation rule, so two chains could carry the
       same data one tick apart.
     - medium
     - Shapes are unique and taps stay at or below cell ``M``, so no output
       repeats another within ``SEP`` ticks. ``SEP`` stays below
       ``MAX_LEN``, which is listed as a known issue.
     - model self-test and ``make galois`` measure the separation at the extremes
   * - C5
     - Clearing a tile-reset timeout could release isolation on a tile that
       was never reset, and the safety manager got no result.
     - high
     - The timeout posts incomplete at once, clear only restarts the wait,
       and only the acknowledge or ``rst_ni`` releases ``isolate_o``.
     - top-level test ``reset_timeout``
   * - C6
     - An ``sm_start_i`` refused during a session had no consistent result.
     - medium
     - A refused start pulses ``sm_refused_o`` and is logged, the running
       session's result is untouched, and the result carries its source.
     - top-level test ``start_busy``

3 Top-up review
===============

The top-up decompressor, its injectors and the signature unload changed
the architecture after the first landing, so their design was reviewed
again before their RTL, by a reviewer who had no part in it and was given
the requirements, the specification and the design note. Rows R11 and R12
come from the reference model's encoding runs, the others from the review.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R11
     - With channel ``ch`` injecting at cell ``floor(ch*PRPG_W/CHANNELS)``,
       the channels above the phase shifter's tap span merged into one bit
       per tick, and no cube at 80% fill encoded. Moving every injector
       inside the span was not enough either, because the data outputs
       read only cells 0 to ``m`` and their three-cell equations are too
       sparse (at most 6 of 100 cubes).
     - high
     - In a top-up session the scan-in bit is the top-up data bit of
       section 9.2 (data, two control outputs and two upper cells), the
       injectors are spread over the visible span by bit reversal, and
       ``WARMUP = ceil(V/C)``. The BIST taps are unchanged. Row F1 later
       replaced the bit-reversed injectors.
     - model self-test encoding runs (section 9.8 builds), top-level test ``topup_cubes``
   * - T1
     - A top-up session with ``HOLD > 0`` was a split load at load 0 and
       the final unload, so it consumed ``L`` more words than the pins
       were asked for and hung.
     - high
     - Split loads exist in BIST sessions only. HOLD is checked but not
       used in a top-up session.
     - top-level test ``rand_cfg`` (random top-up sessions keep a random ``HOLD``, mostly above zero)
   * - T2
     - With 16 channels and 8 chains the tap span holds 15 cells, so 16
       distinct injectors cannot fit.
     - medium
     - The injectors lie in the visible span ``V``, which holds at least
       23 cells in every build, and an elaboration check in ``amb_prpg``
       rejects repeated cells.
     - ``make lint`` builds ``chains_min`` and ``channels_max``, model self-test
   * - T3
     - Two store-word entries left no margin at ``C = 16`` and ``d = 1``,
       so a registered arbiter or a lost slot stalled every load.
     - medium
     - Three store words are read ahead of the channel buffer.
     - top-level tests ``topup_throughput`` and ``topup_starve`` (store stream at ``d = 1`` with APB reading the store)
   * - T4
     - Signature words could still be leaving when the tile reset started,
       and a tile-reset timeout posted a result with words queued.
     - medium
     - The last word leaves before ``test_mode_o`` falls.
     - top-level tests ``sig_unload`` and ``sig_unload_full``
   * - T5
     - In a BIST session the words waited for cycles without a slice
       valid that BIST sessions never put out, and slices could leak to
       ``chan_out_o``.
     - medium
     - Slices are forwarded in top-up sessions only, and BIST words leave
       in consecutive cycles.
     - top-level test ``sig_unload`` at ``d = 1``, ``amb_misr`` unit test
   * - T6
     - An abort just after an interval-end tick left the signature queue's
       pending count at one, which throttled or hung the next session.
     - medium
     - Abort, session start and ``rst_ni`` clear the queue and the count,
       and an assertion checks the count is zero when idle.
     - ``amb_misr`` unit test, top-level test ``topup_abort``
   * - T7
     - A stream region overlapping the dump region made the channel words
       depend on prefetch timing.
     - medium
     - Configuration check 17 refuses the overlap.
     - top-level test ``config_errors``
   * - T8
     - ``chan_in_req_o`` leaves a flop, so it could not fall in the cycle
       after an abort request.
     - low
     - It is low from the second cycle after the request, as the scan
       enables are.
     - top-level test ``topup_abort``
   * - T9
     - A stream read waiting for its grant at an abort could neither be
       withdrawn nor used.
     - low
     - The read completes and its data is dropped. No new read is
       requested.
     - ``amb_decomp`` unit test, top-level test ``topup_abort``
   * - R12
     - With every scan input loading the top-up data bit, the scan inputs of
       one tick see at most ``PRPG_W`` ring bits, and a bit that leaves cells
       0 to ``V-1`` is lost to the load. Cubes at 80% fill encoded at 10.5%
       (1,024 chains, ``PRPG_W`` 24, ``C = 8``, ``L = 4,096``), 14% (1,024
       chains, ``PRPG_W`` 32, ``C = 16``, ``L = 4,096``), 76% at the same
       build with ``L = 512`` and 87% (64 chains, ``PRPG_W`` 128, ``C = 8``,
       ``L = 16``).
     - high
     - Odd chains load the running XOR of their top-up data bits since the
       start of the load, and every ``si`` is cleared at each top-up load
       (section 9.2). Taps, warm-up and the BIST path are unchanged. The
       change was reviewed, and rows F1, F2, A1 and A2 hold the findings.
     - ``make topup-sweep`` (section 9.8), ``make topup-sweep-ci``, model
       self-test scan-in rule and solver cross-checks
   * - F1
     - With ``C`` not a power of two, the bit-reversed injectors covered the
       visible span unevenly. At 128 chains, ``PRPG_W`` 64, ``C = 3`` and
       ``L = 16`` they sat at cells 63, 31 and 47 with ``WARMUP = 22``, so
       cells 26 to 31 and 42 to 47 took two warm-up bits and cells 0 to 9
       none. The scan-in rank was 98 of 114 injected bits and 31.9% of
       cubes encoded. Other builds (chains, ``PRPG_W``, ``CHANNELS``,
       ``C``, ``L``) gave 31.8% (256, 128, 3, 3, 16), 48.4% (64, 128, 16, 3,
       16), 74.5% (128, 128, 16, 3, 32), 94.3% (256, 128, 5, 5, 16), 94.9%
       (256, 128, 6, 6, 16) and 93.5% (256, 128, 16, 5, 16).
     - high
     - Channel ``ch`` injects at cell ``V - 1 - floor(ch*V/C)`` for the
       programmed ``C`` (section 9.2). ``amb_pkg`` computes the cells for
       every ``C`` at elaboration and ``amb_prpg`` selects them from a
       register decoded from the shadowed ``C``. The first case now has
       rank 109 of 114 and encodes every cube.
     - ``make topup-sweep`` (every ``C`` at ``L = 16`` and 32 on nine
       builds, and the rows of this case), ``make topup-sweep-ci``, model
       self-test injector check, ``amb_prpg`` unit test, top-level test
       ``topup_cubes`` on build ``chan3``
   * - F2
     - With ``SEP = 0`` (``U = 0``, for example 128 chains at ``PRPG_W``
       32, 768 at 64 and 240 at 40) the upper terms of the top-up data bit
       were ``r[M+1+(c mod 0)]``, undefined, and the model refused the
       build. With ``SEP = 1`` (48 chains at ``PRPG_W`` 24) both upper
       terms were the same cell and cancelled.
     - medium
     - The top-up data bit has no upper term when ``U = 0`` and one term,
       ``r[M+1]``, when ``U = 1`` (section 9.2). The model accepts these
       builds and ``amb_prpg`` elaborates them.
     - ``make topup-sweep`` (every ``C`` on three ``SEP = 0`` builds and
       one ``SEP = 1`` build), ``make topup-sweep-ci``, model self-test,
       ``amb_prpg`` unit test at 128 chains and ``PRPG_W`` 32 (``SEP = 0``)
       and at 48 chains and ``PRPG_W`` 24 (``SEP = 1``)
   * - A1
     - The specification did not say when a scan-in register is written
       relative to its tick, so two designs could put the update of a tick
       on ``scan_in_o`` one tick apart, or write it in a held-back cycle.
     - high
     - The update of tick ``t`` is on ``scan_in_o`` during tick ``t``. The
       register is written at the edge that begins an issued tick, from the
       ring state that the tick reads, never in a held-back cycle, and the
       rule is the same in both kinds of session (section 6). The BIST
       path already did this.
     - top-level tests ``topup_starve`` and ``topup_throughput`` (held
       ticks, every scan-in bit checked), assertions in ``amb_shape``
   * - A2
     - The cycle of the scan-in clear was not stated. A clear in a cycle of
       its own would also change ``scan_in_o`` twice between two ticks.
     - low
     - The clear is part of the write of the first non-warm-up tick of
       every top-up load, the final unload included, so an odd chain's
       first bit is its top-up data bit and ``scan_in_o`` changes only at
       ticks (section 9.2).
     - ``amb_prpg`` unit test, top-level tests ``topup`` and
       ``topup_cubes``, assertion ``topup_first_tick_clears``

The review also listed readings of the specification that two engineers
could implement differently. Each was settled in the specification: the
first tick of a top-up load is its first warm-up tick (section 9.1), every
late cycle counts once in STALLS (section 9.4), signature words use all
``CHANNELS`` bits (section 9.6), a fully dropped slice is still a slice
(section 9.5), requests never run more than 8 words ahead of consumption
(section 9.3), the configuration checks apply in both kinds of session
(section 9.1), and signatures in the pipeline at an abort are compared and
dumped but not sent (section 9.7).

The fix of row R12 changed the top-up architecture again, so it was
reviewed in the same way before its RTL. Rows F1 and F2 are the faults
that review showed with failing cases, and rows A1 and A2 the readings of
the specification it found ambiguous.

4 Launch-on-shift review
========================

The launch-on-shift capture mode and the pipelined scan enable changed the
capture window, so they were reviewed in the same way before their design.
The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L4
     - Staggered launch-on-shift (``SE_PIPE`` 2, ``SETTLE`` 2, ``DEAD`` 2,
       ``GAP`` 1) put a later group's launch inside the earlier group's
       dead and settle cycles, where it became a second capture, and its
       capture saw the chains of other groups loaded one bit short.
     - high
     - Launch-on-shift captures every enabled group in one cycle. The
       configuration check refuses it with ``STAGGER`` (check 21), and a
       session limits launch power with ``GROUP_ENABLE``.
     - top-level test ``los_config`` (checks 18 to 21, each with its own
       code, nothing asserted at the ports); ``los_groups`` with one,
       several and all groups enabled at d = 1, 2, 4 and 8, scoreboarded;
       assertion ``los_groups_together`` in ``amb_occ``
   * - L5
     - An invariant checker at the last pipeline stage would fire on every
       launch-on-shift capture, where the scan enable falls at the launch
       edge and the capture follows one cycle later, or be relaxed so that
       nothing checks the mode.
     - medium
     - The rule is stated in two parts (section 4.3 of the specification):
       at the scan cells the scan enable falls at the launch edge and the
       capture enable is high in the next cycle, and at ``scan_en_o`` no
       capture enable is high within ``SETTLE`` cycles of its fall, with
       ``SETTLE <= SE_PIPE``. The checkers know the capture mode.
     - ``make tb-checker-mutants`` (each port checker fails on a broken
       copy of the testbench in each capture mode); ``amb_occ`` proofs of
       both parts (``make formal``)
   * - L6
     - A launch transition needs adjacent scan-in bits that differ, which
       the shaper makes rarer and held chains never give, so one
       launch-on-shift coverage figure depended on unstated k and hold
       settings.
     - low
     - Transition-fault coverage is reported for launch-on-capture and
       launch-on-shift in plain mode and at k = 1 with 0% and 20% non-shift
       chains.
     - ``make fault-transition`` (reported figures in the README)

5 Test-point and 1687 client review
===================================

The phase-table design of the test-point enables and the 1687 client's
specification were reviewed in the same way before their RTL. The findings
are listed below. Row L2 of the review of the later work (a client timed
like the TDR loses the first bit to a rising-edge segment after it and takes
the next bit from the segment before it) is settled by the rising-edge
timing of section 18.3 and covered by the network tests.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - J1
     - A parent SIB deselects the client at the falling edge of its own
       update. A client that latched select after that edge dropped the
       update, and a sticky capture flag let the stale command run when the
       parent reopened.
     - high
     - Select and the enables are taken from the last sample before the
       synchronized falling edge, and an update needs a capture and a
       shift seen since the last update (sections 18.2 and 18.3).
     - parent-SIB cases of the ``amb_ijtag`` unit test; proof of no
       command without a capture and a shift since the last update
   * - J2
     - Every update with the SIB open performs a command, so a status poll
       that refilled the last written CTRL start flooded the log with
       refused starts and started a second session, and a capture then
       update with no shift rewrote the last address.
     - high
     - An update with no shift since the capture performs nothing, and the
       ICL gives the command register a default load value that reads ID,
       so polls shift a harmless read.
     - PDL start and poll test (one session, no refused start); update
       with no shift
   * - J3
     - ``rst_ni`` closes the SIB, so the network's path shortens while a
       retargeter still expects the open segment.
     - medium
     - No change to the reset rule, which keeps every port out of use
       while the logic behind it is in reset. Section 14 states that the
       SoC resets the network with the block or reads the path again.
     - ``rst_ni`` with the network shifting
   * - J4
     - CTRL written by three ports in one cycle had two readings (three
       writes in turn, or one combined write).
     - medium
     - Section 15 states one combined write, acting clear, start, abort,
       with one session and no refusal logged for the other starts.
     - three-way meeting on CTRL; three start sources at once
   * - J5
     - Moving ``STATUS.source`` broke software of release 1.1.
     - medium
     - Bits 5:4 keep the two-bit field of release 1.1 beside the new field
       at 11:9. ``sm_source_o`` widens, stated in section 11.
     - register tests of both fields
   * - J6
     - At ``clk_i/6`` a store command is still in progress at the next
       capture.
     - low
     - Section 18.3 states the Run-Test/Idle cycles that a store command
       needs at each TCK rate (one at ``clk_i/6``, three at ``clk_i/4``),
       and the PDL read procedure takes them as an argument.
     - PDL store access at the TCK limit
   * - J7
     - An APB store access waiting behind a TDR or client store access
       exceeded the stated 7 wait states.
     - low
     - Section 10.1 states the extra delay.
     - none beyond the existing store tests
   * - J8
     - Synchronizer margins: the SO bound left out the block's own delays,
       and a reset pulse shorter than a cycle could be missed.
     - low
     - Section 18.3 states both, with a minimum reset width of two cycles.
     - network tests at the TCK limit, swept over a ``clk_i`` period
   * - J9
     - A store write in flight when ``rst_ni`` falls can corrupt its word.
     - low
     - Section 14 states that word undefined. The wrapper is unchanged.
     - none
   * - T1
     - Section 17.2 named two different edges for the phase switch.
     - medium
     - The enables change at the edge that begins the first tick, with
       ``chain_shift_en_o``.
     - port checker of the enables in every top-level test
   * - T2
     - The first tick of a top-up load 0 could be read as its first
       warm-up tick.
     - low
     - Section 17.2 names the first tick after the warm-up ticks.
     - top-up session with test points
   * - T3
     - Check 22 did not say whether it applies to top-up sessions.
     - low
     - It applies to both kinds.
     - configuration-check tests
   * - T4
     - An abort that section 3.6 ignores still dropped the enables.
     - low
     - Section 17.2 limits the drop to aborts that are acted on.
     - none beyond the abort tests
   * - T5
     - Check 22 cited the wrong section.
     - low
     - Corrected.
     - none

6 Power-budget scheduler review
===============================

The power-budget scheduler adds a companion block and two outputs of the
instance, so its plan was reviewed in the same way before its design. L9 is
fixed in the instance and the others in the scheduler (Amble-LBIST Power
Scheduler Specification). The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - Budget 10: A (cost 4) and B (cost 6) granted, C (cost 3) waiting.
       The budget drops to 8, B's grant is withdrawn and C is granted at
       once while B shifts on to its next pattern boundary, so 13 units are
       drawn against 8.
     - high
     - Each instance reports ``pwr_active_o``. The scheduler charges a tile
       while its grant or its active level is high, grants only against the
       charged sum and keeps a withdrawn tile charged until its active level
       falls. The overshoot after a drop is bounded in section 4.2 of the
       scheduler's specification by the instance's longest load (a split
       load of two passes when chains are held).
     - scheduler unit test ``case_drop`` with the charged-sum bound checked
       in every random run, and the integration test ``sched_int`` (three
       instances under one scheduler, the L1 case directed, the charged sum
       asserted against the limit in every cycle)
   * - L3
     - A budget of 0 at key-on, or a brief dip, made every pending request
       "above the budget", logged and never granted, and once past the age
       limit it blocked every later request until its tile timed out.
     - high
     - A request above the current limit waits. Only a cost above
       ``COST_LIMIT`` is an error, and such a request is never granted and
       leaves the age order.
     - scheduler unit test ``case_key_on`` (budget 0 at key-on, then
       raised, every request granted within the stated bound, an over-limit
       request logged while the others are served, its tile recovered by
       its reset)
   * - L10
     - The scheduler is reset alone while two tiles run. Its grants fall,
       and for the synchronizer depth after the reset every active level
       reads low, so a waiting request is granted against a charged sum of
       zero while both tiles still shift.
     - high
     - After a reset the scheduler grants nothing until every input has
       been sampled through its synchronizer and the servers have charged
       every active tile, so the charged sum is rebuilt first.
     - scheduler unit test ``case_sched_reset`` (reset alone with tiles
       active and requests waiting, a second reset during the rebuild, an
       APB access in the first cycle after the reset), random scheduler and
       tile resets in every random run, and the proof ``no_early_grant``
   * - L9
     - A request whose cost is above the scheduler's limit is never
       granted. Under the instance's 4-phase rule ``pwr_req_o`` then stays
       high after the power timeout, so every later session of that tile
       ends with ``ERR_HANDSHAKE_BUSY`` until the tile is reset.
     - medium
     - The configuration check refuses a session whose cost (POWER) is zero
       or above ``PWR_LIMIT`` with check 23, and integration sets
       ``PWR_LIMIT`` to the scheduler's limit. Such a start raises no
       request. The scheduler still logs an over-limit cost as the check of
       a mismatched integration, and such a tile recovers only through its
       reset.
     - top-level test ``pwr_units_check`` (a zero and an over-limit cost
       refused with check 23, nothing raised at the ports), the zero cost
       in ``config_errors``, and check 23 in the ``amb_seq`` unit test

7 Bisection review
==================

On-chip bisection changes the sequencer and the MISR, so its plan was
reviewed in the same way before its design. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L7
     - A bisection run made as a plain session cleared the failing
       session's result and failing interval, overwrote its dumped
       signatures, and had no legal result for "not reproduced".
     - medium
     - Replays make no interval compare and no dump. The safety-manager
       outputs, the fail map, the failing interval and the dumps stay as
       they were, and a run has result registers and an interrupt bit of
       its own, with the cause not reproduced (section 19 of the
       specification). An assertion in ``amb_top`` holds the safety-manager
       outputs stable during a run.
     - top-level test ``bisect_found`` (a failing session, then a run whose
       first failing pattern, signature and replay count match the model,
       with the safety outputs, fail map, failing interval, error log and
       every store word checked unchanged, and a run on a passing CUT ending
       not reproduced after one replay), and ``make bisect``
   * - L8
     - The bisection table needs ``I*ceil(MISR_W/64)`` words (1,024 at
       ``N`` = 4, ``P`` = 4,096, more than the default store), and a
       watchdog sized for one session fires in the second replay.
     - medium
     - Checks 26 and 27 refuse a table that leaves the store or overlaps
       another region, and the watchdog restarts with every replay.
     - top-level tests ``bisect_table`` (505 entries accepted, 506 refused
       with check 26, a run of 10 replays at the largest table with the
       watchdog at its key-on value) and ``bisect_config``

8 Release 1.5 review
====================

A code review of release 1.5 came before release 2.0. Its findings are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V1
     - A request raised within the synchronizer depth after ``rst_ni``
       rose took an acknowledge that was still high from before the reset.
     - high
     - amb_hs4 leaves reset only after a pin sample of the acknowledge
       (section 3.3 of the specification).
     - proof ``amb_hs4:ack_sampled_after_reset``, ``amb_hs4`` unit test,
       top-level test ``reset_acks_high``
   * - V2
     - Several meetings of bisection had no stated outcome: bisect requests
       from several ports in one cycle, ``sm_start_i`` with a bisect
       request, an abort at the posting, timeouts in a run and the load
       number in the error details.
     - medium
     - The outcomes are stated in sections 15 and 19 of the specification.
     - top-level tests ``bisect_start_meet``, ``bisect_abort_post``,
       ``bisect_timeouts`` and ``bisect_watchdog_replay``
   * - V3
     - The testbench had no model of a full error log.
     - low
     - The full log is modelled.
     - top-level tests ``err_log_full`` and ``bisect_err_log_full``
   * - V4
     - Diagnosis entries 43 and 201 missed, because the gate-level CUT took
       its observe cells from the behavioural model.
     - low
     - The netlist drives the observe cells.
     - ``make diag``, ``make bisect``
   * - V5
     - The register-file assertion ``locked_program_stable`` compared with
       values sampled before a reset pulse.
     - low
     - Its reference follows the asynchronous reset. The other assertions
       that compare with an earlier sample leave out the cycle after an
       ``rst_ni`` pulse that spans no rising edge.
     - top-level test ``reset_short_pulse``
   * - V6
     - A port without a minimum or maximum delay of its own was found only
       at layout.
     - low
     - ``make synth-timing`` checks every port.
     - ``make synth-timing``

9 Release 2.1 review
====================

Release 2.1 adds parity to the store and to the locked configuration, with
injection. Its plan was reviewed in the same way before its design, by a
reviewer who had no part in it. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - I1
     - The injection bits sat in a programming register with its own
       parity. Software set the store bit and wrote a golden, which was
       injected, and the hardware then cleared the bit, so the register no
       longer matched its parity and the next key-on start was refused by
       the configuration check.
     - high
     - The injection bits sit in CTRL with the commands. They carry no
       parity, are not shadowed, stay writable and are one-shot (section
       20.6 of the specification).
     - top-level tests ``inject_keyon`` (a golden written with injection,
       read back with the error, rewritten, then a key-on session that
       starts and passes) and ``inject_reset`` (``rst_ni`` in mid-traffic
       clears every pending bit and the first write after it is not
       injected, the TAP and 1687 resets keep them). Both pass, on the
       default build at seed 201 and the small build at seed 205.
   * - I2
     - A register written with inverted parity is refused at the start, and
       programming writes are refused once a session runs, so no software
       sequence reached the running shadow check, and a check stuck at
       "match" stayed latent.
     - medium
     - A shadow injection bit inverts the parity of one shadowed register,
       chosen by an index, at the next shadow load. The running check makes
       its first comparison before ``pwr_req_o`` rises.
     - top-level tests ``inject_shadow`` (the start passes its check, the
       session ends with ERR_CONFIG_PARITY and ``pwr_req_o`` never rises),
       ``inject_reg`` (an injected register write from each port fails
       check 28 at the next start and bisect request, with shadow flops
       upset before the refused start) and ``upset_shadow_regs`` (each
       shadowed register upset in a session, ended within two cycles, and
       a shadow upset acting one cycle before, in and after the posting
       cycle of a power timeout at step 3). All three pass on the small
       build at seeds 202, 204 and 210. A copy of ``upset_shadow_regs``
       that expects the pipelined check one cycle early fails on that
       check.
   * - I3
     - Store injection inverted both parity bits, so a lane whose even tree
       was stuck at "good" still flagged the injected word, and a later
       single upset in an even bit of a golden posted a fail.
     - medium
     - Separate one-shot bits invert the even and the odd parity bit.
     - top-level test ``inject_store_lanes`` (each bit alone on each lane of
       both banks, from APB, the TDR and the 1687 client, read back with the
       error and then read by a session). It passes on the mixed build at
       seed 203. A TDR or client read-back is performed twice, once by the
       scan that requests it and once by the scan that shifts its result
       out, so it logs two entries.
   * - I4
     - SETTLE flipped from 4 to 0 one cycle after ``se`` fell, and a
       two-stage pipelined check flagged two cycles later, so a capture
       enable rose inside the settle window.
     - medium
     - MODE and CAPTURE, which hold every field that times the scan and
       capture enables, are checked with no register stage and force the
       enables' next state low in the same cycle. Other registers are
       checked within two cycles, as stated in section 20.5 of the
       specification.
     - top-level test ``upset_timing`` (each timing field of the shadow
       upset at each cycle around a capture window, with the invariant
       checkers on and the session ending with ERR_CONFIG_PARITY). It
       passes on the mixed build at seed 206. A copy that expects ``F``
       one cycle after the upset fails on that check.
   * - I5
     - The static mask is held in ``CHAINS`` flops for the whole session
       and prefetched words wait in buffers. A flip of an X chain's mask
       bit at pattern 1,000 let X into the MISR and the session posted a
       fail.
     - medium
     - Parity travels with every store word to its point of use and is
       checked there. The static mask keeps its parity and is checked in
       every cycle, before any compare that the word could affect. Upsets
       of the test's own state still end as a fail, as section 20.7 of the
       specification states.
     - top-level tests ``upset_smask`` and ``upset_buffers`` (the static
       mask flops and each reader's buffered word upset, the session ending
       with ERR_STORE_PARITY and no pass or fail), ``upset_store_regions``
       (a word of every region that a session or run reads, upset before
       and during the session) and ``store_reads_in_regions`` (sessions and
       a run among words of bad parity, every sequencer-side read inside
       the listed words). ``upset_smask`` also places upsets in the two
       boundary cycles and in a grant pause with a store read for the next
       load in flight, against the watchdog and a grant timeout, and in
       launch-on-shift and top-up sessions, and under the heaviest store
       traffic of its build runs the test ``upset_smask_boundary``, which
       checks that no cycle is spent in BOUNDARY.
       ``store_reads_in_regions`` and ``upset_store_regions`` pass on the
       mixed build at seeds 211 and 209, and a copy whose read monitor
       leaves out the last golden word fails on that word. ``upset_buffers``
       passes on the default build at seed 208. ``upset_smask`` (mixed,
       seed 207) is listed for the dumped signature of an interval whose
       last load meets the upset. The sequencer never enters BOUNDARY in
       range (section 10 of the specification), and
       ``upset_smask_boundary`` on the mixed, wide and big builds showed no
       BOUNDARY cycle and no stall.

The reviewer recomputed the worst-case store budget with one more cycle of
``MEM_LATENCY`` and found it met, with at most 12 reads on one bank against
14 slots. The latency stays at 2 cycles, because the parity bits are
checked where each word is used and not in the read path.

10 Release 2.1 code review
=========================

A code review of release 2.1 against the specifications came before its
layout. Its findings are listed below. The tests named were seen failing on
the design before the fix.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - W1
     - A session failing interval 1 of 3 set ``sm_fail_interval_o`` about
       400 cycles before the posting, because the output showed
       FAIL_INTERVAL, which is set in mid-session.
     - medium
     - ``sm_fail_interval_o`` is a copy loaded at the posting and cleared at
       the accepted start and at a clear while idle.
     - port checker of section 13.2 in every top-level test, top-level test
       ``result_hold``, ``amb_status`` unit test
   * - W2
     - An APB store write judged the lock in its setup cycle, so one
       performed in the first idle cycle was refused and one performed in
       the cycle after a start was stored.
     - medium
     - The lock is judged in the first access cycle, where the write is
       performed, and a refused write takes no injection bit.
     - top-level test ``meet_store_lock`` on the default and small builds,
       ``amb_regs`` unit test
   * - W3
     - A launch-on-shift replay ending at a load below ``P`` with ``d`` of
       2 or more tripped the assertion ``loop_last_after_close``, which
       took the lead of a final unload from ``final_unload`` alone.
     - low
     - The checks and covers of ``amb_seq_loop`` take the replay's last load
       as a final unload.
     - top-level test ``bisect_los_replay_end``, ``amb_seq`` unit test
   * - W4
     - In ``amb_sched`` a grant decided as its request fell stayed high until
       the drop server reached it, up to ``TILES`` cycles, and a new request
       of the tile inherited it with its old cost, so a cost of 200 was
       granted against a limit of 120.
     - high
     - A grant falls in the first cycle its request is seen low, its cost
       stays booked until the drop server takes it out, and a new request is
       taken with its own cost (Amble-LBIST Power Scheduler Specification,
       sections 3.3 to 3.5).
     - proof ``amb_sched:no_stale_grant``, scheduler unit test case
       ``case_ask_again`` at ``TILES`` 2, 8 and 32
   * - W5
     - The store macro pins were combinational from flops with asynchronous
       reset, so a falling ``rst_ni`` could clear a write's address under a
       raised write enable and store it at another word with valid parity.
     - high
     - The macro inputs are registered in flops without reset, and
       ``rst_ni`` gates the chip enable, so no pin moves between clock edges
       and no access is made while ``rst_ni`` is low.
     - ``make synth-timing`` and ``make pnr-report`` fail on any path from
       ``rst_ni`` through an asynchronous clear to a macro enable,
       write-enable or address pin
   * - W6
     - The seven 1687 client inputs were timed as ``clk_i`` inputs with no
       bound on their skew to the first synchronizer flops.
     - medium
     - Each path is bounded to between -80 and 80 ps, the pins are placed
       side by side, and the skew is checked against each flop's clock.
     - ``make pnr-report``
   * - W7
     - A minimum output delay of +400 ps made every output hold check
       vacuous.
     - medium
     - Port delays count from a reference flop of the block's own clock
       tree, with a minimum output delay of -30 ps.
     - ``make synth-timing``, ``make pnr-report``
   * - W8
     - One known-issue line, matched by test name, reported every failure
       of ``upset_smask`` as known, its BOUNDARY check included.
     - medium
     - Known issues are keyed to test, build, seed and message, and the
       BOUNDARY check is the test ``upset_smask_boundary``.
     - runs with failures planted in copies of the test

11 Status
=========

The status of every finding is listed below. A finding is closed when its
fix is in the design and the test or run named in its row passes in the
project's test targets.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Findings
     - Status
     - Note
   * - R1 to R10
     - closed
     -
   * - C1 to C3, C5, C6
     - closed
     -
   * - C4
     - open
     - ``SEP`` stays below ``MAX_LEN``. At ``PRPG_W`` 24 with 256 and 1,024
       chains two outputs repeat each other 13 and 12 ticks apart
       (``make ps-separation``). Every other tested build shows no repeat
       within 4,096 ticks.
   * - R11, T1 to T9
     - closed
     -
   * - R12, F1, F2, A1, A2
     - closed
     - ``make topup-sweep`` passes every row (section 9.8 of the
       specification)
   * - L4 to L6
     - closed
     -
   * - L2
     - closed
     - network tests ``ijtag_timing`` (the three TCK limits of section
       18.3, phase swept over more than a ``clk_i`` period, with the scan
       output window checked on every change) and ``ijtag_orders``, and the
       unit test of ``amb_ijtag`` with segments before and after it
   * - J1 to J6, J8, T1 to T4
     - closed
     - J1 by the parent-SIB cases of the ``amb_ijtag`` unit test, its
       proof and ``ijtag_commands``, J2 by ``ijtag_orders``,
       ``ijtag_commands`` and ``ijtag_session``, J3 by
       ``ijtag_resets``, J4 by ``ijtag_meet`` and ``ijtag_starts``, J5 by the
       register tests, J6 by the PDL store reads of ``ijtag_registers``, J8
       by ``ijtag_timing``, T1 to T4 by the port checker ``amb_tp_check`` in
       every top-level test and the ``tp_*`` tests
   * - J7, J9, T5
     - closed
     - settled in the specification text only, with no test of their own
   * - L1, L3, L9, L10
     - closed
     -
   * - L7, L8
     - closed
     -
   * - V1 to V6
     - closed
     -
   * - I1 to I4
     - closed
     - The tests named in their rows pass in the fast suite.
   * - W1 to W8
     - closed
     - The tests and checks named in their rows pass.
   * - I5
     - closed
     - ``upset_buffers``, ``upset_store_regions`` and
       ``store_reads_in_regions`` pass in the fast suite, and every static
       mask upset of ``upset_smask`` ends its session with ERR_STORE_PARITY.
       ``upset_smask`` is listed as a known issue for the dumped signature
       of an interval whose last load meets the upset, which the model and
       the specification do not yet cover. The long-suite
       row of ``upset_smask`` on the big build passed once. The other
       long-suite rows of the parity tests have not been run.
