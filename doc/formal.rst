.. ===========================================================================
.. formal.rst : formal verification notes
.. ===========================================================================

=====================================
Amble-LBIST Formal Verification Notes
=====================================

1 Proofs
========

Ordering, exclusive ownership, loss or duplication of words, progress
within a bound and the detection of store upsets are proved with SymbiYosys on single units at small
parameters, because simulation reaches their corner cases least easily. Each unit has a harness
``dv/formal/<unit>_fv.sv`` that instantiates it, drives its inputs through
assumptions that follow the specification, keeps the auxiliary state of the
check (counters, tags and shadow copies) and asserts one property per proof
task. The RTL is read through ``read_slang`` with ``SYNTHESIS`` defined, so
the concurrent assertions of the RTL are left out of the proof models and
the harness states each property as a clocked assertion of one expression.

Every proof is complete except the two proofs of ``amb_sched_bounded``,
which are bounded (section 4.12 of these notes). The engine is either ``abc pdr``, which
ends with a counterexample or an inductive invariant, or k-induction with
``smtbmc`` and yices. A proof by k-induction carries step assertions in its harness, named
``step_*`` or ``abort_step_*``, which state the invariants that the
induction needs and are proved together with the property. ``rst_ni`` is low
in the first cycle only. Because every flop of the units and of the
harnesses returns to its reset value on ``rst_ni``, a later reset leads back
to the initial state and adds no reachable state. The store macro inputs of
amb_mem have no reset and load an empty access at the first edge, which
the cleared requests give them. Section numbers cite the
Amble-LBIST Interface Specification unless they say otherwise.

The builds used are listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
   * - amb_hold
     - ``CHAINS = 8``, and 13 for ``shift_within_chains_c13``
   * - amb_occ
     - ``GROUPS = 2``, and ``SE_PIPE`` as named by the suffix of the task
       (``_p1``, ``_p2``, ``_p4``), 0 without one
   * - amb_xmask
     - ``CHAINS = 8``, ``MISR_W = 16``, ``CHANNELS = 2``
   * - amb_decomp
     - ``CHAINS = 8``, ``PRPG_W = 24``, ``CHANNELS = 2``
   * - amb_misr
     - ``MISR_W = 16``, ``INTERVALS = 4``, ``CHANNELS = 2``
   * - amb_mem_arb
     - ``REQUESTERS = 5``, ``APB_WAIT = 3`` (the build of amb_mem)
   * - amb_mem
     - ``STORE_WORDS = 512``, one ``fakeram7_256x34`` model per lane and
       bank
   * - amb_hs4
     - ``ACK_SYNC = 2``, with amb_sync in front for ``ack_sampled_after_reset``
   * - amb_seq
     - ``CHAINS = 8``, ``MAX_LEN = 16``, ``PRPG_W = 24``, ``MISR_W = 16``,
       ``GROUPS = 2``, ``CHANNELS = 2``, ``SEEDS = 1``, ``INTERVALS = 1``,
       ``STORE_WORDS = 512``, ``SE_PIPE = 2``
   * - amb_bisect
     - ``MISR_W = 16``, with ``INTERVAL_LENGTH`` of 1 to 12 and
       ``BISECT_INTERVAL`` of 0 to 255 in the harness
   * - amb_tp
     - ``PHASES = 3``, or as named by the suffix of the task (``_p1``,
       ``_p4``), ``TP_CTRL = 2``, ``TP_OBS = 3``
   * - amb_ijtag
     - ``SYNC_STAGES = 2`` (the build of amb_top)
   * - amb_sched, amb_sched_bounded
     - ``TILES = 2``, ``COST_LIMIT = 6``, ``SYNC_STAGES = 2``, with HOLD 4
       and AGE 3 written through APB after reset

2 Running
=========

``make formal`` runs every proof, two at a time, and prints one line per
proof, ``PASS formal-<unit>-<property>`` or ``FAIL formal-<unit>-<property>``
with the reason. A counterexample, a time-out (900 s per proof, set by
``FORMAL_TIMEOUT``), a solver error or a missing status file is a FAIL, and
the target exits non-zero on any FAIL or missing line. ``make formal-ci``
runs the subset named in ``FORMAL_CI_PROOFS``. The work folders are placed
in ``$BUILD_DIR/formal/<unit>-<property>``, with the trace of a failed proof
in its ``engine_0`` folder.

``make formal-mutants`` applies each row of ``dv/formal/mutants.tsv`` to a
copy of the RTL in ``$BUILD_DIR/formal/mutants`` and runs the proof of that
row, which must end with a counterexample. A proof by k-induction would
usually fail first on one of its step assertions, so its row gives a BMC
depth, and the copy is then checked by BMC to that depth with the step
assertions left out, so that the property itself must fail.

3 Properties
============

The properties are listed below with the concurrent assertion that carries
the same check in simulation. Run times are wall-clock times of one
``make formal`` with two jobs on a shared machine, which took 2 min 29 s.
A proof by ``abc pdr`` can take several times longer from one run to the
next when the machine is loaded (the signature ``word_order`` proof took
between 81 s and 344 s). ``make formal-ci`` leaves out that proof and
``shift_within_chains_c13``, which took between 76 s and 703 s, and keeps
the 8-chain rotation proof. With the 13-chain proof still in it, it took 1 min
17 s on an idle machine. The amb_occ rows were timed in a later run of the
twelve amb_occ proofs alone, one at a time (54 s), the new amb_seq
proofs as section 4.8 of these notes states, the amb_tp rows in a run of the five
amb_tp proofs alone, two at a time, and the amb_ijtag rows in a run of its
three proofs alone, one at a time (4 s). ``make formal-ci`` leaves out the
two amb_tp proofs at four phases. The amb_seq and amb_bisect rows were timed after
bisection runs joined the sequencer, in runs of those proofs alone, one or
two at a time, on a machine with a load average of about 18, and
``replay_limit`` took between 60 s and 229 s in two such runs. The amb_sched rows were timed in a run of
the six scheduler proofs alone, two at a time, while a layout ran on the
same machine, and ``make formal-ci`` leaves out ``charged_within_limit``.
The amb_mem rows were timed in a run of its two proofs alone, one at a
time.

.. list-table::
   :header-rows: 1

   * - Unit
     - Property
     - RTL assertion
     - Engine
     - Depth or induction
     - Result
     - Time
   * - amb_hold
     - ``shift_within_chains``
     - ``every_chain_shifted_within_chains_loads``
     - smtbmc yices
     - k-induction, k = 12
     - proved
     - 3 s
   * - amb_hold
     - ``shift_within_chains_c13``
     - ``every_chain_shifted_within_chains_loads``
     - smtbmc yices
     - k-induction, k = 12
     - proved
     - 76 s
   * - amb_hold
     - ``held_count``
     - ``held_count_equals_hold``
     - smtbmc yices
     - k-induction, k = 12
     - proved
     - 3 s
   * - amb_hold
     - ``held_dropped``
     - ``held_chain_dropped``
     - smtbmc yices
     - k-induction, k = 12
     - proved
     - 2 s
   * - amb_hold
     - ``zero_hold_any_stride``
     - ``held_count_equals_hold``
     - abc pdr
     - inductive invariant
     - proved (after the fix of section 6)
     - 4 s
   * - amb_occ
     - ``capture_after_settle``
     - ``capture_only_after_settle``
     - abc pdr
     - inductive invariant
     - proved
     - 9 s
   * - amb_occ
     - ``capture_after_settle_p2``
     - ``capture_only_after_settle``
     - abc pdr
     - inductive invariant
     - proved
     - 10 s
   * - amb_occ
     - ``capture_after_settle_p4``
     - ``capture_only_after_settle``
     - abc pdr
     - inductive invariant
     - proved
     - 16 s
   * - amb_occ
     - ``abort_quiet``
     - ``quiet_after_abort``, ``quiet_until_restart``, ``capture_after_start``
     - abc pdr
     - inductive invariant
     - proved
     - 1 s
   * - amb_occ
     - ``abort_quiet_p2``
     - ``quiet_after_abort``, ``quiet_until_restart``, ``capture_after_start``
     - abc pdr
     - inductive invariant
     - proved
     - 1 s
   * - amb_occ
     - ``abort_quiet_p4``
     - ``quiet_after_abort``, ``quiet_until_restart``, ``capture_after_start``
     - abc pdr
     - inductive invariant
     - proved
     - 2 s
   * - amb_occ
     - ``los_launch_edge_p1``
     - ``los_capture_after_launch``, ``los_groups_together``
     - abc pdr
     - inductive invariant
     - proved
     - 2 s
   * - amb_occ
     - ``los_launch_edge_p2``
     - ``los_capture_after_launch``, ``los_groups_together``
     - abc pdr
     - inductive invariant
     - proved
     - 1 s
   * - amb_occ
     - ``los_launch_edge_p4``
     - ``los_capture_after_launch``, ``los_groups_together``
     - abc pdr
     - inductive invariant
     - proved
     - 2 s
   * - amb_occ
     - ``los_settle_p1``
     - ``los_settle_at_scan_en``, ``los_settle_after_se_rise``
     - abc pdr
     - inductive invariant
     - proved
     - 1 s
   * - amb_occ
     - ``los_settle_p2``
     - ``los_settle_at_scan_en``, ``los_settle_after_se_rise``
     - abc pdr
     - inductive invariant
     - proved
     - 2 s
   * - amb_occ
     - ``los_settle_p4``
     - ``los_settle_at_scan_en``, ``los_settle_after_se_rise``
     - abc pdr
     - inductive invariant
     - proved
     - 6 s
   * - amb_xmask
     - ``dropped_chain_unseen``
     - ``dropped_chains_never_sampled``
     - smtbmc yices
     - k-induction, k = 4
     - proved
     - 2 s
   * - amb_decomp
     - ``no_overflow``
     - ``buffer_no_overflow``, ``pins_ahead_in_range``
     - abc pdr
     - inductive invariant
     - proved
     - 5 s
   * - amb_decomp
     - ``no_underflow``
     - ``buffer_no_underflow``
     - abc pdr
     - inductive invariant
     - proved
     - 3 s
   * - amb_decomp
     - ``word_order``
     - ``buffer_pop_keeps_order``, ``buffer_push_at_tail``
     - abc pdr
     - inductive invariant
     - proved
     - 41 s
   * - amb_misr
     - ``word_order``
     - ``take_writes_tail``, ``word_sent_from_head``
     - abc pdr
     - inductive invariant
     - proved
     - 81 s
   * - amb_misr
     - ``no_extra_word``
     - ``no_word_from_empty_queue``
     - abc pdr
     - inductive invariant
     - proved
     - 32 s
   * - amb_misr
     - ``no_lost_word``
     - ``queue_not_written_when_full``, ``interval_end_has_room``
     - abc pdr
     - inductive invariant
     - proved
     - 3 s
   * - amb_misr
     - ``slice_not_displaced``
     - ``slice_and_word_apart``
     - abc pdr
     - inductive invariant
     - proved
     - 1 s
   * - amb_mem_arb
     - ``one_grant``
     - ``one_grant``
     - abc pdr
     - inductive invariant
     - proved
     - 1 s
   * - amb_mem_arb
     - ``apb_wait_bound``
     - ``apb_wait_bound``, ``apb_wait_served``
     - abc pdr
     - inductive invariant
     - proved
     - 1 s
   * - amb_mem
     - ``upset_flagged``
     - none (top-level parity tests)
     - smtbmc yices
     - k-induction, k = 10
     - proved
     - 6 s
   * - amb_mem
     - ``written_not_flagged``
     - none (top-level parity tests)
     - smtbmc yices
     - k-induction, k = 10
     - proved
     - 5 s
   * - amb_hs4
     - ``req_held_until_ack``
     - ``hs4_req_held_until_ack``, ``hs4_req_falls_after_ack``
     - abc pdr
     - inductive invariant
     - proved
     - 1 s
   * - amb_hs4
     - ``ack_sampled_after_reset``
     - ``hs4_idle_after_sampled_ack``, ``hs4_req_rises_after_ack_low``
     - abc pdr
     - inductive invariant
     - proved
     - 1 s
   * - amb_seq
     - ``req_held_until_ack``
     - the amb_hs4 assertions
     - abc pdr
     - inductive invariant
     - proved
     - 23 s
   * - amb_seq
     - ``abort_to_idle``
     - none (top-level abort checker)
     - smtbmc yices
     - k-induction, k = 8
     - proved
     - 16 s
   * - amb_seq
     - ``no_hold_after_close``
     - ``loop_no_hold_after_close``, ``loop_committed_never_held``
     - abc pdr
     - inductive invariant
     - proved
     - 243 s
   * - amb_seq
     - ``refusal_quiet``
     - ``seq_refusal_raises_nothing``
     - abc pdr
     - inductive invariant
     - proved
     - 25 s
   * - amb_seq
     - ``no_shift_before_load``
     - ``seq_no_shift_before_load``
     - abc pdr
     - inductive invariant
     - proved
     - 44 s
   * - amb_bisect
     - ``replay_limit``
     - ``bisect_replay_limit``
     - abc pdr
     - inductive invariant
     - proved
     - 60 s
   * - amb_bisect
     - ``answer_in_interval``
     - ``bisect_answer_in_interval``
     - smtbmc yices
     - k-induction, k = 10
     - proved
     - 35 s
   * - amb_bisect
     - ``answer_edge``
     - ``bisect_answer_fails_before_passes``
     - smtbmc yices
     - k-induction, k = 6
     - proved
     - 3 s
   * - amb_bisect
     - ``bounds_narrow``
     - ``bisect_bounds_narrow``, ``bisect_prefix_inside``
     - abc pdr
     - inductive invariant
     - proved
     - 17 s
   * - amb_tp
     - ``enables_follow_table``
     - ``tp_phase_of_pattern``, ``tp_topup_phase_zero``
     - abc pdr
     - inductive invariant
     - proved
     - 23 s
   * - amb_tp
     - ``enables_follow_table_p1``
     - ``tp_phase_of_pattern``, ``tp_topup_phase_zero``
     - abc pdr
     - inductive invariant
     - proved
     - 2 s
   * - amb_ijtag
     - ``no_command_before_capture``
     - ``request_after_scan``
     - abc pdr
     - inductive invariant
     - proved
     - 1 s
   * - amb_ijtag
     - ``one_command_per_update``
     - ``one_request_per_update``, ``request_from_update``
     - abc pdr
     - inductive invariant
     - proved
     - 2 s
   * - amb_tp
     - ``enables_follow_table_p4``
     - ``tp_phase_of_pattern``, ``tp_topup_phase_zero``
     - abc pdr
     - inductive invariant
     - proved
     - 70 s
   * - amb_tp
     - ``switch_rule``
     - ``tp_low_outside_test_mode``, ``tp_switch_at_first_tick``,
       ``tp_low_after_abort``, ``tp_within_phase_masks``
     - abc pdr
     - inductive invariant
     - proved
     - 7 s
   * - amb_tp
     - ``switch_rule_p4``
     - ``tp_low_outside_test_mode``, ``tp_switch_at_first_tick``,
       ``tp_low_after_abort``, ``tp_within_phase_masks``
     - abc pdr
     - inductive invariant
     - proved
     - 68 s
   * - amb_ijtag
     - ``closed_segment_one_bit``
     - ``closed_segment_one_bit``
     - abc pdr
     - inductive invariant
     - proved
     - 1 s
   * - amb_sched
     - ``grant_within_limit``
     - ``grant_within_limit``, ``charged_sum_exact``
     - smtbmc yices
     - k-induction, k = 12
     - proved
     - 11 s
   * - amb_sched
     - ``no_lost_grant``
     - ``grant_falls_by_rule``, ``withdraw_over_limit``, ``granted_sum_exact``
     - smtbmc yices
     - k-induction, k = 12
     - proved
     - 10 s
   * - amb_sched
     - ``no_early_grant``
     - ``grant_rises_after_sync``, ``grant_not_over_limit``,
       ``no_decision_before_hold``
     - abc pdr
     - inductive invariant
     - proved
     - 81 s
   * - amb_sched
     - ``one_grant``
     - ``grant_one_hot``, ``one_decision``
     - abc pdr
     - inductive invariant
     - proved
     - 80 s
   * - amb_sched
     - ``no_stale_grant``
     - ``grant_follows_request``, ``dropped_not_granted``
     - abc pdr
     - inductive invariant
     - proved
     - 2 s
   * - amb_sched_bounded
     - ``charged_within_limit``
     - ``granted_within_limit_after_drop``, ``overcharge_only_ungranted``
     - smtbmc yices
     - BMC, 30 cycles
     - no counterexample
     - 155 s
   * - amb_sched_bounded
     - ``oldest_progress``
     - ``no_idle_decision``, ``order_total``
     - smtbmc yices
     - BMC, 30 cycles
     - no counterexample
     - 31 s

4 Environments and abstractions
===============================

4.1 amb_hold
------------

HOLD and STRIDE are constant and pass the start check, and the harness
drives the pattern loop as the sequencer does: a session start, then loads
with at least one tick each (both passes for a split load), load starts at
least four cycles apart (the shortest load has 16 ticks), and no load after
the final unload or an abort until the next session start. The mask input
is free in every cycle. The harness gives the unit the pattern numbers 0, 1
and "2 or more", which is all that the unit decodes.

The harness keeps a reference CSR built from section 7 of the
specification, the block of HOLD chains at ``((p-1)*STRIDE) mod CHAINS``
during load ``p``. ``held_count`` asserts that a tick of loads 1 to ``P-1``
with no masked chain has exactly HOLD enables low. ``held_dropped`` asserts
that in such a tick every chain of the reference block that is not masked
has its enable low, which drops it at the compactors.
``shift_within_chains`` watches one chain, chosen freely and held for the
trace, counts the loads from load 0 on in which it had no enable in any
tick, and asserts fewer than ``CHAINS``. Because the chain is any one, the
proof covers every chain. Its step assertions state that the unit's CSR and
next block follow the reference and that the watched chain was inside the
reference block in each load it was counted idle, so the rotation
arithmetic of section 7 closes the induction. Top-up sessions are not
covered, because the unit shifts every chain in them.

The start check allows any STRIDE when HOLD is 0. The three proofs above
keep STRIDE between 1 and ``CHAINS-1``, and ``zero_hold_any_stride`` checks
HOLD = 0 with any STRIDE (section 6 of these notes).

4.2 amb_occ
-----------

The configuration is constant and passes the start check (SETTLE at least 1,
one existing group enabled, and checks 18 to 21 when LAUNCH_ON_SHIFT is set).
``scan_on_i``, ``occ_start_i`` and ``abort_i`` are free in every cycle, which
covers more than the sequencer drives. With ``SE_PIPE > 0`` one limit
applies: an ``occ_start_i`` that the unit would take comes only after
``occ_done_o`` of the initial settle or of the last window, as the sequencer
starts a window at the end of a load that follows ``occ_done_o``. The harness
models ``se`` as ``scan_en_o`` delayed by ``SE_PIPE`` cycles, with the tile's
stages low after reset.

``capture_after_settle`` asserts that a stuck-at or launch-on-capture
capture enable is high only while ``se`` is low and has been low for at
least SETTLE cycles. ``abort_quiet`` asserts that from the cycle after
``abort_i`` no capture enable is high until the next ``occ_start_i``, and
that ``occ_done_o`` stays low until ``scan_on_i`` rises again.
``los_launch_edge`` asserts that a launch-on-shift capture enable is high
only in a cycle with ``se`` low after a cycle with ``se`` high, so the
capture follows the launch edge by one cycle, and that it is high on every
enabled group. ``los_settle`` asserts that a launch-on-shift capture enable
is high at least SETTLE cycles after the last fall of ``scan_en_o`` and at
least SETTLE cycles after the last rise of ``se``. The second half follows
from the ``occ_done_o`` handshake: ``scan_en_o`` is high from the state
machine's done until the window starts, at least ``SE_PIPE + 1`` cycles
because ``occ_done_o`` comes ``SE_PIPE`` cycles after that done, and
``SE_PIPE >= SETTLE``. A copy that skips the settle after the rise of
``scan_on_i`` still passes, so the rows of section 5 break the first half.

The proofs leave out the cases listed below.

- ``SE_PIPE = 3``. The stuck-at and launch-on-capture proofs run at 0, 2
  and 4, and the launch-on-shift proofs at 1, 2 and 4, because check 19
  refuses launch-on-shift at 0.
- An ``occ_start_i`` before ``occ_done_o`` with ``SE_PIPE > 0``. It would
  start the next window while the last capture enable is still in the
  delay, and the RTL assertion ``occ_start_when_ready`` flags it in
  simulation.
- Earlier levels of ``scan_en_o`` that the tile's stages keep across a
  reset (section 14). No enable is high in those cycles.
- The bound at the ports, the second cycle after the request, which also
  needs the one-cycle command path of the register file.
- Builds with more than two groups. The unit test runs 1, 2, 3 and 8.

4.3 amb_xmask
-------------

Two copies of the unit share every input except ``scan_out_i``, and the
scan outputs of the copies differ only on chains that are dropped in that
cycle (no shift enable, or set in ``unload_mask_o``). The configuration, the
load and tick controls and the store grants and data are free, and the store
returns data ``MEM_LATENCY`` cycles after each grant. The proof asserts that
the MISR and channel compactor outputs, their valid flags and the interval
end flag are equal in both copies. Its step assertion states that every flop
of the two copies agrees. The unobserved unload of load 0 is left
out, because the copies may differ only on chains with no enable or a mask
bit, not on every chain of load 0.

4.4 amb_decomp
--------------

The configuration is a constant legal top-up configuration with ``C`` of 1
or 2, ``L`` of 16 to 18, one or two loads per interval, one or two intervals
and one to three stream words. Ticks are issued only in the cycle after
``word_ready_o`` and never in or after a flush cycle, as the sequencer
issues them. ``run_i`` and ``abort_i`` are free. The store grants a held
request at any time and returns free data ``MEM_LATENCY`` cycles later.

``no_overflow`` asserts that the buffer never holds more than 8 words and,
for pin sessions, that the words requested and not yet consumed by ticks
never exceed 8 (section 9.3). ``no_underflow`` asserts that every tick finds
a word in the buffer and, for pin sessions, a landed word not yet consumed.
``word_order`` picks one landing word of a pin session and asserts that the
tick that consumes it, counted from the words ahead of it, injects exactly
that word, so a word dropped, repeated or reordered fails it. The buffer
count of the first two proofs is read inside the unit. Word order of a store
stream session is left to the unit test, which checks the injected words of
both sources.

4.5 amb_misr
------------

The signature unload queue is proved with ``SIG_UNLOAD`` set. An
interval-end tick is issued only while ``sig_room_o`` is high, and it reaches
the unit as the last slice of the interval three cycles later (``CHAN_LAT``
of a build up to 256 chains). Other slices, session starts and aborts are
free, and the golden and dump ports are idle. The signature entering the
queue is read from the unit's MISR, whose value is checked against the
reference model in simulation.

``word_order`` picks one word of one queued signature and asserts that the
signature word that leaves in its place in the order of queuing equals it.
``no_extra_word`` asserts that no signature word leaves when no queued word
is due, so no word is repeated. ``no_lost_word`` asserts that in a BIST
session a queued word leaves within two cycles, so none is dropped.
``slice_not_displaced`` asserts that a slice of a top-up session leaves on
``chan_out_o`` in the next cycle as a slice word, so a slice and a signature
word never meet in one cycle. An abort or a session start empties the
queue, as section 9.7 specifies.

4.6 amb_mem_arb
---------------

The client and APB requests are free, but each is held until granted, as
the store clients and the APB side hold them. ``one_grant`` asserts at most
one grant per cycle (the unit serves one bank). ``apb_wait_bound`` asserts
that APB waits at most three cycles (section 10). The APB wait states of a
whole store access (1 to 7) are set by amb_mem around the arbiter and are
not part of this proof.

4.7 amb_mem
-----------

The proofs take amb_mem whole, with its arbiter and the amb_sram_sp
wrappers, at four macros. Each macro is replaced by a model that keeps one
watched row, chosen freely and fixed for the trace, and returns a free value
for every other row. In any cycle without a write to it, the watched word
can be upset by any free mask of its 34 bits. A write in the same cycle
replaces the word, and a read in the upset cycle returns the word before
the upset. The APB and client requests are free, but each is held until
granted or answered, stays inside the store and is low in reset. APB writes
carry free injection bits, and client writes carry none.

The harness calls a watched word clean once a write without injection has
stored it, and upset once when exactly one upset of one bit or two adjacent
bits has hit it since. Every other history leaves its state unknown.
``upset_flagged`` asserts that a read of an upset-once word is flagged, by
the error of an APB answer or, for a client, by data and parity bits that
fail the parity check at the point of use. ``written_not_flagged`` asserts
that a read of a clean word is never flagged. Their step assertion states
that a clean watched word is a codeword and an upset-once word is not, which
makes both proofs inductive.

Upsets of the flops of the read path and larger stores with several macros
per lane are left out. The checks inside the readers are left to the
top-level parity tests.

4.8 amb_seq and amb_hs4
-----------------------

amb_hs4 is proved alone with free ``need_i`` and ``ack_i``, and inside
amb_seq for its three instances. ``req_held_until_ack`` asserts that a
request falls only after its acknowledge has been seen high since it rose.
``ack_sampled_after_reset`` places amb_sync in front, as amb_top does, with
the pin acknowledge free from the first cycle, and asserts that the first
request after the reset rises only once a low acknowledge sampled after the
reset has left the synchronizer. The harness follows the synchronizer's fill
with a shift register of its own.

The amb_seq proof uses a fixed legal configuration (16 ticks, one interval of
one pattern, one seed, one test-point phase, power and quiesce timeouts of
one unit, watchdog off) with TOPUP and the tile-reset timeout free. The proof includes the
submodules of the sequencer (amb_seq_cmd, amb_seq_wait with the three
amb_hs4 instances, amb_seq_check, amb_seq_report with amb_bisect and
amb_seq_loop). Bisect requests and the replay signatures are free as well,
with BISECT_BASE at word 16 so that check 27 passes, except in
``no_hold_after_close``, which took about four times as long with them. A
bisection run then has one-pattern replays (``k = 0``, ``m = 1``), whose load
``E`` is the final unload.
The commands, ``occ_done_i``, the ready inputs, ``misr_idle_i`` and the
signature reports are free. The three acknowledges follow the four-phase
protocol, and the tile acknowledges a reset request within 18 cycles (16 at
the pins plus the two synchronizer cycles). ``abort_to_idle`` asserts that
an abort command that finds a session running, in any state from the
configuration check up to the end of the final unload, is followed by idle
within 63 cycles, and in a bisection run also one that finds the drain of a
replay after which another follows. The command reaches the sequencer one cycle after the
request at the pins, so this is the 64-cycle limit of section 3.6. The power
and quiesce acknowledges do not delay the abort path, so the proof does not
need them high. Its step assertions tie the abort age to the sequencer state
and keep the tile-reset handshake idle during a session.

The proof leaves out aborts started by the watchdog or a grant time-out,
which take the same path after their first cycle, and every other
configuration. The bound has no concurrent assertion in amb_seq, because it
holds only when the tile answers in time. The top-level testbench measures
it at the ports with its abort checker.

``no_hold_after_close`` frees the divider, the capture mode (stuck-at or
launch-on-shift, with SETTLE 1) and SIG_UNLOAD, and leaves the buffered word
count (at most 8, zero exactly when ``word_ready_i`` is low) and the
signature room free in every cycle. It asserts that ``stall_o`` stays low
from ``occ_start``, or from the fall of ``scan_on`` at the end of the final
unload, up to the load's last tick. In LOAD ``stall_o`` reports only held
ticks, so no tick is held back once the capture window or the end of the
session has started (section 4.2). Because the word count and the room may
drop in the proof, it also shows that the committed ticks do not depend on
them.

``refusal_quiet`` sets LAUNCH_ON_SHIFT with DOUBLE_PULSE, STAGGER, SETTLE and
the divider free, under the assumption that check 18, 20 or 21 fails. It
asserts that no request, ``isolate_o``, ``test_mode_o``, ``scan_on``,
``loop_run``, ``occ_start``, tick or ``session_start`` is ever raised. Check
19 fails only with ``SE_PIPE = 0``, where check 20 refuses the same
configurations because SETTLE is at least 1, so it is left to the unit test.
Both proofs keep the one-interval session of the other amb_seq proofs. They
were added after the timed runs of sections 3 and 5, and their times and
broken copies come from a run of the amb_seq proofs and rows alone, one job
at a time.

``no_shift_before_load`` frees the divider, the capture mode, SIG_UNLOAD,
TOPUP and the interval length (one to four patterns, so up to five loads
with the final unload). The harness keeps a flag that is cleared in any
cycle with ``abort_o`` high or ``test_mode_next_o`` low, and is otherwise
set by ``load_start``. It asserts that every tick without the warm-up flag
comes while the flag is set, so after an abort or the end of test mode no
shifting tick reaches the datapath before the first load of the next
session. The flag and the check are those of the assumption under which
the amb_tp miter (``dv/mutants/miter_tp.sv``) proves mutant M140
equivalent, taken on the four outputs of amb_seq that amb_top connects to
amb_tp. Aborts by the watchdog or a grant time-out are left out, as in
``abort_to_idle``, because they mask the loop outputs in the same cycle as
an abort command. The time and the two broken copies of section 5 come
from a run of this proof and its rows alone.

4.9 amb_tp
----------

The harness drives the unit as the sequencer does. A session starts only
while test mode is high, and its loads are issued one at a time with the
pattern numbers 0, 1 and so on up to the final unload (load ``P``). Each load
waits for the first shifting tick of the load before it, and ticks come from
the cycle after a load is issued until the session ends. Warm-up ticks come
only in a top-up session, before the first shifting tick of a load other
than the final unload. The test-mode level, the abort and the timing of
every session start, load and tick are otherwise free, which covers more
than the sequencer drives. The shortest spacings allowed are one cycle from
the issue of a load to its first tick and one cycle from that tick to the
next issue. ``P`` is 1 to 16, and the phase table is any table that passes
check 22, held while test mode is high and free between sessions. Table
entries at or above ``PHASES`` and mask bits at or above ``TP_CTRL`` and
``TP_OBS`` change freely in every cycle, so a unit that read them would fail.

The harness keeps a reference of the enables from section 17.2 of the
specification. It finds the phase of a pattern by comparing the pattern
with every start in use, takes that phase's masks at the first shifting
tick of loads 0 to ``P-1`` (phase 0 in a top-up session), keeps them through
the final unload, and clears them after an abort or when test mode falls.
``enables_follow_table`` asserts that both outputs equal the reference in
every cycle. ``switch_rule`` asserts the switching rule alone: the enables
are zero while test mode is low, they change only in the cycle after a
first shifting tick, the cycle after an abort or the cycle in which test
mode falls, and they are always zero or the masks of one phase in use.

The proofs leave out ``PHASES = 2`` and other widths of the masks. Sessions
are limited to 16 patterns, with the upper bits of the pattern numbers and
starts zero, and the reseed and interval-end flags of the loads, which only
feed cover points, are free.

4.10 amb_ijtag
--------------

The proofs take in amb_tck_edge, the synchronizer and TCK edge front end
that the client shares with the TDR. Every input of the client is free in
every cycle, and ``rst_ni`` is low in the first cycle only, so client
resets, TCK edges and enables arrive in any order and at any spacing. The register block is modelled by its contract
alone: ``done`` is raised only while a request is held. The harness keeps its
own two-flop view of the inputs with edge detection, as section 18.3 of the
specification states it, and takes select and the enables from the sample
that goes with the last high TCK sample. ``no_command_before_capture``
asserts that a request rises only when that view has seen a capture and then
a shift since the last update or client reset.
``one_command_per_update`` asserts that a request rises only in the cycle
after a synchronized update, so one update gives at most one command.

``closed_segment_one_bit`` is checked at the ports, with the network around
the client modelled as section 18.3 requires: every TCK level lasts at least
two cycles, the scan input changes only while TCK is high (the segment ahead
changes it right after its rising edge), and select and the enables change
only in the cycle of a rising edge. When a rising edge shifts the closed
segment, the harness takes the scan input as it was at that edge and asserts
that ``ijtag_so_o`` holds it at the next rising edge, where the segment after
the client takes it. The SIB state is read inside the unit in the cycle in
which it acts on the edge, and a client reset between the two edges ends the
check. A lost or a borrowed bit fails it. The proof works in whole
``clk_i`` cycles, so the sampling window of section 18.3 is covered by the
unit test, which delays each TCK edge at the client by up to 200 ps.

4.11 amb_bisect
---------------

The harness drives the unit as the sequencer does. A run is accepted only
while no run is busy, its search starts once, and its replays come one at a
time, each answered at most once and only after the verdict of the one
before has settled. The answers are free pass and fail bits, so the proofs
hold for any sequence of answers, monotonic or not. A stop with a cause of
refused, aborted or timeout may come at any point of a run, and the post
comes after the stop or once the search is complete. ``I`` is free from 1
to 12 and ``k`` from 0 to 255, both stable, and a replay is answered no
earlier than eight cycles after the search, because every replay shifts at
least one load of 16 ticks.

``replay_limit`` counts the replays begun since the search and asserts that
there are never more than ``1 + ceil(log2 I)``, a limit that the harness
computes on its own. ``answer_in_interval`` asserts that a posted found
result holds the pattern ``k*I + hi - 1`` with ``1 <= hi <= I``, the harness
computing ``k*I`` by multiplication. Its step assertions keep the
shift-and-add product ready eight cycles after the search and the bounds in
order. ``answer_edge`` records every answer by prefix and asserts that the
``hi`` of a found result was answered fail and ``hi - 1`` pass (or ``hi`` is
1), and that prefix ``I`` was answered pass when the cause is not
reproduced. The two proofs together give the rule of section 19.4 on the
result registers. ``bounds_narrow`` asserts that the distance between the
bounds shrinks with every verdict.

The signature recorded for ``hi``, the replay count, the clear and the
cause of a stop are not in these proofs. The unit test
``dv/unit/amb_bisect`` checks them, and the pattern again at the full
widths, against a search of its own with random answers at ``MISR_W`` of 16,
64 and 128.

4.12 amb_sched
--------------

The scheduler is checked at its ports, with amb_sched whole, its
synchronizers included, and numbers that cite the Amble-LBIST Power
Scheduler Specification. Each of the two tiles follows the rules of an
instance: its cost settles a cycle before its request rises and holds while
the request is high, its active level is high only with its request and
rises only in the cycle after a cycle with its grant high, it falls within 2
cycles of the grant falling (``PAUSE``), and a new request rises only after
the tile has been idle for ``S + 2N + HOLD`` cycles, so that the scheduler
has released its last charge and takes requests in the order in which they
rise. Costs run from 0 to 7, 7 being over the limit, and the budget from 0
to 15, because the solvers do not finish on 8-bit costs and a 13-bit budget.
CAP keeps its reset value, so the limit is the budget two cycles late. A
tile draws its cost while its grant or its active level is high at the
ports.

``grant_within_limit`` checks that at every rising grant the cost plus the
draw of the cycle of the decision is within that cycle's limit.
``no_lost_grant`` checks that a grant falls while its synchronized request
is still high only when the granted costs exceed the limit (a withdrawal).
``no_early_grant`` checks that a grant rises only after its request has
been high at the port ``S + 1`` and ``S + 2`` cycles before, and never for
a cost above ``COST_LIMIT``. ``one_grant`` checks that at most one grant
rises per cycle. ``no_stale_grant`` lets a request fall and rise again at
any time and checks that a grant never stays high across a low and then
high level of its synchronized request, so a returning request is never
served by the grant of the one before it. The step assertions of the two proofs by induction state
that the synchronizers hold the last ``S`` port values, that the running
sums equal the sums over the marks, that the recorded costs are the tiles'
costs, that the age and grant orders are total, that the settings equal
their written values, and that once decisions run every tile active at its
port or inside its synchronizer is charged.

``charged_within_limit`` checks that the draw is within the limit whenever
the limit has not fallen for ``T_over`` cycles, here (4N + 2) + max(HOLD,
PAUSE + S) = 14, with reset counted as a fall. ``oldest_progress`` checks
that the oldest waiting request that fits the draw is granted within
``S + 2N + S + 6`` = 14 cycles. Neither was proved complete. ``abc pdr``
ran past seven minutes without an invariant, and an induction on the
counters needs invariants that were not written, so both are bounded
proofs by BMC to 30 cycles from reset, with the step assertions of the
proofs by induction checked alongside. That depth covers the six cycles of
the APB writes, the hold after reset, a grant, a drop and the 14-cycle
window, but no scenario longer than 30 cycles.

5 Fault injection
=================

Every proof but three was run against a copy of the RTL with one line
changed, and each of them failed with a counterexample of its own property.
The changes are listed below, as kept in ``dv/formal/mutants.tsv`` and rerun by
``make formal-mutants`` (1 min 11 s before the launch-on-shift rows were
added, 35 s for the twelve amb_occ rows alone, 8 s for the three amb_tp
rows alone, 11 s for the four amb_ijtag rows alone 26 s for the two
``no_shift_before_load`` rows alone and 5 s for the two amb_mem rows
alone). A copy that ignores an abort in the
drain between replays fails ``abort_to_idle`` only after about 120 cycles,
and its BMC reached step 96 of 130 in the 900 s limit, so it has no row.
``zero_hold_any_stride`` has no row, because it was first run against the
RTL before the fix of section 6 and failed there. The amb_tp proofs
``enables_follow_table_p1`` and ``switch_rule_p4`` have no row, so they have
not been shown to fail on a broken copy. Their properties are those of
``enables_follow_table`` and ``switch_rule`` at another phase count.

.. list-table::
   :header-rows: 1

   * - Unit
     - Property
     - File
     - Old text
     - New text
     - BMC depth
     - Result
   * - amb_hold
     - ``shift_within_chains``
     - amb_hold.sv
     - ``assign wrapped_start = (start_sum >= CHAIN_COUNT) ? start_sum - CHAIN_COUNT : start_sum;``
     - ``assign wrapped_start = start_q;``
     - 60
     - fails ``shift_within_chains``
   * - amb_hold
     - ``shift_within_chains_c13``
     - amb_hold.sv
     - ``assign wrapped_start = (start_sum >= CHAIN_COUNT) ? start_sum - CHAIN_COUNT : start_sum;``
     - ``assign wrapped_start = start_q;``
     - 70
     - fails ``shift_within_chains``
   * - amb_hold
     - ``held_count``
     - amb_hold.sv
     - ``assign next_end_d   = next_wrap_d ? end_sum - CHAIN_COUNT : end_sum;``
     - ``assign next_end_d   = next_wrap_d ? end_sum - CHAIN_COUNT : end_sum + 1'b1;``
     - 30
     - fails ``held_count``
   * - amb_hold
     - ``held_dropped``
     - amb_hold.sv
     - ``SHIFT_HOLD:  shift_en_d = ~csr_q | unload_mask_i;``
     - ``SHIFT_HOLD:  shift_en_d = ~{csr_q[0], csr_q[CHAINS-1:1]} | unload_mask_i;``
     - 30
     - fails ``held_dropped``
   * - amb_occ
     - ``capture_after_settle``
     - amb_occ.sv
     - ``step_settle_off = '{state: OCC_SETTLE_OFF, count: cfg_i.settle - ONE};``
     - ``step_settle_off = step_pulse;``
     - -
     - fails ``capture_after_settle``
   * - amb_occ
     - ``abort_quiet``
     - amb_occ.sv
     - ``if (abort_i || !scan_on_i) begin``
     - ``if (!scan_on_i) begin``
     - -
     - fails ``abort_quiet``
   * - amb_occ
     - ``capture_after_settle_p2``
     - amb_occ.sv
     - ``assign capture_en_o = capture_delay_q[SE_PIPE-1];``
     - ``assign capture_en_o = capture_delay_q[0];``
     - -
     - fails ``capture_after_settle``
   * - amb_occ
     - ``capture_after_settle_p4``
     - amb_occ.sv
     - ``assign capture_en_o = capture_delay_q[SE_PIPE-1];``
     - ``assign capture_en_o = capture_delay_q[0];``
     - -
     - fails ``capture_after_settle``
   * - amb_occ
     - ``abort_quiet_p2``
     - amb_occ.sv
     - ``if (abort_i || !scan_on_i) begin``
     - ``if (!scan_on_i) begin``
     - -
     - fails ``abort_quiet``
   * - amb_occ
     - ``abort_quiet_p4``
     - amb_occ.sv
     - ``if (abort_i || !scan_on_i) begin``
     - ``if (!scan_on_i) begin``
     - -
     - fails ``abort_quiet``
   * - amb_occ
     - ``los_launch_edge_p1``
     - amb_occ.sv
     - ``step_d      = cfg_i.launch_on_shift ? step_pulse : step_settle_off;``
     - ``step_d      = step_settle_off;``
     - -
     - fails ``los_launch_edge``
   * - amb_occ
     - ``los_launch_edge_p2``
     - amb_occ.sv
     - ``step_d      = cfg_i.launch_on_shift ? step_pulse : step_settle_off;``
     - ``step_d      = step_settle_off;``
     - -
     - fails ``los_launch_edge``
   * - amb_occ
     - ``los_launch_edge_p4``
     - amb_occ.sv
     - ``step_d      = cfg_i.launch_on_shift ? step_pulse : step_settle_off;``
     - ``step_d      = step_settle_off;``
     - -
     - fails ``los_launch_edge``
   * - amb_occ
     - ``los_settle_p1``
     - amb_occ.sv
     - ``assign scan_en_d    = step_d.state inside {OCC_SETTLE_ON, OCC_DONE, OCC_SCAN};``
     - ``assign scan_en_d    = step_d.state inside {OCC_SETTLE_ON, OCC_DONE, OCC_SCAN, OCC_PULSE};``
     - -
     - fails ``los_settle``
   * - amb_occ
     - ``los_settle_p2``
     - amb_occ.sv
     - ``assign capture_en_o = capture_delay_q[SE_PIPE-1];``
     - ``assign capture_en_o = capture_delay_q[0];``
     - -
     - fails ``los_settle``
   * - amb_occ
     - ``los_settle_p4``
     - amb_occ.sv
     - ``assign scan_en_d    = step_d.state inside {OCC_SETTLE_ON, OCC_DONE, OCC_SCAN};``
     - ``assign scan_en_d    = step_d.state inside {OCC_SETTLE_ON, OCC_DONE, OCC_SCAN, OCC_PULSE};``
     - -
     - fails ``los_settle``
   * - amb_xmask
     - ``dropped_chain_unseen``
     - amb_xmask.sv
     - ``if (sample) slice_q <= scan_out_i & chain_shift_en_i & ~unload_q;``
     - ``if (sample) slice_q <= scan_out_i & chain_shift_en_i;``
     - 20
     - fails ``dropped_chain_unseen``
   * - amb_decomp
     - ``no_overflow``
     - amb_decomp.sv
     - ``(ahead_q < COUNT_BITS'(DEPTH));``
     - ``(ahead_q <= COUNT_BITS'(DEPTH));``
     - -
     - fails ``no_overflow``
   * - amb_decomp
     - ``no_underflow``
     - amb_decomp.sv
     - ``assign word_ready_o = (count_q + COUNT_BITS'(landing)) > COUNT_BITS'(pop);``
     - ``assign word_ready_o = (count_q + COUNT_BITS'(landing)) >= COUNT_BITS'(pop);``
     - -
     - fails ``no_underflow``
   * - amb_decomp
     - ``word_order``
     - amb_decomp.sv
     - ``assign write_index = INDEX_BITS'(pop ? count_q - 1'b1 : count_q);``
     - ``assign write_index = INDEX_BITS'(count_q);``
     - -
     - fails ``word_order``
   * - amb_misr
     - ``word_order``
     - amb_misr.sv
     - ``assign head          = UNLOAD_W'(entry_q[read_ptr_q]);``
     - ``assign head          = UNLOAD_W'(entry_q[write_ptr_q]);``
     - -
     - fails ``word_order``
   * - amb_misr
     - ``no_extra_word``
     - amb_misr.sv
     - ``if (free) entry_valid_d[read_ptr_q] = 1'b0;``
     - ``if (free && word_q == '0) entry_valid_d[read_ptr_q] = 1'b0;``
     - -
     - fails ``no_extra_word``
   * - amb_misr
     - ``no_lost_word``
     - amb_misr.sv
     - ``if (take) entry_valid_d[write_ptr_q] = 1'b1;``
     - ``if (take && write_ptr_q) entry_valid_d[write_ptr_q] = 1'b1;``
     - -
     - fails ``no_lost_word``
   * - amb_misr
     - ``slice_not_displaced``
     - amb_misr.sv
     - ``assign send          = head_valid && !slice_present && !stopped``
     - ``assign send          = head_valid && !stopped``
     - -
     - fails ``slice_not_displaced``
   * - amb_mem_arb
     - ``one_grant``
     - amb_mem_arb.sv
     - ``assign client_gnt_o = (apb_valid_i && apb_urgent) ? '0 : first_client;``
     - ``assign client_gnt_o = first_client;``
     - -
     - fails ``one_grant``
   * - amb_mem_arb
     - ``apb_wait_bound``
     - amb_mem_arb.sv
     - ``assign apb_gnt_o    = apb_valid_i && (apb_urgent || client_valid_i == '0);``
     - ``assign apb_gnt_o    = apb_valid_i && client_valid_i == '0;``
     - -
     - fails ``apb_wait_bound``
   * - amb_mem
     - ``upset_flagged``
     - amb_mem.sv
     - ``assign lane_fail[b][l]          = lane_parity(read_data) != read_parity;``
     - ``assign lane_fail[b][l]          = ((lane_parity(read_data) ^ read_parity) & 2'b01) != '0;``
     - 10
     - fails ``upset_flagged``
   * - amb_mem
     - ``written_not_flagged``
     - amb_mem.sv
     - ``store_parity(client_req_i[c][b].wdata) : '0);``
     - ``store_parity(client_req_i[c][b].wdata) ^ {2{apb_store_req_i.inject}} : '0);``
     - 10
     - fails ``written_not_flagged``
   * - amb_hs4
     - ``req_held_until_ack``
     - amb_hs4.sv
     - ``if (ack_i) begin``
     - ``if (ack_i || !need_i) begin``
     - -
     - fails ``req_held_until_ack``
   * - amb_hs4
     - ``ack_sampled_after_reset``
     - amb_hs4.sv
     - ``if (ack_sampled && !ack_i) begin``
     - ``if (!ack_i) begin`` (the release 1.5 RTL)
     - 20
     - fails ``ack_sampled_after_reset``
   * - amb_seq
     - ``req_held_until_ack``
     - amb_hs4.sv
     - ``if (ack_i) begin``
     - ``if (ack_i || !need_i) begin``
     - -
     - fails ``req_held_until_ack``
   * - amb_seq
     - ``abort_to_idle``
     - amb_seq.sv
     - ``if (reset_acked) begin``
     - ``if (reset_acked && wait_hit) begin``
     - 90
     - fails ``abort_to_idle``
   * - amb_seq
     - ``no_hold_after_close``
     - amb_seq_loop.sv
     - ``assign fire     = due && (committed_q || (word_ok && room_ok));``
     - ``assign fire     = due && word_ok && room_ok;``
     - -
     - fails ``no_hold_after_close``
   * - amb_seq
     - ``refusal_quiet``
     - amb_seq_check.sv
     - ``check_fail_d[CHECK_LOS_STAGGER] = cfg_i.launch_on_shift && cfg_i.stagger;``
     - ``check_fail_d[CHECK_LOS_STAGGER] = 1'b0;``
     - -
     - fails ``refusal_quiet``
   * - amb_seq
     - ``no_shift_before_load``
     - amb_seq_loop.sv
     - ``port_tick_o              = '0;``
     - ``port_tick_o              = tick_q;``
     - -
     - fails ``no_shift_before_load``
   * - amb_seq
     - ``no_shift_before_load``
     - amb_seq_loop.sv
     - ``if (stop_i || clear_i) begin`` (first)
     - ``if (clear_i) begin``
     - -
     - fails ``no_shift_before_load``
   * - amb_seq
     - ``abort_to_idle``
     - amb_seq_cmd.sv
     - ``assign abort_o         = cmd_i.abort || (checking_i && abort_held_q);``
     - ``assign abort_o         = checking_i && abort_held_q;``
     - 80
     - fails ``abort_to_idle``
   * - amb_bisect
     - ``replay_limit``
     - amb_bisect.sv
     - ``assign mid      = PREFIX_W'((lo_d + hi_d) >> 1);``
     - ``assign mid      = PREFIX_W'(lo_d + 1'b1);``
     - -
     - fails ``replay_limit``
   * - amb_bisect
     - ``answer_in_interval``
     - amb_bisect.sv
     - ``result_q.pattern   <= base_q + PATTERN_W'(hi_q) - PATTERN_W'(1);``
     - ``result_q.pattern   <= base_q + PATTERN_W'(hi_q);``
     - 24
     - fails ``answer_in_interval``
   * - amb_bisect
     - ``answer_edge``
     - amb_bisect.sv
     - ``if (judge && fail) begin``
     - ``if (judge && !fail) begin``
     - 24
     - fails ``answer_edge``
   * - amb_bisect
     - ``bounds_narrow``
     - amb_bisect.sv
     - ``assign mid      = PREFIX_W'((lo_d + hi_d) >> 1);``
     - ``assign mid      = PREFIX_W'(hi_d);``
     - -
     - fails ``bounds_narrow``
   * - amb_tp
     - ``enables_follow_table``
     - amb_tp.sv
     - ``phase_d = next_phase;``
     - ``phase_d = phase_q;``
     - -
     - fails ``enables_follow_table``
   * - amb_tp
     - ``enables_follow_table_p4``
     - amb_tp.sv
     - ``assign first_tick = armed_q && tick_i.tick && !tick_i.warmup;``
     - ``assign first_tick = armed_q && tick_i.tick;``
     - -
     - fails ``enables_follow_table``
   * - amb_tp
     - ``switch_rule``
     - amb_tp.sv
     - ``if (abort_i || !test_mode_next_i) begin`` (second)
     - ``if (abort_i) begin``
     - -
     - fails ``switch_rule``
   * - amb_ijtag
     - ``no_command_before_capture``
     - amb_ijtag.sv
     - ``shifted_d = captured_q;``
     - ``shifted_d = 1'b1;``
     - -
     - fails ``no_command_before_capture``
   * - amb_ijtag
     - ``no_command_before_capture``
     - amb_ijtag.sv
     - ``if (tck_fall && control.update) begin``
     - ``if (1'b0) begin``
     - -
     - fails ``no_command_before_capture``
   * - amb_ijtag
     - ``one_command_per_update``
     - amb_tck_edge.sv
     - ``assign fall_o = primed_q[SYNC_STAGES] && !tck_sync && tck_q;``
     - ``assign fall_o = primed_q[SYNC_STAGES] && !tck_sync;``
     - -
     - fails ``one_command_per_update``
   * - amb_ijtag
     - ``closed_segment_one_bit``
     - amb_ijtag.sv
     - ``si: 1'b1,``
     - ``si: 1'b0,``
     - -
     - fails ``closed_segment_one_bit``
   * - amb_sched
     - ``grant_within_limit``
     - amb_sched_core.sv
     - ``assign headroom = {1'b0, limit_i} - {1'b0, charged_sum_q};``
     - ``assign headroom = {1'b0, limit_i};``
     - 30
     - fails ``grant_within_limit``
   * - amb_sched
     - ``no_lost_grant``
     - amb_sched_core.sv
     - ``assign withdraw_due = !barred && over_granted && need_drop == '0;``
     - ``assign withdraw_due = !barred && need_drop == '0;``
     - 30
     - fails ``no_lost_grant``
   * - amb_sched
     - ``no_early_grant``
     - amb_sched.sv
     - ``.req_i        (req_sync),``
     - ``.req_i        (tile_req_i),``
     - 30
     - fails ``no_early_grant``
   * - amb_sched
     - ``one_grant``
     - amb_sched_core.sv
     - ``winner[t] = eligible[t] && (eligible & older_by[t]) == '0;``
     - ``winner[t] = eligible[t];``
     - 30
     - fails ``one_grant``
   * - amb_sched
     - ``no_stale_grant``
     - amb_sched_core.sv
     - ``grant_q     <= (grant_q & req_i & ~withdraw_pick) | grant_pick;``
     - ``grant_q     <= (grant_q & ~drop_pick & ~withdraw_pick) | grant_pick;``
     - 30
     - fails ``no_stale_grant``
   * - amb_sched_bounded
     - ``charged_within_limit``
     - amb_sched_core.sv
     - ``assign withdraw_pick = withdraw_due ? newest : '0;``
     - ``assign withdraw_pick = '0;``
     - -
     - fails ``charged_within_limit``
   * - amb_sched_bounded
     - ``oldest_progress``
     - amb_sched_core.sv
     - ``assign need_charge = charged_q ^ (grant_q | dropped_q | active_i | holding);``
     - ``assign need_charge = ~charged_q & (grant_q | dropped_q | active_i | holding);``
     - -
     - fails ``step_costs`` first (charges never end, so a new request is recorded against the old charge)

6 Findings
==========

The proofs found one fault, listed below with its counterexample. It was
fixed in amb_hold, which now keeps the empty block at chain 0 when HOLD is
0, and ``zero_hold_any_stride`` then passed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Failing case
     - Effect
     - Fix
   * - amb_hold
     - HOLD = 0 with a STRIDE above ``CHAINS`` passes the start check
       (check 2 limits STRIDE only when HOLD > 0). The next block start is
       reduced by one subtraction of ``CHAINS``, so it grows until it leaves
       the chain range. With ``CHAINS = 8`` and STRIDE = 39 it is 31 at
       once, the block end wraps to 23, and the decode sets every CSR bit
       from load 2 on.
     - Once the start has left the range, chains are held in a session
       that should hold none (every chain in the counterexample), so the
       signatures are wrong.
     - The rotation keeps the start at chain 0 while HOLD is 0.

The amb_seq harness left the session cost at 0 until release 2.1, so
configuration check 23 refused every start and its proofs held without a
session ever reaching ``isolate_o``. Its fault-injection rows survived on
that harness. The harness now sets a cost of 1, every amb_seq row of the
fault-injection table is killed, and the five amb_seq proofs pass.

Writing the harness of amb_sched showed that a tile may start a load on a
grant that the scheduler has just withdrawn, because the withdrawal reaches
the tile through its synchronizer, and that the scheduler then released the
charge before the active level had passed its own synchronizer. The
scheduler now holds a withdrawn tile's charge for HOLD cycles.

Writing the harness of amb_seq also showed that the sequencer acted on an
abort in the drain after the final unload, which section 3.6 of the
specification ignores as part of the closing steps. The sequencer now
ignores an abort or the watchdog there, and the amb_seq unit test expects
that.

