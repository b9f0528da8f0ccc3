.. ===========================================================================
.. interface.rst : Amble-LBIST interface specification
.. ===========================================================================

=====================================
Amble-LBIST Interface Specification
=====================================

1 Design
========

Amble-LBIST is a logic BIST and scan-compression controller that sits beside
one CPU cluster or accelerator tile and tests the tile's scan chains. It runs
in one clock, ``clk_i`` (320 MHz, the tile's capture clock), with one
asynchronous active-low reset, ``rst_ni``, whose deassertion is synchronous to
``clk_i``. There is no other clock domain. Handshake inputs from other
domains and the TAP's test-data-register signals pass through two-flop
synchronizers.

A session is either a BIST session or a top-up session. A BIST session drives
pseudo-random patterns from a ring generator through a phase shifter and the
low-toggle shaper into the chains, holds a rotating fraction of the chains
during shift, compacts the responses into a MISR and compares one signature
per interval with a golden value from the store. A top-up session injects
deterministic channel data into the ring, which then works as a
continuous-flow decompressor. Shift runs at 320, 160, 80 or 40 MHz because a
shift tick is issued every 1, 2, 4 or 8 cycles (the divider ``d``).

The store and the programming registers carry parity, so that an upset in a
word or a setting that a session trusts ends the session as a controller
error rather than as a pass or a fail (section 20).

1.1 Parameters
--------------

The block parameters are listed below. Every parameter is tested at both ends
of its range.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``CHAINS``
     - 8 to 1,024
     - 256
     - scan chains
   * - ``MAX_LEN``
     - 16 to 4,096
     - 512
     - longest chain the build supports
   * - ``PRPG_W``
     - 24 to 128
     - 64
     - ring generator cells
   * - ``MISR_W``
     - 16 to 128
     - 64
     - MISR cells
   * - ``GROUPS``
     - 1 to 8
     - 8
     - capture groups
   * - ``CHANNELS``
     - 1 to 16
     - 8
     - tester channels
   * - ``SEEDS``
     - 1 to 256
     - 64
     - seeds the store region may hold
   * - ``INTERVALS``
     - 1 to 256
     - 64
     - intervals, goldens and dumped signatures
   * - ``STORE_WORDS``
     - 512, 1,024, 2,048, 4,096
     - 512
     - 64-bit store words
   * - ``GROUP_FIRST_CHAIN``
     - ascending, group 0 at chain 0
     - ``even_group_first``
     - first chain of each capture group
   * - ``SE_PIPE``
     - 0 to 4
     - 2
     - scan-enable pipeline stages in the tile (section 2.1)
   * - ``PHASES``
     - 1 to 8
     - 4
     - test-point phases of a BIST session (section 17)
   * - ``TP_CTRL``
     - 1 to 64
     - 16
     - control-point enables of the tile
   * - ``TP_OBS``
     - 1 to 64
     - 16
     - observe-point enables of the tile
   * - ``PWR_LIMIT``
     - 1 to 255
     - 255
     - largest session cost in budget units (section 2.2)

Capture groups are contiguous ranges of chains. Group ``g`` covers chains
``GROUP_FIRST_CHAIN[g]`` up to ``GROUP_FIRST_CHAIN[g+1]-1`` (the last group up
to ``CHAINS-1``). The default split puts group ``g`` at chain
``floor(g*CHAINS/GROUPS)``. A group may hold one chain.

2 Ports
=======

All outputs leave flops. Every input is synchronous to ``clk_i`` except the
three handshake acknowledges, the TDR inputs and the 1687 client inputs,
which are synchronized inside the block. The port list of ``amb_top`` is given below.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, 320 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 ready and error
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``tck_i``, ``tdi_i``
     - in
     - 1
     - TAP clock and serial data, oversampled
   * - ``tdr_select_i``
     - in
     - 1
     - the TAP has selected this TDR
   * - ``capture_dr_i``, ``shift_dr_i``, ``update_dr_i``
     - in
     - 1
     - TAP controller states, TCK domain
   * - ``tap_reset_i``
     - in
     - 1
     - TAP in Test-Logic-Reset, active high
   * - ``tdo_o``
     - out
     - 1
     - TDR serial output
   * - ``ijtag_tck_i``
     - in
     - 1
     - 1687 network clock (TCK), oversampled
   * - ``ijtag_reset_ni``
     - in
     - 1
     - 1687 network reset, active low, clears the client alone
   * - ``ijtag_select_i``
     - in
     - 1
     - the network has selected the client's segment
   * - ``ijtag_capture_en_i``, ``ijtag_shift_en_i``, ``ijtag_update_en_i``
     - in
     - 1
     - 1687 capture, shift and update enables, TCK domain
   * - ``ijtag_si_i``
     - in
     - 1
     - 1687 scan input
   * - ``ijtag_so_o``
     - out
     - 1
     - 1687 scan output (section 18)
   * - ``quiesce_req_o``, ``quiesce_ack_i``
     - out, in
     - 1
     - tile quiesce handshake, 4-phase
   * - ``isolate_o``
     - out
     - 1
     - tile isolated from the SoC
   * - ``test_mode_o``
     - out
     - 1
     - tile in scan test mode
   * - ``tile_reset_req_o``, ``tile_reset_ack_i``
     - out, in
     - 1
     - post-test tile reset handshake, 4-phase
   * - ``pwr_req_o``, ``pwr_grant_i``
     - out, in
     - 1
     - test-power request to the PMU, 4-phase
   * - ``pwr_units_o``
     - out
     - 8
     - cost of the requested session in budget units (section 2.2)
   * - ``pwr_active_o``
     - out
     - 1
     - the session may shift or capture (section 2.2)
   * - ``scan_en_o``
     - out
     - 1
     - scan enable of every chain, ``SE_PIPE`` cycles ahead of the scan cells
   * - ``scan_in_o``
     - out
     - ``CHAINS``
     - chain scan inputs
   * - ``scan_out_i``
     - in
     - ``CHAINS``
     - chain scan outputs
   * - ``chain_shift_en_o``
     - out
     - ``CHAINS``
     - per-chain shift clock enable
   * - ``capture_en_o``
     - out
     - ``GROUPS``
     - per-group capture clock enable
   * - ``tp_ctrl_en_o``
     - out
     - ``TP_CTRL``
     - control-point enables of the tile (section 17)
   * - ``tp_obs_en_o``
     - out
     - ``TP_OBS``
     - observe-point enables of the tile (section 17)
   * - ``chan_in_i``
     - in
     - ``CHANNELS``
     - tester channel data
   * - ``chan_in_req_o``
     - out
     - 1
     - a channel word is sampled two cycles later
   * - ``chan_out_o``
     - out
     - ``CHANNELS``
     - channel compactor output or signature word
   * - ``chan_out_valid_o``
     - out
     - 1
     - ``chan_out_o`` holds a word
   * - ``chan_sig_o``
     - out
     - 1
     - the word on ``chan_out_o`` is part of a signature
   * - ``sm_start_i``, ``sm_abort_i``
     - in
     - 1
     - safety-manager requests, acted on at a rising level
   * - ``sm_busy_o``
     - out
     - 1
     - a session is in progress
   * - ``sm_done_o``
     - out
     - 1
     - a result is posted
   * - ``sm_pass_o``, ``sm_fail_o``, ``sm_error_o``
     - out
     - 1
     - result of the last session
   * - ``sm_fail_interval_o``
     - out
     - 8
     - first failing interval of the last session
   * - ``sm_source_o``
     - out
     - 3
     - start source of the last session (codes of ``STATUS.source``)
   * - ``sm_refused_o``
     - out
     - 1
     - one-cycle pulse when an ``sm_start_i`` is refused
   * - ``irq_o``
     - out
     - 1
     - interrupt, level

2.1 Integration rule
--------------------

The tile ORs ``chain_shift_en_o[c]`` with ``capture_en_o[group(c)]`` into the
enable of the clock gate of chain ``c``. ``scan_en_o`` passes through
``SE_PIPE`` flops in the tile, clocked by the ungated ``clk_i``, and then
selects the scan path in every scan cell, so that the last hop switches
within one cycle. The scan enable at the scan cells, called ``se`` in this
specification, is ``scan_en_o`` delayed by ``SE_PIPE`` cycles (``se`` is
``scan_en_o`` when ``SE_PIPE`` is 0). The shift and capture enables are not
delayed. A chain therefore shifts at a clock edge when its shift enable was
high in the cycle ending at that edge and ``se`` was high, and captures when
its group's capture enable was high and ``se`` was low.

The block drives ``scan_en_o`` ``SE_PIPE`` cycles ahead of the level that
``se`` must have. Every rule of sections 3 and 4 that names ``se`` therefore
holds at the scan cells for every ``SE_PIPE``, the capture windows of
stuck-at and launch-on-capture are the same at ``se`` for every ``SE_PIPE``,
and the per-pattern overhead does not depend on ``SE_PIPE``. The timing of
the last stage's hop is the tile's and is covered by its timing analysis.

``rst_ni`` clears every output, so the SoC must reset the tile together
with the block.

The synchronous ports are timed against neighbours on the same clock tree,
balanced to the block's flops. An input may change no earlier than the clock
edge at those flops, and an output holds its value for at least 30 ps after
it.

2.2 Power cost and activity
---------------------------

Two outputs let a power scheduler share one budget among several
instances. ``pwr_units_o`` carries the cost of the session that requests
power, in budget units, taken from the shadowed PWR_UNITS field of the
POWER register. ``pwr_active_o`` is high while the session can shift or
capture. A scheduler charges a tile while its grant or ``pwr_active_o`` is
high, so a tile that shifts on after its grant is withdrawn stays charged
until it pauses. Both outputs leave flops and are zero while ``rst_ni`` is
low. Integration sets ``PWR_LIMIT`` to the scheduler's cost limit, because
the configuration check refuses a larger cost (section 3.5).

``pwr_grant_i`` passes through a two-flop synchronizer, so the sequencer
sees it two cycles after the port. ``pwr_units_o`` is loaded at the clock
edge that ends a cycle in which the sequencer is in HS_WAIT or PWR_WAIT
(section 11.3), ``pwr_req_o`` is low and the synchronized grant is low. At
the ports this gives the following rules:

- ``pwr_units_o`` holds the session's PWR_UNITS in the cycle before
  ``pwr_req_o`` rises and in every later cycle until the power handshake
  of that request is complete (``pwr_req_o`` low and ``pwr_grant_i`` seen
  low through the synchronizer, section 3.3). This includes a handshake
  that completes in the background after the session has ended.
- It changes only in a cycle in which ``pwr_req_o`` is low and the last
  power handshake is complete, and only after a start that has passed the
  configuration check. A refused start leaves it unchanged. A session that
  ends at step 3 before ``pwr_req_o`` rises (``ERR_HANDSHAKE_BUSY``, an
  abort, the watchdog or a shadow parity error) may already have changed
  it.

The sequencer checks the synchronized grant before every load (section
3.6), two cycles before the first tick of that load would come. After a
capture window, and after the settle that precedes load 0, this is the
first of the two boundary cycles of the tables of section 4.3. While the
next load waits for a late prefetch it is every cycle of that wait. The cycles of ``pwr_active_o`` are listed below.

.. list-table::
   :header-rows: 1

   * - Event
     - ``pwr_active_o``
   * - first tick of load 0, or of the first load after a pause
     - rises in the cycle of that tick (section 4.2), which in a top-up
       load is its first warm-up tick and shows no shift enable
   * - loads, capture windows and boundaries of the session, late
       prefetches and held ticks included
     - stays high
   * - synchronized grant low at the check before a load
     - falls in the cycle in which that load's first tick would have come,
       two cycles after the check, and stays low through the pause
   * - last tick of the final unload
     - falls in the next cycle
   * - last tick of the last load of a replay of a bisection run (section
       19.3)
     - falls in the next cycle, and rises again with the first tick of the
       next replay's load 0
   * - abort, watchdog or parity error after ``isolate_o`` (sections 3.6
       and 20.3)
     - falls in the second cycle after the request, with the shift and
       capture enables
   * - ``rst_ni`` low
     - zero at once

It follows that ``pwr_active_o`` is high in every cycle in which a bit of
``chain_shift_en_o`` or ``capture_en_o`` is high, and that it is never high
while ``pwr_req_o`` or ``test_mode_o`` is low. A grant that is withdrawn and
returned before the sequencer checks it causes no pause, and
``pwr_active_o`` then stays high.

3 Session flow
==============

3.1 Starts
----------

A session starts from the CTRL register (``start``), written from APB, the
TDR or the 1687 client, or from a rising level of ``sm_start_i``. Starts
that meet in one cycle give one session, and its source is recorded with the
priority ``sm_start_i``, then APB, then TDR, then the 1687 client. A start
while the sequencer is not idle is refused. A refused start's entry
(``ERR_START_REFUSED``, its source in the log entry) and the ``error``
interrupt bit show in reads from the second cycle after the start acts. The
refused start also sets the ``refused`` interrupt bit and pulses
``sm_refused_o`` when it came from ``sm_start_i``. It never changes the
running session or the posted result.

An accepted start clears the posted result, ``sm_done_o``, the fail map, the
first failing interval and STALLS, and records the source (``STATUS.source``
and ``sm_source_o``).

3.2 Steps
---------

The sequencer then performs the steps below in order.

1. It checks the configuration (section 3.5). An invalid configuration ends
   the session at once with the result incomplete and ``ERR_CONFIG``, and
   nothing is asserted at the ports.
2. It copies the programming registers, with their parity bits, into the
   shadow that the units use (section 20.5). The shadow load is made in the
   cycle after the start or bisect request acts (section 11.2). An
   ``inject_shadow`` bit whose CTRL write acts in the same cycle as the
   request, as it does when both are set in one CTRL write, is therefore
   taken by this load. One whose write acts a cycle later stays pending for
   the next session or run (section 20.6). Shadow reports are held until
   the configuration check has passed in cycle ``A + 5``, ``A`` being the
   cycle in which the request acts, so a mismatch that the load itself
   makes acts in cycle ``A + 6`` for every register, and the
   ``inject_shadow`` bit is used up in that cycle. An abort that acts
   before ``A + 6`` ends the session or run with ERR_ABORT and leaves the
   bit pending for the next load.
3. It waits until the previous power, quiesce and tile-reset handshakes have
   completed (section 3.3), then raises ``pwr_req_o`` and waits for
   ``pwr_grant_i``, then raises ``quiesce_req_o`` and waits for
   ``quiesce_ack_i``.
4. It asserts ``isolate_o``, and ``test_mode_o`` in the next cycle. It loads
   the static mask and seed 0 from the store, fills the CSR and raises
   ``scan_en_o``. The first tick of load 0 comes ``SETTLE + 2`` cycles after
   ``se`` rises, later by any tick held back.
5. It runs the pattern loop (section 4).
6. ``se`` falls ``d`` cycles after the last tick of the final unload
   (``scan_en_o`` ``SE_PIPE`` cycles earlier). Once the last interval has
   been compared and dumped, it drops
   ``test_mode_o``, raises ``tile_reset_req_o``, waits for
   ``tile_reset_ack_i``, and drops ``tile_reset_req_o`` and ``isolate_o`` in
   the same cycle.
7. It drops ``quiesce_req_o`` and ``pwr_req_o``, posts the result and
   returns to idle.

``isolate_o`` never falls before ``tile_reset_ack_i`` has been seen high
after the session's ``tile_reset_req_o`` rose.

The cycles between the steps that are not given above are free within the
bounds listed below, which the design meets.

.. list-table::
   :header-rows: 1

   * - Event
     - Bound
   * - ``pwr_req_o`` rises
     - within 12 cycles of the start acting or of the last earlier handshake completing
   * - ``quiesce_req_o`` rises
     - within 8 cycles of the grant being seen
   * - ``isolate_o`` rises
     - within 8 cycles of the acknowledge being seen
   * - ``scan_en_o`` rises
     - within 64 cycles of ``isolate_o`` rising
   * - ``test_mode_o`` falls
     - within 96 cycles of the last tick of the final unload
   * - ``tile_reset_req_o`` rises
     - within 4 cycles of ``test_mode_o`` falling
   * - release (``tile_reset_req_o`` and ``isolate_o`` fall), posting
     - each within 8 cycles of the event before it

3.3 Handshakes
--------------

The three handshakes are 4-phase. A request is never withdrawn before its
acknowledge has been seen high, even when the session gives up waiting for
it. Once seen, the request falls when the session no longer needs it, and the
handshake is complete when the acknowledge has been seen low. This
completion runs on in the background after the session has posted its result
and returned to idle. A new session waits at step 3 until all three
handshakes are complete, for at most the power timeout, and ends incomplete
with ``ERR_HANDSHAKE_BUSY`` if they are not.

Each acknowledge passes through a two-flop synchronizer, so in the first two
cycles after ``rst_ni`` rises the block holds no sample of it. Every
handshake leaves reset as one that is completing. Its request rises only
after the acknowledge has been seen low in a sample taken after the reset,
the earliest being the sample of the first rising edge of ``clk_i`` after
``rst_ni`` rises. An acknowledge that is still high when ``rst_ni`` rises is
therefore never taken for the next session's, and a session started while it
stays high waits at step 3 as above.

The power request carries the session's cost on ``pwr_units_o``, which
stays on the port until the power handshake is complete (section 2.2).

3.4 Results
-----------

Every accepted start ends with exactly one posted result. The result is:

- fail, when at least one compared interval mismatched its golden value;
- incomplete, when no interval failed and the session ended before all
  ``N`` intervals were compared (invalid configuration, abort, watchdog,
  any timeout, a parity error of section 20);
- pass, when all ``N`` intervals were compared and matched.

``sm_error_o`` is high when the session ended early for any of the reasons
listed for incomplete, whether the result is fail or incomplete. The result
is posted at step 7, except after a tile-reset timeout (section 3.6). When a
result is posted, ``sm_done_o`` rises, exactly one of ``sm_pass_o``,
``sm_fail_o`` and incomplete holds (incomplete shows as ``sm_pass_o`` and
``sm_fail_o`` both low), and the ``done`` interrupt bit is set. The result
is held until the next accepted start. CTRL ``clear`` clears it only while
the sequencer is idle.

3.5 Configuration check
-----------------------

The checks are listed below. The first failing check, in the order of the
table, is reported in bits 4:0 of the detail of ``ERR_CONFIG``. Bits 15:8
of the detail hold the register index of check 28 (section 20.5) and are
zero for every other check.

.. list-table::
   :header-rows: 1

   * - Code
     - Check
   * - 28
     - every programming register matches its parity bit (section 20.5)
   * - 0
     - ``16 <= LENGTH <= MAX_LEN``
   * - 1
     - ``HOLD <= floor(CHAINS/2)``
   * - 2
     - ``1 <= STRIDE <= CHAINS-1`` when ``HOLD > 0``
   * - 3
     - ``k <= 4`` for every existing group
   * - 4
     - ``INTERVAL_LENGTH >= 1``
   * - 5
     - ``1 <= INTERVALS <= INTERVALS parameter``
   * - 6
     - ``1 <= SEED_COUNT <= SEEDS``
   * - 7
     - seed region inside the store: ``SEED_BASE + SEED_COUNT*SW <= STORE_WORDS``
   * - 8
     - golden region inside the store: ``GOLD_BASE + INTERVALS*MW <= STORE_WORDS``
   * - 9
     - dump region inside the store when dumping is enabled: ``DUMP_BASE + INTERVALS*MW <= STORE_WORDS``
   * - 10
     - static mask region inside the store when enabled: ``SMASK_BASE + CW <= STORE_WORDS``
   * - 11
     - mask list inside the store when enabled: ``PMASK_BASE + PMASK_COUNT*(CW+1) <= STORE_WORDS``
   * - 12
     - ``SETTLE >= 1``
   * - 13
     - at least one existing group enabled in ``GROUP_ENABLE``
   * - 14
     - ``POLY[PRPG_W-1] = 1``
   * - 15
     - top-up only: ``1 <= CHANNELS field <= min(CHANNELS, PRPG_W-16)``
   * - 16
     - top-up from the store only: ``STREAM_WORDS >= 1`` and ``STREAM_BASE + STREAM_WORDS <= STORE_WORDS``
   * - 17
     - top-up from the store with dumping enabled: the stream region and the dump region do not overlap
   * - 18
     - MODE ``DOUBLE_PULSE`` and ``LAUNCH_ON_SHIFT`` not both set
   * - 19
     - launch-on-shift only: ``SE_PIPE >= 1``
   * - 20
     - launch-on-shift only: ``SETTLE <= SE_PIPE``
   * - 21
     - launch-on-shift only: ``STAGGER`` clear
   * - 22
     - test-point phase table (section 17.1), in both kinds of session: ``1 <= TP_PHASES <= PHASES``, ``TP_START0 = 0``, and for ``0 < j < TP_PHASES`` ``TP_START[j-1] < TP_START[j] < P``
   * - 23
     - session cost, for every start: ``1 <= PWR_UNITS <= PWR_LIMIT``
   * - 24
     - bisection run only: MODE ``TOPUP`` clear
   * - 25
     - bisection run only: ``BISECT_INTERVAL < INTERVALS``
   * - 26
     - bisection run only, table inside the store: ``BISECT_BASE + I*MW <= STORE_WORDS``
   * - 27
     - bisection run only: the table overlaps none of the seed region, the golden region, the dump region when dumping is enabled, the static mask when enabled and the mask list when enabled (section 19.1)

``SW = ceil(PRPG_W/64)``, ``MW = ceil(MISR_W/64)`` and ``CW = ceil(CHAINS/64)``
are the store words of a seed, a signature and a chain mask. A session skips
checks 24 to 27. A bisection run takes every other check as a session does and
then checks 24 to 27, and the first failing check of the whole table is
reported, so check 28 is reported before any other. The sums are computed
without overflow.

3.6 Errors, abort and timeouts
------------------------------

Every wait has a timeout in units of 16 cycles, and a value of 0 disables it.
The session watchdog counts in units of 1,024 cycles from the accepted start,
and 0 disables it. The action for each event is listed below.

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - invalid configuration
     - session ended at once (step 1 of section 3.2), result incomplete, ``ERR_CONFIG``, nothing asserted
   * - power-grant or quiesce timeout
     - requests left to complete in the background (section 3.3), ``isolate_o`` never asserted, idle, incomplete
   * - grant withdrawn during the pattern loop
     - pause before the next load, resume when the grant returns, ``ERR_GRANT_TIMEOUT`` and abort when the power timeout expires. ``scan_en_o`` stays high through the pause, the grant is checked in every cycle, and the first tick of the waiting load comes two cycles after the check that sees it high
   * - abort (CTRL from APB, the TDR or the 1687 client, ``sm_abort_i``) or watchdog before ``isolate_o``
     - requests left to complete in the background, no tile reset, idle, incomplete
   * - abort or watchdog after ``isolate_o``
     - ``scan_en_o``, ``chain_shift_en_o``, ``capture_en_o``, ``tp_ctrl_en_o`` and ``tp_obs_en_o`` low from the second cycle after the request, also inside a double pulse or a launch-on-shift window, then steps 6 and 7, incomplete
   * - abort or watchdog during steps 6 and 7
     - ignored and not logged, the sequence completes. Step 6 begins, for this rule, in the cycle before ``se`` falls after the final unload (section 19.6 for a run)
   * - abort while idle or in the cycle the result is posted
     - ignored
   * - tile-reset timeout
     - result posted at once with ``ERR_RESET_TIMEOUT`` (fail when an interval failed, else incomplete), ``tile_reset_req_o`` and ``isolate_o`` stay high, the sequencer halts (``STATUS.halted``)
   * - parity error of a store word or of the shadow
     - as an abort, with ``ERR_STORE_PARITY`` or ``ERR_CONFIG_PARITY`` (section 20.3)

In the halted state only ``tile_reset_ack_i`` or ``rst_ni`` releases
``isolate_o``. CTRL ``clear`` restarts the wait with a fresh timeout. When the
acknowledge arrives, step 6 and step 7 complete without posting a second
result. A start while halted is refused.

An abort and a start in one CTRL write abort the new session. The power
grant is checked before every load, load 0 and the final unload included.

A power timeout of ``T`` units (``T > 0``) expires in cycle ``E = R + 16*T``.
At step 3, ``R`` is the cycle in which ``pwr_req_o`` rises. In a pause,
``R`` is the cycle in which the first tick of the waiting load would have
come, two cycles after the check that finds the synchronized grant low,
which is the cycle in which ``pwr_active_o`` falls (section 2.2).
``pwr_grant_i`` passes through a two-flop synchronizer, so a level that is
on the port in cycle ``c`` is seen by the sequencer in cycle ``c + 2``. A
grant seen in cycle ``E`` or earlier is taken. At the port, a grant that is
high in cycle ``E - 2`` is taken and one that first rises in cycle ``E - 1``
or later is refused. The rule is the same for a session and a bisection
run.

At step 3, ``E`` is the posting cycle of the power timeout (sections 15 and
19.5), logged ERR_PWR_TIMEOUT. In a pause, ``E`` is the request cycle of the abort
that is logged ERR_GRANT_TIMEOUT. In a pause ``scan_en_o`` and the
test-point enables fall in cycle ``E + 1``, the shift and capture enables
being low already. What can be observed is the outcome of the grant.
A grant on the port in cycle ``E - 2`` resumes the session or run, and a
later one leaves it to end through steps 6 and 7 with ERR_GRANT_TIMEOUT,
``test_mode_o`` falling after cycle ``E``.

The quiesce timeout expires in the same way from the cycle in which
``quiesce_req_o`` rises. The tile-reset timeout expires in cycle
``R + 16*T + 1``, ``R`` being the cycle in which ``tile_reset_req_o`` rises.
For both, an acknowledge on the port two cycles before the expiry is taken.

After an abort the tile's stages still hold the earlier levels of
``scan_en_o``, so ``se`` follows ``scan_en_o`` down ``SE_PIPE`` cycles later.
Every shift and capture enable is already low from the cycle in which
``scan_en_o`` falls, so no chain is clocked while ``se`` settles.

An abort reaches idle within ``64 + max(0, a - 16)`` cycles of its
request cycle. Here ``a`` is the number of cycles from the
rise of ``tile_reset_req_o`` to the rise of ``tile_reset_ack_i``, both
counted at the ports, and ``a`` is 0 for an abort before ``isolate_o``,
which requests no tile reset. A power or quiesce handshake that is still
open does not add to the bound, because the abort leaves it to complete in
the background. A request that rises in the cycle after an abort acts is
left to complete in the background like one raised before it. The request
cycle is the cycle before the one in which the abort acts (section 11.2). For the watchdog it is the cycle before the one
in which the watchdog acts (section 19.6), so the enables are low from the
cycle after that one.

4 Pattern loop
==============

4.1 Patterns and intervals
--------------------------

A session of either kind has ``P = I*N`` patterns, where ``I`` is
``INTERVAL_LENGTH`` and ``N`` is ``INTERVALS``. The load of pattern ``p`` unloads the responses of
pattern ``p-1``, so the loop runs ``P`` loads and one final unload, called
load ``P``. The unload during load 0 is not observed.

Interval ``k`` covers the responses of patterns ``k*I`` to ``k*I+I-1``, so its
last responses are unloaded during load ``(k+1)*I``. Its signature is the MISR
value after the last observed slice of that load, and the MISR starts the
next interval from zero.

The ring is loaded with seed 0 before load 0. Before load ``p`` with
``0 < p < P`` and ``p mod R = 0`` it is reloaded with seed
``(p/R) mod SEED_COUNT``, where ``R`` is ``RESEED_PERIOD`` (0 for never). A
reseed may fall on any pattern, an interval's last one included.

4.2 Loads and ticks
-------------------

Each load has ``L`` ticks (``L`` is ``LENGTH``) issued ``d`` cycles apart,
except where a top-up word or the signature queue holds a tick back
(sections 9.4 and 9.6). A
tick is the cycle in which ``chain_shift_en_o`` has its bits set for that
tick. Every bit of ``chain_shift_en_o`` is low outside ticks. In a tick the
chains that shift have their bit high, ``scan_in_o`` holds the bit they take,
and ``scan_out_i`` is sampled at the clock edge that ends the tick.
``scan_in_o`` changes only at the clock edge that begins a tick (section 6)
and is stable between ticks, in both kinds of session.

In a BIST session with ``HOLD > 0``, load 0 and the final unload are split loads of two passes
of ``L`` ticks each, so that no load shifts more than ``CHAINS - HOLD``
chains. The first (outer) pass shifts the chains outside the CSR set of
section 7, the second (inner) pass shifts the chains inside it, and the
second pass follows the first with no gap (``d`` cycles from its last tick).
Otherwise every load is one pass of ``L`` ticks.

With ``SE_PIPE > 0`` the end of a load is known ``SE_PIPE`` cycles before
``se`` falls, when ``scan_en_o`` falls. The ticks that are due in the
``SE_PIPE`` cycles before ``se`` falls (counting with no further tick held
back) are committed and are never held back. There are
``r = floor(SE_PIPE/d)`` of them in a stuck-at or launch-on-capture load
and in the final unload, and ``r = floor((SE_PIPE-1)/d) + 1`` in a
launch-on-shift load, whose ``se`` falls one cycle after the last tick. The
tick just before the committed ones takes their hold-back conditions: it is
issued only when the channel words of itself and of the ``r`` committed
ticks are in the buffer or, from the pins, requested (top-up sessions,
section 9.4), and, when the last
tick of the load ends an interval with ``SIG_UNLOAD`` set, only when the
signature queue has room (section 9.6). When ``r`` is 0 nothing is
committed and every tick waits for its own conditions.

4.3 Capture window
------------------

The capture mode is stuck-at when neither MODE ``DOUBLE_PULSE`` nor
``LAUNCH_ON_SHIFT`` is set, launch-on-capture with ``DOUBLE_PULSE`` and
launch-on-shift with ``LAUNCH_ON_SHIFT``. The windows below are given at the
scan cells (``se``). ``scan_en_o`` makes every change ``SE_PIPE`` cycles
earlier. ``S`` is ``SETTLE``, ``D`` is ``DEAD`` and ``G`` is ``GAP``.

The cycles from one stuck-at or launch-on-capture load to the next are
shown below for a load whose first tick is in cycle ``F``.

.. list-table::
   :header-rows: 1

   * - Cycles
     - ``se``
     - Activity
   * - ``F`` to ``F + (L-1)*d``
     - 1
     - ticks, one every ``d`` cycles
   * - ``F + (L-1)*d + 1`` to ``F + L*d - 1``
     - 1
     - rest of the last tick slot
   * - next ``S`` cycles from ``F + L*d``
     - 0
     - settle, no enable
   * - next ``span`` cycles
     - 0
     - capture pulses
   * - next ``D`` cycles
     - 0
     - dead, no enable
   * - next ``S`` cycles
     - 1
     - settle, no enable
   * - next ``2`` cycles
     - 1
     - boundary overhead
   * - next cycle
     - 1
     - first tick of the next load

A stuck-at capture is one cycle of ``capture_en_o`` per group (one pulse)
and a launch-on-capture capture is two consecutive cycles (two pulses).
With simultaneous groups every enabled group has its pulses in the same
cycles and ``span`` is the pulse count. With staggered groups the enabled
groups take their pulses in ascending group order with ``G`` cycles between
one group's last pulse and the next group's first, so
``span = n*pulses + (n-1)*G`` for ``n`` enabled groups. Groups not enabled
never see ``capture_en_o``. No ``capture_en_o`` bit is high while ``se`` is
high or in the ``S`` cycles that begin with a change of ``se``.

A launch-on-shift capture is one pulse on every enabled group at once, in
the cycle after the last tick of the load, whatever ``d`` is. The last tick
is the launch. The cycles are shown below for a load whose last tick is in
cycle ``t``.

.. list-table::
   :header-rows: 1

   * - Cycles
     - ``se``
     - Activity
   * - up to ``t``
     - 1
     - ticks, the last one (the launch) in cycle ``t``
   * - ``t + 1``
     - 0
     - capture pulse on every enabled group
   * - next ``D`` cycles
     - 0
     - dead, no enable
   * - next ``S`` cycles
     - 1
     - settle, no enable
   * - next ``2`` cycles
     - 1
     - boundary overhead
   * - next cycle
     - 1
     - first tick of the next load

At the scan cells ``se`` falls at the launch edge (the edge that ends cycle
``t``) and the capture enable is high in the next cycle, which is the
one-cycle hop that the pipeline exists for. The settle of a launch-on-shift
capture is kept at ``scan_en_o`` instead. ``scan_en_o`` falls in cycle
``t + 1 - SE_PIPE``, and no ``capture_en_o`` bit is high within ``S``
cycles after that fall, which the configuration check guarantees by
refusing ``SE_PIPE = 0`` and ``S > SE_PIPE`` (section 3.5). After the
capture the rule of the other modes holds at ``se``: no ``capture_en_o``
bit is high while ``se`` is high or within ``S`` cycles of its rise. The
rest of the last tick slot (``d-1`` cycles) is not waited for. Chains
outside the enabled groups take the last tick with the launch and do not
capture. Held chains do not shift in the load, so they launch nothing.
Staggered groups are refused with launch-on-shift, because a later group's
launch would fall inside the earlier group's dead and settle cycles.

The per-pattern overhead of a stuck-at or launch-on-capture load is the
number of cycles from the first tick of one load to the first tick of the
next, minus ``L*d`` (``2*L*d`` for a split load), minus ``2*S + D + span``.
For a launch-on-shift load it is that number minus ``(L-1)*d + 1``
(``(2*L-1)*d + 1`` for a split load), minus ``1 + D + S``. It is 2 in every
mode at every boundary (reseed, interval end and masked patterns included)
unless a prefetch is late, the grant is withdrawn or a tick is held back
(sections 9.4 and 9.6). Every extra cycle counts once in ``STALLS``. A
pause that an abort, a parity error or the grant timeout ends counts its
cycles up to and including the one in which ``scan_en_o`` falls. That is the
cycle after the acting cycle of an abort or a parity error, and cycle
``E + 1`` for the grant timeout (section 3.6). The
requirement limit is 6 cycles, for loads without such extra cycles.

The final unload is followed by the end of the session in every mode:
``se`` falls ``d`` cycles after its last tick and no capture follows.

5 Ring generator and phase shifter
==================================

5.1 Ring generator
------------------

The ring has ``W = PRPG_W`` cells ``r[0]`` to ``r[W-1]`` and a feedback mask
``POLY`` (register POLY0 to POLY3). At every tick it advances as

``r'[i] = r[i+1] XOR (POLY[i] AND r[0]) XOR inj[i]``, with ``r[W] = 0``.

The characteristic polynomial is ``x^W + sum(POLY[i] * x^(W-1-i))``, so
``POLY[W-1]`` is its constant term and must be 1. ``inj`` is zero in a BIST
session. A seed load replaces the whole ring in a cycle that is not a tick.
Seed ``j`` is read from store words ``SEED_BASE + j*SW`` upward, word ``w``
holding ring cells ``64*w`` to ``64*w+63`` (cell ``64*w`` in bit 0).

The default ``POLY`` of each width is the lexicographically smallest
primitive polynomial of that degree with the fewest terms (a trinomial
where one exists). Polynomials are compared as binary numbers, highest
degree first, so the default at 64 bits is ``x^64 + x^4 + x^3 + x + 1``.
The tables in ``amb_pkg`` hold it for widths 16 to 128,
and it is the reset value of POLY0 to POLY3. The MISR uses the same table.

5.2 Phase shifter
-----------------

Each chain ``c`` has a data output ``data[c]`` and a control output
``ctrl[c]``, each the XOR of ``T`` ring cells taken before the tick's
advance. Output ``j`` is ``data[j/2]`` for even ``j`` and ``ctrl[(j-1)/2]``
for odd ``j``, for ``j = 0`` to ``2*CHAINS-1``. The taps are fixed at
elaboration by ``amb_pkg::ps_vector`` as follows.

1. ``T`` is the smallest of 3, 5 and 7 for which ``C(W-8, T-1) >= 2*CHAINS``.
2. ``m`` is the smallest value with ``C(m, T-1) >= 2*CHAINS``, and the tap
   span is ``M = m + 7``.
3. A shape is a set of ``T-1`` offsets ``0 < o1 < ... < o(T-1) <= m``. Output
   ``j`` takes the shape of colex rank ``j`` (ranks count from 0, and
   ``rank = sum C(o_i - 1, i)``), so no two outputs share a shape.
4. The class of ``data[c]`` is 7. The class of ``ctrl[c]`` is ``c mod 4``
   for ``c < 4*floor(CHAINS/4)`` and ``4 + c - 4*floor(CHAINS/4)`` above.
5. The top cell is ``h = M - class - 8*((j/2) mod s)``, where
   ``s = floor((M - class - o(T-1))/8) + 1``. The taps are
   ``h - o(T-1)``, ``h - o(T-1) + o1``, ... up to ``h``.

Two properties follow. Every window ``data[c]``, ``ctrl[c]`` to ``ctrl[c+3]``
(indices mod ``CHAINS``) has five distinct classes, so five distinct top
cells, and its tap vectors are linearly independent (rank ``k + 1`` for every
``k`` up to 4). And because shapes are unique and all taps lie at or below
cell ``M``, no output equals another output delayed by 1 to
``SEP = W - 1 - M`` ticks. The minimum channel separation is therefore at
least ``SEP + 1`` with any polynomial. The values for the tested builds
are listed below, together with the separation measured with the default
polynomial over delays of up to 4,096 ticks (``make ps-separation``).

.. list-table::
   :header-rows: 1

   * - ``PRPG_W``
     - ``CHAINS``
     - ``T``
     - ``M``
     - ``SEP``
     - Measured
   * - 24
     - 8
     - 3
     - 14
     - 9
     - > 4,096
   * - 24
     - 256
     - 5
     - 20
     - 3
     - 13
   * - 24
     - 1,024
     - 7
     - 21
     - 2
     - 12
   * - 32
     - 40
     - 3
     - 21
     - 10
     - > 4,096
   * - 40
     - 24
     - 3
     - 18
     - 21
     - > 4,096
   * - 64
     - 8
     - 3
     - 14
     - 49
     - > 4,096
   * - 64
     - 256
     - 3
     - 40
     - 23
     - > 4,096
   * - 64
     - 1,024
     - 5
     - 24
     - 39
     - > 4,096
   * - 128
     - 8
     - 3
     - 14
     - 113
     - > 4,096
   * - 128
     - 64
     - 3
     - 24
     - 103
     - > 4,096
   * - 128
     - 256
     - 3
     - 40
     - 87
     - > 4,096
   * - 128
     - 1,024
     - 3
     - 72
     - 55
     - > 4,096

``SEP`` is smaller than ``MAX_LEN`` in every build. With the default
polynomial, however, outputs repeat each other within one load only in the
24-bit builds with 256 and 1,024 chains, at delays of 13 and 12 ticks.

6 Shaper
========

Every chain has a scan-in register ``si[c]``, driven on ``scan_in_o[c]``. At
every tick of a BIST session, for every chain (shifting or not):

``si[c] <= gate[c] ? data[c] : si[c]``

``gate[c] = force OR (k = 0) OR AND(ctrl[c], ..., ctrl[c+k-1])``, with chain
indices mod ``CHAINS`` and ``k`` the value of the group of chain ``c``.

``force`` is high on the first tick of the session only. In plain mode every
gate is 1. A shifting scan input therefore toggles with probability
``0.5 * 2^-k``. A top-up session replaces this rule with the one of section
9.2.

The update of tick ``t`` is on ``scan_in_o`` during tick ``t``. ``si`` is
written at the clock edge that begins an issued tick, from the ring state
that the tick reads (before the tick's advance), and never in a cycle in
which a tick is held back (sections 9.4 and 9.6). Warm-up ticks do not
write it. The same rule holds in both kinds of session. ``si`` is cleared by
``rst_ni`` and in the write of the first non-warm-up tick of every top-up
load (section 9.2), and otherwise holds its value, also between sessions.

7 Hold rotation
===============

The cyclic non-shift register (CSR) has one bit per chain. At the start of a
BIST session it is loaded with ``H = HOLD`` ones at chains 0 to ``H-1``. That
value, ``csr(1)``, applies to load 1. Before every later load it rotates by
the stride ``s``: ``csr(p+1)[(c + s) mod CHAINS] = csr(p)[c]``, so
``csr(p)`` is ``csr(1)`` rotated by ``(p-1)*s``.

During load ``p`` with ``1 <= p <= P-1`` chain ``c`` is held (no shift
enable) when ``csr(p)[c] = 1`` and the chain is not masked for the unload in
progress (section 8.1). During split loads the CSR set is ``csr(1)`` for load
0 and ``csr(P)`` for the final unload, and the passes shift its complement
and then the set itself. Held chains keep their captured responses, which
become part of the next pattern. No chain is held in a top-up session.

The effective held fraction is the mean, over loads 1 to ``P-1``, of the held
chain count divided by ``CHAINS``. It is ``H/CHAINS`` less the masked chains
inside the CSR set. With an adjacent-bit toggle rate ``r`` of the responses
and ``s_k = 0.5 * 2^-k`` of the stimulus, the scan-cell toggles per shift
cycle relative to plain mode are expected near
``(1 - h_eff) * (r + s_k) / (r + 0.5)``, where ``h_eff`` is the effective
held fraction. A contiguous CSR set of at most ``CHAINS/2`` chains rotated by
a stride not a multiple of ``CHAINS`` leaves every chain unheld in at least
one of any ``CHAINS`` consecutive loads.

8 Observation
=============

8.1 Drop vector and masks
-------------------------

At the edge that ends a tick, ``scan_out_i`` is sampled for every chain and
ANDed with the inverse of the drop vector. Chain ``c`` is dropped when:

- it did not shift in this tick (held, or in the other pass of a split
  load);
- it is set in the static mask and ``STATIC_MASK_ENABLE`` is set;
- it is set in the per-pattern mask of the pattern being unloaded and
  ``PATTERN_MASK_ENABLE`` is set;
- the load is load 0, whose unload is not observed (no slice is produced).

The static mask is ``CW`` words from ``SMASK_BASE``, bit ``c mod 64`` of word
``c/64`` for chain ``c``. The per-pattern mask list has ``PMASK_COUNT``
entries from ``PMASK_BASE``. An entry is a header word whose bits 23 to 0
hold a pattern number, followed by ``CW`` mask words. Entries are sorted by
strictly ascending pattern number. An entry for pattern ``q`` applies to the
unload of the responses of pattern ``q`` (load ``q+1``). Patterns with no
entry have no per-pattern mask.

8.2 Space compactors
--------------------

Each observed slice (one bit per chain) is compacted by a fixed XOR matrix
into ``MISR_W`` bits for the MISR and into ``CHANNELS`` bits for
``chan_out_o``. Output ``i`` is the XOR of the slice bits of the chains whose
column has bit ``i`` set. ``amb_pkg::compactor_column`` gives the column of
each chain, for ``n`` outputs, as follows.

1. The columns of each odd weight ``w = 3, 5, 7, ...`` up to ``n``, then
   ``w = 1``, are taken in that order.
2. Within one weight, the sets of ``w`` bits that contain bit 0 are taken in
   increasing numeric value. A set is kept only if it is the numerically
   smallest of its cyclic rotations (bit ``b`` to bit ``(b + r) mod n``).
   Each kept set contributes its distinct rotations, in increasing ``r``
   from 0.
3. Chain ``c`` takes entry ``c mod 2^(n-1)`` of the resulting list when
   ``2^(n-1) < CHAINS``, and entry ``c`` otherwise.

Every column has odd weight, so an error in one chain of a slice always
reaches the outputs. The MISR columns are all distinct in every build (at
least ``2^15`` odd columns exist), so any two chains in error in one slice
reach the MISR. The channel columns are distinct when
``CHAINS <= 2^(CHANNELS-1)``. Otherwise chains ``c`` and
``c + 2^(CHANNELS-1)`` share a column and two errors on them cancel on
``chan_out_o``, so a top-up verdict also uses the MISR. With the default
build (256 chains, 8 channels) the repeat distance is 128 chains.

8.3 MISR and intervals
----------------------

The MISR has ``V = MISR_W`` cells, uses the default polynomial mask ``Q`` of
its width and absorbs one compacted slice ``x`` per observed slice:

``m'[i] = m[i+1] XOR (Q[i] AND m[0]) XOR x[i]``, with ``m[V] = 0``.

It is zero at the start of every session and after every interval
signature. Slices are absorbed in tick order, and within a split load the
outer pass comes before the inner pass.

At the end of interval ``k`` the signature is compared with the golden value
at ``GOLD_BASE + k*MW`` (word ``w`` holding bits ``64*w`` to ``64*w+63``).
A mismatch sets bit ``k`` of the fail map, records ``k`` as the first failing
interval if none is recorded, and sets the ``fail`` interrupt bit. When
``DUMP_ENABLE`` is set the signature is written to ``DUMP_BASE + k*MW`` in the
same format. The session continues after a mismatch.

9 Top-up sessions
=================

9.1 Loads
---------

A top-up session uses ``C`` active channels (the TOPUP ``CHANNELS`` field,
at most ``min(CHANNELS, PRPG_W-16)``). The scan-in registers follow the
rule of section 9.2, no chain is held, the ring is never reseeded and no
seed is read. The ring is cleared at the start of every load, the final
unload included, in a cycle that is not a tick, and the scan-in registers
restart as section 9.2 states. Loads 0 to ``P-1`` begin with
``WARMUP = ceil(V/C)`` warm-up ticks (``V`` is given in section 9.2),
``d`` cycles apart, which advance the
ring with injection while every chain is stopped (no shift enable, no
sample, no shaper update). The ``L`` ticks of the load follow with no gap
(``d`` cycles after the last warm-up tick), and every one of them also
injects. The final unload has no warm-up, but its ``L`` ticks
inject as well, so a session consumes exactly ``P*(WARMUP+L) + L`` channel
words. Each injecting tick consumes one channel word in tick order, bit
``ch`` going to channel ``ch`` for ``ch < C``.

HOLD, STRIDE and the seed registers are not used in a top-up session, but
the configuration checks of section 3.5 apply to them as in a BIST session.
In the timing of section 4.3 the first tick of a top-up load is its first
warm-up tick. The per-pattern overhead of a top-up session is therefore
``WARMUP*d`` cycles plus the overhead of a BIST load, 2 cycles beyond the
warm-up at every boundary unless a tick is held back (sections 9.4 and 9.6). The
responses enter the MISR as in a BIST session and also leave on
``chan_out_o`` (section 9.5).

9.2 Injectors and top-up data
-----------------------------

A top-up session needs every injected bit to reach the scan inputs soon
after its injection, in equations dense enough to solve. The data outputs of section 5.2
read only cells 0 to ``M``, and above ``M`` the ring is a delay line, so a
top-up session takes its scan-in data from a wider set of taps. With

- ``U = min(PRPG_W - 1 - M, CHAINS, M + 1)``, the number of upper cells used,
- ``V = M + 1 + U``, the visible span (cells 0 to ``V-1``),
- ``S``, the largest integer not above ``U/2`` that is coprime to ``U``
  (1 when ``U <= 2``),

the top-up data bit of chain ``c`` is

``tdata[c] = data[c] XOR ctrl[c] XOR ctrl[c+1] XOR up[c]``

with chain indices mod ``CHAINS`` and the ring taken before the tick's
advance, as for the phase shifter. The upper term ``up[c]`` depends on
``U`` as listed below.

.. list-table::
   :header-rows: 1

   * - ``U``
     - ``up[c]``
   * - 0 (``SEP = 0``)
     - 0
   * - 1 (``SEP = 1``)
     - ``r[M+1]``
   * - 2 or more
     - ``r[M+1+(c mod U)] XOR r[M+1+((c+S) mod U)]``

The three phase-shifter terms are independent by the rank property of
section 5.2. The two upper cells spread the rest of the ring over the
chains with no short cycle of repeated pairs. With ``U = 1`` they would be
the same cell and cancel, so that cell is taken once. With ``U = 0`` the
phase shifter already reads every ring cell (``V = PRPG_W``).

At every tick of a top-up load, warm-up ticks excluded, every chain updates
its scan-in register as follows:

- ``si[c] <= tdata[c]`` for even ``c``,
- ``si[c] <= si[c] XOR tdata[c]`` for odd ``c``, except at the first such
  tick of the load, where ``si[c] <= tdata[c]``.

This is the same as clearing every ``si`` at the clock edge that begins the
first non-warm-up tick of each load, the final unload included, in the same
write as that tick's update. The clear is folded into that write because a
clear in a cycle of its own would change ``scan_in_o`` twice between two
ticks. ``scan_in_o`` therefore holds the last bit of the previous load
through the capture window and the warm-up, and an odd chain loads the XOR
of its top-up data bits over every tick of the load so far.

That sum depends on every ring state of the load, not only on the current
one, and it keeps an injected bit visible after the bit has left cells 0 to
``V-1``. The scan inputs of one tick therefore span up to ``2*V``
dimensions instead of ``V``, which lets a load absorb the ticks on which a
cube has more care bits than the ring can hold. The rule adds one
XOR per odd chain ahead of the scan-in registers and one flag that marks
the first tick of a load.

With ``C`` active channels, channel ``ch < C`` injects into ring cell
``V - 1 - floor(ch * V / C)``, and channels at or above ``C`` do not inject.
``V`` is at least 23 and ``C`` at most 16, so the cells are distinct and lie
inside the visible span. Neighbouring injectors are ``floor(V/C)`` or
``ceil(V/C)`` cells apart, so the ``WARMUP = ceil(V/C)`` warm-up ticks fill
every visible cell from one channel, or from two where the gap is short.
``amb_pkg::injector_cell`` gives the cells for every ``C`` up to
``min(CHANNELS, PRPG_W-16)`` at elaboration, and the block selects those of
the programmed ``C`` through flops decoded from the shadowed ``C``. The encoding rates that the reference model measures with
this rule are given in section 9.8.

9.3 Channel sources
-------------------

Channel words come from the pins, or from the store when MODE
``STREAM_FROM_STORE`` is set. Either source fills a buffer of 8 channel
words ahead of the ticks.

From the pins, a high ``chan_in_req_o`` in cycle ``x`` means that
``chan_in_i`` is sampled at the edge that ends cycle ``x + 2``, for exactly
one channel word per high cycle, in tick order. Requests start in the
cycle after ``isolate_o`` rises and stop after the session's
``P*(WARMUP+L) + L`` words, so a tester that answers every request supplies
each word exactly once. The words requested minus the words consumed by
issued ticks (warm-up ticks included) never exceed 8. Bits of ``chan_in_i``
at or above ``C`` are ignored.

From the store, the region of ``STREAM_WORDS`` words at ``STREAM_BASE`` is
read cyclically from ``STREAM_BASE`` at every session start and across
pattern boundaries. Up to three store words are read ahead of the buffer,
so that one channel word per cycle is sustained with ``C = 16`` while other
clients take some of the stream's slots. A store word holds ``floor(64/C)`` channel words, ``C``
bits each, from bit 0 upward, and its remaining upper bits are unused.
``chan_in_req_o`` stays low.

9.4 Stalls
----------

A tick of a top-up session, warm-up or shift, is issued only when its
channel word is in the buffer. Otherwise the tick is held back, which delays
it and every later tick of the load by one cycle. With ``SE_PIPE > 0`` the
committed ticks at the end of a load are never held back, and the tick
before them waits until the words of all of them are buffered or, from the
pins, requested (section 4.2). Every cycle by which a
tick is later than the timing of section 4.3 counts once in ``STALLS``,
whatever held it back, the first tick of load 0 included. The data is
unchanged. The pins and the store both
sustain one word per tick at every divider, so with ``d = 1`` the buffer
runs empty only when the store stream loses its slots to the dump and
golden clients and to APB for longer than the buffer covers.

9.5 Channel output
------------------

``chan_out_valid_o`` is high for one cycle per observed slice of a top-up
session and per signature word of either kind of session (section 9.6). A
BIST session puts no slices on ``chan_out_o``. For a slice, ``chan_out_o``
is the channel compactor output of that slice, taken after the same drop
vector as the MISR input, ``CHAN_LAT`` cycles after the tick. ``CHAN_LAT``
is 3, or 4 when the deepest channel compactor output has more than 256
chains. ``chan_out_o`` and ``chan_sig_o`` are zero when ``chan_out_valid_o``
is low. Load 0 produces no slices. Every tick of loads 1 to ``P`` produces
one slice, also when every chain is dropped (its value is then zero).

9.6 Signature unload
--------------------

When MODE ``SIG_UNLOAD`` is set, each interval signature is sent on
``chan_out_o`` as ``ceil(MISR_W/CHANNELS)`` words with ``chan_sig_o`` high,
on all ``CHANNELS`` bits (the build parameter, not ``C``).
Word ``j`` holds signature bits ``j*CHANNELS`` to ``j*CHANNELS+CHANNELS-1``,
zero above ``MISR_W-1``. Signatures leave in interval order, each starting
after the previous one has left. A signature is queued when it is taken
(section 8.3), and its words leave one per cycle in cycles in which no slice
occupies ``chan_out_o``, so slices keep their fixed latency.

The queue holds two signatures. The last tick of a load that ends an
interval is held back while the two entries are taken by signatures not
fully sent or still in the observe pipeline, and each held cycle counts in
``STALLS``. When that tick is committed (section 4.2), the tick before the
committed ticks is held back instead. No word is therefore dropped, duplicated or reordered. The last
word leaves before ``test_mode_o`` falls at step 6 of section 3.2. In a BIST
session every cycle is free of slices, so the words of a signature leave in
consecutive cycles and ticks are held back only when an interval lasts
fewer cycles than its signature words.

9.7 Abort and reset
-------------------

An abort or watchdog in a top-up session, in warm-up or shift, acts as in a
BIST session (section 3.6). In addition, from the second cycle after the
request, ``chan_in_req_o`` and ``chan_out_valid_o`` are low. No new store
stream read is requested; a read already requested completes and its data
is dropped. Words requested or buffered are discarded, and signature words
not yet sent are discarded, in both kinds of session. Signatures still in
the observe pipeline are compared and dumped as section 8.3 states but not
sent. ``rst_ni`` clears the buffer, the signature queue and every request.

9.8 Encoding rate
-----------------

A test cube of a build, ``C`` and ``L`` holds random values on
``floor(0.8*C*(WARMUP+L))`` scan cells of one load, drawn uniformly from its
``CHAINS*L`` cells, or on every cell when the load has fewer. At least 95%
of such cubes must encode, and every encoded cube must load with all its
care bits correct. A cube with fewer care bits is a random subset of one at
80%, so the rate at 80% also bounds every lower fill.

The reference model solves each cube over GF(2) and loads every encoded one
through its own session. ``make topup-sweep`` runs the rows below, one
process per row and ``TOPUP_JOBS`` processes at a time (``nproc`` by
default). Each ``C`` of 1, 4, 8 and 16 up to ``min(16, PRPG_W-16)`` is run
on a build with exactly ``C`` channels and, when ``C`` is smaller, on a
build with 16 channels. Every ``C`` from 1 to the channel limit is run at
``L = 16`` and 32 on nine builds, three of them with ``SEP = 0`` (128
chains at ``PRPG_W`` 32, 240 at 40 and 768 at 64) and one with ``SEP = 1``
(48 chains at 24). Seven rows with 3, 5 or 6 active channels complete the
set. Rows with ``L`` up to 64 draw 1,000 cubes and longer rows 200. The
measured rates are listed below.

.. list-table::
   :header-rows: 1

   * - ``L``
     - ``CHAINS``
     - ``PRPG_W``
     - Rows
     - Lowest rate
     - Lowest row
   * - 16
     - 8, 48, 64, 128, 240, 256, 768, 1,024
     - 24, 32, 40, 64, 128
     - 238
     - 97.3% (973 of 1,000)
     - CHAINS 8, PRPG_W 128, CHANNELS 16, C = 1
   * - 32
     - 8, 48, 128, 240, 256, 768, 1,024
     - 24, 32, 40, 64, 128
     - 129
     - 98.9% (989 of 1,000)
     - CHAINS 8, PRPG_W 128, CHANNELS 16, C = 1
   * - 64
     - 8, 64, 256, 1,024
     - 24, 32, 64, 128
     - 104
     - 99.6% (996 of 1,000)
     - CHAINS 8, PRPG_W 64, CHANNELS 16, C = 4
   * - 512
     - 8, 64, 256, 1,024
     - 24, 32, 64, 128
     - 104
     - 98.5% (197 of 200)
     - CHAINS 8, PRPG_W 32, CHANNELS 4, C = 4
   * - 4,096
     - 8, 256, 1,024
     - 24, 32, 64, 128
     - 12
     - 97.0% (194 of 200)
     - CHAINS 8, PRPG_W 128, CHANNELS 16, C = 1

No row misses the target, and every encoded cube loaded with all its care
bits correct. The worst row is 8 chains, ``PRPG_W = 128``, 16 channels,
``C = 1`` and ``L = 4,096`` at 97.0%. The lowest rows are all loads with one
channel on 8 chains, whose cubes leave the fewest spare bits (31 care bits
on 39 injected bits at ``L = 16``). Rows with a ``C`` that is not a power of
two encode at least 99.2%, the 96 rows of the ``SEP = 0`` builds at least
99.2% and the 16 rows of the ``SEP = 1`` build at least 99.3%. The sweep of
587 rows took 19.0 minutes with three processes on a shared machine.
``make topup-sweep-ci`` runs 21 of the rows with 1,000 and 100 cubes, among
them every build that missed the target before the rule of section 9.2 or
before the injectors were spaced for ``C``, three builds without upper
cells and one with a single upper cell. It took 33 seconds with three processes, and its lowest
row is 97.0% (1,024 chains, ``PRPG_W`` 24, ``C = 8``, ``L = 4,096``).

10 Store
========

The store holds ``STORE_WORDS`` 64-bit words on single-port SRAM macros
(``fakeram7_256x34``, 256 words by 34 bits), behind the ``amb_sram_sp``
wrapper. Even words are in bank 0 and odd words in bank 1, and each bank has
a low lane (bits 31:0) and a high lane (bits 63:32) of its own macro. Any two
consecutive words are in different banks, so the sequencer side can read two
in one cycle.

A macro word holds one lane and its two parity bits, as listed below.

.. list-table::
   :header-rows: 1

   * - Macro bits
     - Content
   * - 31:0
     - lane data
   * - 32
     - even parity, the XOR of data bits 0, 2, ..., 30
   * - 33
     - odd parity, the XOR of data bits 1, 3, ..., 31

A lane whose data is all zero has both parity bits 0. Any upset of one bit,
or of two adjacent bits, of a macro word makes its lane fail the check. The
parity bits are generated on every write, from APB, the TDR, the 1687 client
or the signature dump, and are written in the same macro access as the
data. They are not visible at any port. A port write can invert one of them
on purpose (section 20.6).

The store keeps data and parity through ``rst_ni``. After power-up both are
random, so software must write every lane that a session or a bisection run
checks (section 20.1) before it starts one, and every lane that it reads
through a port. The dump region must overlap none of the seed, golden and
mask regions. The configuration check does not test this, and no order is
given between a dump and a later read of the same word.

Each bank grants one access per cycle. The sequencer-side clients are served
by fixed priority in the order dump write, golden read, stream read, seed
read, mask read. APB gets every slot that no client uses and, after it has
waited three cycles, the next slot. A read returns its data and parity
``MEM_LATENCY = 2`` cycles after its grant. The parity bits ride in the same
read register as the data and are checked where the word is used, not in
the read path, so the latency, the prefetch lead and the store traffic
budget are those of release 2.0.

From load 1 on, every store word that a load uses is read during the load
before it, and a golden during the load that ends its interval (section
20.1), so the reads for one load have one pattern period to be granted. The heaviest load in
range (``CHAINS = 1,024``, ``PRPG_W = MISR_W = 128``, a mask entry, a
reseed and an interval end with its dump on every load) makes 23 accesses,
at most 12 of them on one bank: 9 mask-list words, one seed word, one golden
word and one dump write. The shortest pattern period of such a load is 20
cycles (``L = 16``, ``d = 1``, launch-on-shift with SETTLE 1 and DEAD 0). A
port waits three cycles before it takes a slot from the sequencer, so APB,
the TDR and the 1687 client together take at most one slot in four of a
bank, and 15 of the 20 slots are left. A top-up load from the store reads no
seed. Its stream words, one for every four ticks at ``C = 16``, come with
``WARMUP*d`` more cycles, which gives at most 14 accesses on one bank against
at least 16 free slots (at ``WARMUP = 2``, the shortest warm-up at
``C = 16``). No prefetch is therefore late in any configuration in range,
and store traffic never lengthens the boundary overhead of section 4.3. The
sequencer enters BOUNDARY (section 11.3) only if the store is held longer
than these figures allow, which no port and no configuration in range does.

10.1 APB window
---------------

The store appears at byte addresses ``0x8000`` to ``0x8000 + 8*STORE_WORDS - 1``.
Byte address ``A`` selects word ``(A - 0x8000)/8``, low lane for
``A[2] = 0`` and high lane for ``A[2] = 1``. An access above the last word
ends with PSLVERR, writes nothing and returns zero. A store access completes
with between 1 and 7 wait states while neither the TDR nor the 1687 client holds
the APB store port, and a TDR or client store access holding it delays the
APB access by up to 7 more. A write must have ``PSTRB = 4'b1111``, else it
ends with PSLVERR and writes nothing. A write while a session or a bisection
run is in progress ends with PSLVERR and writes nothing. Reads are always allowed, and a read of
a word that the sequencer writes in the same cycle returns the old or the
new value, each with its own parity. A read whose lane fails its check
returns the lane as read with PSLVERR (section 20.4). The parity check adds
no wait state.

11 Registers
============

Registers are 32 bits at word-aligned byte addresses (``PADDR[1:0]`` is
ignored). A register access completes with exactly one wait state. An
access to an unmapped address below ``0x8000`` or a write to a read-only
register ends with PSLVERR, has no effect and returns zero. A register write
changes only the bytes whose PSTRB bit is set, so CTRL, IRQ_STATUS and
IRQ_ENABLE take a write only when ``PSTRB[0]`` is set. Reserved bits read as
zero, and the GROUP_ENABLE and SHAPE fields of groups at or above ``GROUPS``
are reserved. The TP_START, TP_CTRL and TP_OBS registers of phases at or above
``PHASES`` are unmapped.

Release 1.3 widened the start source to three bits, to make room for the
1687 client's code 4: ``STATUS.source`` at bits 11:9, the source field of
the error log entries (bits 10:8, whose old codes are unchanged) and
``sm_source_o``. STATUS bits 5:4 keep the two-bit field of release 1.1,
which reads 0 for a session started by the client.

Programming registers (``0x080`` to ``0x2FF``) are locked from the accepted
start of a session or a bisection run until the sequencer is idle again. A
write while locked ends with PSLVERR and leaves the register unchanged. A
write performed in the cycle in which the start or bisect request acts is
taken, and the check and the shadow see it. The lock applies to writes
performed from the next cycle, and the same holds for store writes (section
10.1). CTRL, IRQ_STATUS and IRQ_ENABLE
stay writable. Every programming register carries a parity bit (section
20.5).

Release 1.4 added the POWER register, the ``PWR_LIMIT`` field of BUILD3
and the outputs ``pwr_units_o`` and ``pwr_active_o``.

Release 2.1 added the store and register parity of section 20, the
injection bits of CTRL and STATUS bits 20:17.

ID holds the device code ``0x414D42`` and the release as a major and a
minor revision. This release is 2.1.

11.1 Map
--------

The register map is listed below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (bit range: name)
     - Reset
   * - 0x000
     - ID
     - RO
     - 3:0 minor revision, 7:4 major revision, 31:8 device
     - 0x414D4221
   * - 0x004
     - BUILD0
     - RO
     - 15:0 CHAINS, 31:16 MAX_LEN
     - build
   * - 0x008
     - BUILD1
     - RO
     - 7:0 PRPG_W, 15:8 MISR_W, 19:16 GROUPS, 24:20 CHANNELS
     - build
   * - 0x00C
     - BUILD2
     - RO
     - 8:0 SEEDS, 24:16 INTERVALS, 27:25 SE_PIPE, 31:28 log2(STORE_WORDS)
     - build
   * - 0x010
     - CTRL
     - WO
     - 0: start, 1: abort, 2: clear, 3: bisect, 4: inject_even, 5: inject_odd, 6: inject_reg, 7: inject_shadow (each acts when written 1), 15:8 inject_index (section 20.6), reads 0
     - 0
   * - 0x014
     - STATUS
     - RO
     - 0: busy, 1: done, 3:2 result (0 none, 1 pass, 2 fail, 3 incomplete), 5:4 source of release 1.1 (0 none or 1687 client, 1 SM, 2 APB, 3 TDR), 6: halted, 7: paused, 8: error, 11:9 source (0 none, 1 SM, 2 APB, 3 TDR, 4 1687 client), 16:12 state (section 11.3), 17 to 20: inject_even, inject_odd, inject_reg and inject_shadow pending (section 20.6)
     - 0
   * - 0x018
     - FAIL_INTERVAL
     - RO
     - 7:0 first failing interval, 31: valid
     - 0
   * - 0x01C
     - PROGRESS
     - RO
     - 23:0 current load, 31:24 current interval
     - 0
   * - 0x020
     - STALLS
     - RO
     - 15:0 stall cycles of the last session, saturating
     - 0
   * - 0x024
     - IRQ_STATUS
     - W1C
     - 0: done, 1: fail, 2: error, 3: refused, 4: bisect
     - 0
   * - 0x028
     - IRQ_ENABLE
     - RW
     - 4:0 enables of the IRQ_STATUS bits
     - 0
   * - 0x02C
     - ERR_STATUS
     - RO
     - 3:0 entries, 4: overflow
     - 0
   * - 0x030 to 0x04C
     - ERR_LOG0 to ERR_LOG7
     - RO
     - 7:0 code, 10:8 source (codes of ``STATUS.source``), 31:16 detail
     - 0
   * - 0x050 to 0x06C
     - FAIL_MAP0 to FAIL_MAP7
     - RO
     - bit ``k mod 32`` of FAIL_MAP ``k/32`` for interval ``k``
     - 0
   * - 0x070
     - BUILD3
     - RO
     - 3:0 PHASES, 14:8 TP_CTRL, 22:16 TP_OBS, 31:24 PWR_LIMIT
     - build
   * - 0x080
     - MODE
     - RW, locked
     - 0: TOPUP, 1: PLAIN, 3:2 DIVIDER (d = 2^value), 4: DOUBLE_PULSE, 5: STAGGER, 6: LAUNCH_ON_SHIFT, 8: STATIC_MASK_ENABLE, 9: PATTERN_MASK_ENABLE, 10: DUMP_ENABLE, 11: STREAM_FROM_STORE, 12: SIG_UNLOAD, 23:16 GROUP_ENABLE
     - GROUP_ENABLE all existing groups, rest 0
   * - 0x084
     - LENGTH
     - RW, locked
     - 12:0 shift length ``L``
     - 16
   * - 0x088
     - CAPTURE
     - RW, locked
     - 3:0 SETTLE, 7:4 DEAD, 11:8 GAP
     - 0x112
   * - 0x08C
     - SHAPE
     - RW, locked
     - 3 bits per group from bit 0: ``k`` of group ``g`` in ``3g+2:3g``
     - k = 1 for every existing group (0x249249 with 8 groups)
   * - 0x090
     - HOLD
     - RW, locked
     - 10:0 HOLD, 26:16 STRIDE
     - 0x00010000
   * - 0x094
     - PATTERNS
     - RW, locked
     - 15:0 INTERVAL_LENGTH, 24:16 INTERVALS
     - 0x00010001
   * - 0x098
     - RESEED
     - RW, locked
     - 15:0 RESEED_PERIOD, 24:16 SEED_COUNT
     - 0x00010000
   * - 0x09C
     - TOPUP
     - RW, locked
     - 4:0 CHANNELS (active channels ``C``)
     - 1
   * - 0x0A0
     - TIMEOUT0
     - RW, locked
     - 15:0 power timeout, 31:16 quiesce timeout
     - 0x01000100
   * - 0x0A4
     - TIMEOUT1
     - RW, locked
     - 15:0 tile-reset timeout
     - 0x0100
   * - 0x0A8
     - WATCHDOG
     - RW, locked
     - 31:0 watchdog
     - 0
   * - 0x0B0
     - SEED_BASE
     - RW, locked
     - 11:0 word address
     - 0
   * - 0x0B4
     - GOLD_BASE
     - RW, locked
     - 11:0 word address
     - 0
   * - 0x0B8
     - DUMP_BASE
     - RW, locked
     - 11:0 word address
     - 0
   * - 0x0BC
     - SMASK_BASE
     - RW, locked
     - 11:0 word address
     - 0
   * - 0x0C0
     - PMASK_BASE
     - RW, locked
     - 11:0 word address
     - 0
   * - 0x0C4
     - PMASK_COUNT
     - RW, locked
     - 11:0 entries
     - 0
   * - 0x0C8
     - STREAM_BASE
     - RW, locked
     - 11:0 word address
     - 0
   * - 0x0CC
     - STREAM_WORDS
     - RW, locked
     - 11:0 words
     - 0
   * - 0x0D0
     - TP_PHASES
     - RW, locked
     - 3:0 phases in use
     - 1
   * - 0x0D4
     - POWER
     - RW, locked
     - 7:0 PWR_UNITS, session cost in budget units (section 2.2)
     - 1
   * - 0x0D8
     - BISECT
     - RW, locked
     - 7:0 BISECT_INTERVAL (interval ``k`` of a bisection run)
     - 0
   * - 0x0DC
     - BISECT_BASE
     - RW, locked
     - 11:0 word address of the bisection table
     - 0
   * - 0x100 to 0x10C
     - POLY0 to POLY3
     - RW, locked
     - bits ``32n+31`` to ``32n`` of the ring feedback mask, bits at or above ``PRPG_W`` read 0
     - default polynomial
   * - 0x200 to 0x21C
     - TP_START0 to TP_START7
     - RW, locked
     - 23:0 first pattern of phase ``j`` (register ``0x200 + 4*j``)
     - 0
   * - 0x240 to 0x27C
     - TP_CTRL0 to TP_CTRL15
     - RW, locked
     - control-point enable mask of phase ``j``, bits ``32*w+31`` to ``32*w`` in register ``0x240 + 8*j + 4*w``, bits at or above ``TP_CTRL`` read 0
     - 0
   * - 0x280 to 0x2BC
     - TP_OBS0 to TP_OBS15
     - RW, locked
     - observe-point enable mask of phase ``j``, bits ``32*w+31`` to ``32*w`` in register ``0x280 + 8*j + 4*w``, bits at or above ``TP_OBS`` read 0
     - 0
   * - 0x300
     - BISECT_STATUS
     - RO
     - 0: busy, 1: done, 4:2 cause (sections 19.5 and 20.3), 12:8 replays
     - 0
   * - 0x304
     - BISECT_PATTERN
     - RO
     - 23:0 first failing pattern, 31: valid
     - 0
   * - 0x310 to 0x31C
     - BISECT_SIG0 to BISECT_SIG3
     - RO
     - bits ``32w+31`` to ``32w`` of the signature of the first failing prefix in register ``0x310 + 4*w``, bits at or above ``MISR_W`` read 0
     - 0
   * - 0x8000 up
     - store window
     - RW
     - section 10.1
     - kept

11.2 Commands
-------------

A CTRL write is performed in the cycle in which the register file takes its
data, and it acts two cycles later. An APB write is performed in its first
access cycle (the wait state), so it acts in the cycle after its last APB
cycle, the one with PREADY high. A TDR or 1687 client write also acts two
cycles after it is performed, so writes from several ports performed in one
cycle act together. A rising level of ``sm_start_i`` or ``sm_abort_i`` acts
in the cycle after the first cycle in which it is high. The request cycle
of a command is the cycle before the one in which it acts. It is the last
APB cycle of an APB write, the cycle after the one in which a TDR or 1687
client write is performed, and the first cycle in which ``sm_start_i`` or
``sm_abort_i`` is high. Section 15 gives the outcome of commands that act in
the same cycle.

When one write sets several bits, clear acts first, then start, then bisect,
then abort. ``clear`` clears the posted result, ``sm_done_o``, the fail map,
the first failing interval, the error log, STALLS and the bisection results
(BISECT_STATUS done, cause and replays, BISECT_PATTERN and BISECT_SIG0 to
BISECT_SIG3) while the sequencer is idle, and restarts the tile-reset wait
while it is halted. It leaves the start source (``STATUS.source`` and
``sm_source_o``) and IRQ_STATUS unchanged. Otherwise it has no effect.
``bisect`` starts a bisection run (section 19.2) and acts in the cycle in
which a start would act. A start that is accepted wins over a bisect request
of the same cycle, which is then refused, and an abort in the same write as a
bisect request aborts the new run. The injection bits and ``inject_index``
take effect in the cycle in which the write acts (section 20.6), and
``clear`` leaves them unchanged.

11.3 Sequencer state
--------------------

``STATUS.state`` reads the sequencer state with the codes listed below. A
state that lasts one cycle can be missed by a polling read, so software
must not wait for one.

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Meaning
   * - 0
     - IDLE
     - no session
   * - 1
     - CHECK
     - configuration check of an accepted start
   * - 2
     - HS_WAIT
     - handshakes of the previous session still completing
   * - 3
     - PWR_WAIT
     - ``pwr_req_o`` high, waiting for ``pwr_grant_i``
   * - 4
     - QUIESCE
     - ``quiesce_req_o`` high, waiting for ``quiesce_ack_i``
   * - 5
     - ISOLATE
     - the cycle in which ``isolate_o`` rises
   * - 6
     - INIT
     - seeds loading, before ``scan_en_o`` rises
   * - 7
     - LOAD
     - a load shifting
   * - 8
     - CAPTURE
     - capture window, or the settle before load 0
   * - 9
     - BOUNDARY
     - waiting for late store words of the next load, never entered in range (section 10)
   * - 10
     - PAUSE
     - grant withdrawn in mid-session
   * - 11
     - DRAIN
     - last signatures being compared and dumped
   * - 12
     - TEST_OFF
     - the cycle in which ``test_mode_o`` falls
   * - 13
     - RESET_WAIT
     - ``tile_reset_req_o`` high, waiting for ``tile_reset_ack_i``
   * - 14
     - RESET_HALT
     - halted after a tile-reset timeout
   * - 15
     - RELEASE
     - the cycle in which ``isolate_o`` falls
   * - 16
     - POST
     - result being posted
   * - 17
     - ABORT
     - abort taken, for one cycle

12 Test-data register
=====================

The TDR is 50 bits, shifted least significant bit first. Bits 31 to 0 hold
data, bits 47 to 32 an APB byte address and bit 48 the write flag. On
capture, bit 49 holds the error flag of the last command.

On Update-DR a command is performed as an APB access at that address (write
when bit 48 is set, else read), with the same locks and errors. On the next
Capture-DR the register loads the data read by the last read (zero after a
write or an error, except a store parity error of section 20.4), the address and write flag of the last command and its
error flag. A command still in progress at Capture-DR is captured with the
error flag set and zero data, and an Update-DR while a command is in
progress records the new command with the error flag and performs nothing.
A command is in progress while its request is held, the cycle in which it
completes included, so an Update-DR seen in that cycle also replaces the
completed command's result with the error record.
Update-DR is acted on only when Capture-DR has been seen since the last
``rst_ni`` or ``tap_reset_i``, so a reset in mid-shift never performs a
partial command.

``tck_i``, ``tdi_i`` and the five state inputs are synchronized by two flops
and TCK edges are detected in ``clk_i``. Each TCK high and low phase must
last at least 4 ``clk_i`` cycles (TCK at most ``clk_i/8``). The state inputs
are latched at the synchronized falling edge of TCK and acted on at the next
rising edge (capture, shift), ``tdi_i`` is taken at the rising edge, and
Update-DR is acted on at the falling edge inside Update-DR. A command is
performed in the fourth ``clk_i`` cycle after the one in which TCK falls in
Update-DR at ``tck_i`` (``ijtag_tck_i`` for the 1687 client), one cycle
later when that edge falls inside the sampling window of the first
synchronizer flop. ``tdo_o`` changes
after each synchronized falling edge, presenting the next bit a whole TCK
period before the TAP samples it, and presents bit 0 of the captured value
while Capture-DR is seen. A register access completes in about 4 cycles and a
store access in at most 16 when the 1687 client leaves the store port free,
so at ``clk_i/8`` a store read needs one Run-Test/Idle cycle before the next
Capture-DR. An APB access and a TDR
access performed in the same cycle are both performed, APB first.
``tap_reset_i`` clears the TDR alone, and a command already in progress
completes with its response discarded.

13 Status and safety manager
============================

13.1 Error log
--------------

The error log holds the first eight errors since the last clear. A further
error sets the overflow flag and is not stored. The source field of an entry
is the start source of the session or bisection run the error belongs to, for
ERR_START_REFUSED the source of the refused start or bisect request, and for
an ERR_STORE_PARITY of a port-side read the port (section 20.4). The
source of an abort is given in the detail of ERR_ABORT. The codes are listed
below.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Detail
   * - 0x01
     - ERR_CONFIG
     - failing check (section 3.5)
   * - 0x02
     - ERR_PWR_TIMEOUT
     - 0
   * - 0x03
     - ERR_QUIESCE_TIMEOUT
     - 0
   * - 0x04
     - ERR_GRANT_TIMEOUT
     - number of the load that waited for the grant, bits 15:0
   * - 0x05
     - ERR_ABORT
     - abort source in bits 2:0
   * - 0x06
     - ERR_WATCHDOG
     - number of the load of the last tick, bits 15:0
   * - 0x07
     - ERR_RESET_TIMEOUT
     - 0
   * - 0x08
     - ERR_START_REFUSED
     - 0
   * - 0x09
     - ERR_HANDSHAKE_BUSY
     - 0
   * - 0x0A
     - ERR_STREAM_EMPTY
     - reserved, never logged (stream stalls count in STALLS, section 9.4)
   * - 0x0B
     - ERR_STORE_PARITY
     - 11:0 store word, 12 lane, 15:13 reader (section 20.3)
   * - 0x0C
     - ERR_CONFIG_PARITY
     - 7:0 register index (section 20.5)

The load numbers in the details count from load 0 of the session, or of
the replay in progress in a bisection run, where load ``E`` of replay ``r``
has the number ``E``. The detail of ERR_WATCHDOG is the number of the load
of the last tick on ``chain_shift_en_o`` (section 4.2) up to and including
the cycle in which the watchdog acts, and 0 when the session, or the replay in progress, has had no tick.
A replay is in progress from its ISOLATE cycle (section 19.3), so a watchdog
that acts in the gap before that cycle gives load ``E`` of the replay before.
The detail of ERR_GRANT_TIMEOUT is the number of the load that waited for
the grant: 0 when no tick has been given, else one more than the number of
the load of the last tick. Both passes of a split load carry the number of
their load, and the final unload is load ``P`` (load ``E`` in a replay).
Warm-up ticks of a top-up load, which set no bit of ``chain_shift_en_o``,
are not counted. Only bits 15:0 of the number are kept. PROGRESS does not
follow this rule, because it shows the load being prepared, which can run
one load ahead of the last tick.

A bisection run logs its errors with the codes and details of a session. A
run that the configuration check refuses logs ERR_CONFIG with the check
code, and a run that ends aborted, on a timeout or on a parity error logs
the one entry a session would log for that event (ERR_ABORT, ERR_WATCHDOG,
ERR_GRANT_TIMEOUT, ERR_PWR_TIMEOUT, ERR_QUIESCE_TIMEOUT, ERR_HANDSHAKE_BUSY,
ERR_RESET_TIMEOUT, ERR_STORE_PARITY or ERR_CONFIG_PARITY). A tile-reset timeout after an abort, the watchdog or a
grant timeout or a parity error logs ERR_RESET_TIMEOUT as a second entry, after the first, and
every later expiry of the restarted wait while halted (section 3.6) logs one
more. A run that ends with the cause found or not reproduced
logs nothing, because a failing replay is its expected outcome. A bisect
request that is refused logs ERR_START_REFUSED with its own source. When a
start and a bisect request are both refused in one cycle, one entry is
logged, with the source of the start. Every logged entry sets the ``error``
interrupt bit. An error that only sets the overflow flag also sets the
``error`` interrupt bit.

13.2 Outputs
------------

``sm_busy_o`` is high from the accepted start of a session until the
sequencer is idle. ``sm_done_o``, ``sm_pass_o``, ``sm_fail_o``, ``sm_error_o``,
``sm_fail_interval_o`` and ``sm_source_o`` show the posted result and hold
until the next accepted start of a session or a CTRL ``clear`` while idle,
which clears all of them but ``sm_source_o`` (section 11.2). A bisection run
changes none of these seven outputs from its accepted start until the sequencer is idle
again, so ``sm_busy_o`` stays low during a run. ``sm_refused_o`` still pulses
for an ``sm_start_i`` refused while a run is in progress. ``sm_fail_interval_o`` is zero when no
interval failed. ``irq_o`` is the OR of the IRQ_STATUS bits whose enable is
set, registered.

14 Reset
========

``rst_ni`` must stay low across at least one rising edge of ``clk_i``, which
a reset synchronizer guarantees. It returns every output to zero (``test_mode_o``, ``isolate_o``,
``scan_en_o``, every enable, every request) and clears every control state,
the registers and the error log. The store keeps its contents. While
``rst_ni`` is low ``pready_o`` is low, so no APB transfer completes, and the
TDR ignores the TAP. The tile's scan-enable stages are not cleared by
``rst_ni`` unless the tile resets them, so ``se`` may keep earlier levels of
``scan_en_o`` for up to ``SE_PIPE`` cycles after ``rst_ni`` falls. Every
shift and capture enable is low from the first cycle of the reset, so no
chain is clocked in those cycles. Acknowledges that are high when ``rst_ni`` rises are
treated as handshakes in progress, and no request rises until its
acknowledge has been sampled low after the reset (section 3.3). A level of
``sm_start_i`` or ``sm_abort_i`` that is high at the first rising edge of
``clk_i`` after ``rst_ni`` rises is taken as the level before it, so it
starts or aborts nothing until it has been seen low. ``pwr_active_o`` is zero
from the first cycle of the reset, and ``pwr_units_o`` stays zero afterwards
until the next session loads its cost (section 2.2), which is only after a
grant that was high when ``rst_ni`` rose has been seen low. The first APB access after
``rst_ni`` rises is served normally. ``rst_ni`` clears the pending injection
bits and ``inject_index`` (section 20.6), so a write performed in the first
cycle after the reset is not injected. Every programming register leaves
reset with a matching parity bit. The store keeps the data and parity of
every word. A store word that an APB, TDR or client write or a signature
dump is writing when ``rst_ni`` falls is undefined afterwards in data and
parity, so it can fail its check until it is written again, and every other
word keeps its value. The macro inputs change only at clock edges and
``rst_ni`` blocks the macro access while it is low, so a falling ``rst_ni``
cannot move a write to another word.

After power-up ``se`` is unknown until ``SE_PIPE`` rising edges of
``clk_i`` have passed with ``rst_ni`` low, because the tile's stages have no
reset of their own.

``tap_reset_i`` clears the TDR shift register, its captured value and its
Capture-DR flag, and has no other effect. Neither ``tap_reset_i`` nor
``ijtag_reset_ni`` touches the pending injection bits.

A low ``ijtag_reset_ni`` clears the 1687 client alone (section 18.4). While
``rst_ni`` is low the client is held in reset with ``ijtag_so_o`` low, and
its SIB is closed afterwards, so the SoC resets the network together with the
block, or the retargeter reads the path again, before the next access
through the client.

15 Requests that meet
=====================

The outcome where two requests meet on one register, store word or
resource is listed below.

Commands meet when they act in the same cycle, which section 11.2 gives for
each source. A rising level of ``sm_start_i`` or ``sm_abort_i`` therefore
meets an APB write whose last cycle is the first cycle in which the level is
high, and a TDR or 1687 client write performed in the same cycle as that APB
write. The posting cycle of a run is defined in section 19.5. The posting
cycle of a session is the second cycle before ``sm_done_o`` rises, and the
sequencer is idle from the second cycle after it unless it halts.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - starts from two, three or four sources in one cycle
     - one session, source by priority ``sm_start_i``, APB, TDR, 1687 client
   * - start while not idle
     - refused, logged, no effect on the session
   * - APB, TDR and 1687 client accesses in one cycle, on one register or on different ones
     - all performed, APB first, then the TDR, then the client, so a register written by all three keeps the client's value and a read sees the writes that come before it in that order
   * - CTRL written by two or three of APB, the TDR and the 1687 client in one cycle
     - the written bits are combined, then clear, start, bisect and abort act in that order (section 11.2), a start gives one session with the source by priority and no refusal is logged for the others
   * - TDR or 1687 client access while the other, or APB, uses the APB store port
     - a TDR or client store access asks for the port in the cycle after it is performed, waits until the port is free, then APB before the TDR before the client
   * - abort and result posting in one cycle
     - the result stands, the abort is ignored
   * - abort (CTRL from any port or ``sm_abort_i``) or the watchdog in the posting cycle of a session or a run, or in the cycle after it
     - ignored, the result and the error log are those without the abort, and no ERR_ABORT or ERR_WATCHDOG entry is logged
   * - abort or the watchdog in the cycle in which the configuration check refuses, or a handshake-busy, power or quiesce timeout expires
     - ignored, that cycle is the posting cycle, so the refusal or the timeout gives the result and its entry (ERR_CONFIG and the cause refused, or the timeout's entry and the cause timeout)
   * - abort while halted after a tile-reset timeout
     - ignored
   * - clear while busy
     - no effect on the result, restarts the reset wait when halted
   * - APB and the sequencer on one store bank
     - the sequencer client wins unless APB has waited three cycles
   * - APB read of a word being dumped
     - old or new value, each with its own parity, so neither fails its check
   * - APB write to the store or a programming register in a session
     - PSLVERR, no effect
   * - bisect request and an accepted start in one cycle, from one port or from several
     - the session runs, the bisect request is refused and logged with its source
   * - ``sm_start_i`` and a bisect request from one, two or three ports in one cycle, while idle
     - the session runs with source 1 (SM), one ERR_START_REFUSED entry with the source of the bisect request by priority APB, TDR, 1687 client, the ``refused`` interrupt bit is set and ``sm_refused_o`` does not pulse
   * - start from APB and a bisect request from the TDR, the 1687 client or both in one cycle, while idle
     - the session runs with source 2 (APB), one ERR_START_REFUSED entry with source 3 (TDR) when the TDR wrote bisect, else 4 (1687 client)
   * - start and bisect request in one cycle while not idle
     - both refused, one ERR_START_REFUSED entry with the source of the start by priority, ``sm_refused_o`` pulses when that source is ``sm_start_i``
   * - bisect requests from two or three of APB, the TDR and the 1687 client in one cycle
     - one run, source by priority APB, TDR, 1687 client, no refusal logged for the others
   * - bisect request while not idle, a session or a run in progress
     - refused, logged, no effect on what runs or on the bisection results
   * - bisect request or start while halted after the tile-reset timeout of a run
     - refused, logged, no effect on the posted bisection result
   * - start or ``sm_start_i`` while a run is in progress
     - refused, logged, ``sm_refused_o`` pulses for ``sm_start_i``, the run goes on
   * - abort between two replays
     - as an abort inside a replay, the run ends aborted (section 19.6)
   * - abort in the same CTRL write as a bisect request
     - the new run is aborted before ``pwr_req_o`` rises, cause aborted, replays 0
   * - clear while a run is in progress
     - no effect on the session results or the bisection results
   * - APB, TDR or 1687 client write to the store or a programming register in a run
     - PSLVERR or the command's error flag, no effect
   * - a sequencer-side parity error (section 20.3) acting in the same cycle as an abort or the watchdog
     - the session or run ends on the parity error, which alone is logged, and no ERR_ABORT or ERR_WATCHDOG entry is logged
   * - a parity error acting in the same cycle as the expiry of the power timeout on a withdrawn grant
     - the parity error is logged and ERR_GRANT_TIMEOUT is not
   * - a parity error while the session or run is paused on a withdrawn grant
     - ends it as an abort in the pause, the enables being low already
   * - a parity error in the cycle in which the configuration check refuses a request or a step-3 timeout expires
     - ignored, because that cycle posts the refusal or the timeout
   * - a store parity error and a configuration parity error acting in one cycle
     - only ERR_STORE_PARITY is logged
   * - a parity error after an abort, the watchdog, a timeout or another parity error has acted
     - ignored, nothing more is logged
   * - an abort or the watchdog after a parity error has acted
     - ignored, as during steps 6 and 7
   * - a CTRL write that sets an injection bit acting in the cycle in which a port store write is presented (section 20.6), a programming-register write is performed or a shadow load is made
     - that write or load is not injected, and the bit stays pending for the next one
   * - inject_reg pending and programming-register writes from two or three of APB, the TDR and the 1687 client in one cycle
     - the first accepted write in the order APB, TDR, client is injected and clears the bit, and the others are stored with correct parity
   * - an injection bit written 1 while it is pending
     - it stays pending, and one write or load is injected
   * - a pending injection bit and a refused store or register write, a dump write or a start refused by the configuration check
     - the bit stays pending
   * - a port-side ERR_STORE_PARITY entry and a sequencer entry that show from the same cycle
     - both are logged, the sequencer's first, and when only one entry is free the port's sets the overflow flag
   * - an IRQ_STATUS write that clears a bit, and an event that sets that bit, a cycle or two apart
     - a write performed in cycle ``w`` clears the bits of the events that show in IRQ_STATUS by cycle ``w + 1``, and an event that shows from ``w + 2`` leaves its bit set. The ``done`` bit shows from the second cycle after the posting cycle, so it survives a write performed in that cycle and is cleared by one performed in the next
   * - a CTRL ``clear`` and a port-side ERR_STORE_PARITY entry, the read completing in cycle ``c``
     - a clear that acts in cycle ``c`` or earlier leaves the entry, and one that acts from ``c + 1`` removes it while the ``error`` interrupt bit stays set

16 Unit boundaries
==================

The units and the signals between them are fixed in ``amb_pkg``. The main
ones are listed below.

.. list-table::
   :header-rows: 1

   * - Signal
     - Type
     - From, to
     - Meaning
   * - ``cfg``
     - ``cfg_t``
     - amb_regs to all
     - shadow configuration, stable in a session
   * - ``cmd``
     - ``cmd_t``
     - amb_regs to amb_seq
     - start, abort, clear and bisect pulses with sources
   * - ``load_ctl``
     - ``load_ctl_t``
     - amb_seq to datapath units
     - load number and flags, ``load_start`` pulse one or more cycles before the load's first tick
   * - ``tick``
     - ``tick_t``
     - amb_seq to datapath units
     - one shift tick, with its flags
   * - ready signals
     - logic
     - amb_prpg, amb_xmask to amb_seq
     - next reseed seed and next masks are in place
   * - ``word_ready``
     - logic
     - amb_decomp to amb_seq
     - a channel word is buffered for the next top-up tick
   * - ``word_count``
     - logic [4]
     - amb_decomp to amb_seq
     - channel words for ticks not yet issued, 0 to 8: from the store those buffered, with the accounting of ``word_ready``, and from the pins every word requested and not yet taken, because each lands two cycles after its request
   * - ``inject``
     - logic [CHANNELS]
     - amb_decomp to amb_prpg
     - channel word injected at the current tick
   * - ``sig_room``
     - logic
     - amb_misr to amb_seq
     - the signature queue can take the signature of the next interval-end tick
   * - ``chan_comp``
     - logic [CHANNELS]
     - amb_xmask to amb_misr
     - channel compactor output of an observed slice, with its valid tag
   * - ``occ_start``, ``occ_done``
     - logic
     - amb_seq, amb_occ
     - capture window begins, issued ``SE_PIPE`` cycles ahead of ``se`` and only after ``occ_done`` of the initial settle or of the last window; the settle after the rise of ``se`` has ended and the next tick may issue
   * - ``scan_on``
     - logic
     - amb_seq to amb_occ
     - scan enable wanted, falls ``SE_PIPE`` cycles ahead of ``se`` at the end of the final unload
   * - ``sig_report``
     - ``sig_report_t``
     - amb_misr to amb_status, amb_seq
     - one interval compared
   * - store clients
     - ``mem_req_t``, ``mem_rsp_t`` per bank
     - units to amb_mem
     - requests held until granted, read data and its parity (``rpar``) ``MEM_LATENCY`` after the grant
   * - APB store port
     - ``apb_store_req_t``, ``apb_store_rsp_t``
     - amb_regs to amb_mem
     - one port store access, with the parity bits to invert (``inject``) and the read's parity failure (``error``)
   * - ``store_err``
     - ``parity_err_t [READERS]``
     - amb_prpg, amb_xmask, amb_misr, amb_decomp to amb_seq
     - one failing store check per reader, indexed by ``READER_x`` (section 20.2)
   * - ``program_parity``
     - ``reg_parity_t``
     - amb_regfile to amb_seq_check
     - lowest programming register that fails its parity, for check 28
   * - ``shadow_timing_fail``
     - logic
     - amb_regfile to amb_seq, amb_occ, amb_hold
     - MODE, CAPTURE or DUMP_BASE shadow fails its parity, from the shadow flops with no register stage
   * - ``shadow_parity``
     - ``reg_parity_t``
     - amb_regfile to amb_seq
     - lowest other shadowed register that fails its parity, two cycles after the shadow shows it
   * - ``err_report``, ``result_post``
     - ``err_report_t``, ``result_post_t``
     - amb_seq to amb_status
     - one logged error, one posted result
   * - ``tdr_req``, ``tdr_rsp``, ``ijtag_req``, ``ijtag_rsp``
     - ``bus_req_t``, ``bus_rsp_t``
     - amb_tdr, amb_ijtag to amb_regs
     - one register or store command, request held until its ``done`` pulse
   * - ``status``
     - ``status_t``
     - amb_status to amb_regs, amb_ijtag
     - status image of the registers and of the client's status register
   * - ``cfg.tp``
     - ``tp_cfg_t``
     - amb_regs to amb_tp
     - shadow phase table
   * - ``test_mode_next``
     - logic
     - amb_seq to amb_tp
     - level of ``test_mode_o`` in the next cycle
   * - ``replay_sig``
     - ``replay_sig_t``
     - amb_misr to amb_bisect (inside amb_seq)
     - one valid cycle at the end of a replay, with the MISR value of its prefix and golden ``m``
   * - ``bisect_result``
     - ``bisect_result_t``
     - amb_bisect to amb_regs
     - image of BISECT_STATUS, BISECT_PATTERN and BISECT_SIG0 to BISECT_SIG3
   * - ``bisect_run``, ``bisect_post``
     - logic
     - amb_seq to amb_status
     - a bisection run holds the sequencer, and a run posts its result

17 Test-point enables
=====================

The tile can carry ``TP_CTRL`` control points and ``TP_OBS`` observe points,
inserted where random patterns find faults hard to excite or to observe.
Each point has an enable from the block. A control point forces its node
while enabled, and an observe point captures its node into a scan cell
while enabled. A BIST session is split into up to ``PHASES`` phases, each
with its own pair of enable masks, in the manner of multi-phase test-point
insertion. With every enable low the tile behaves as it does without test
points.

17.1 Phase table
----------------

The phase table is held in registers (TP_PHASES, TP_START, TP_CTRL and
TP_OBS), which are programming registers, shadowed at the start and locked
in a session like the others. It adds no store traffic. Phase ``j`` is in
use when ``j < TP_PHASES`` and covers the patterns from ``TP_START[j]`` up to
``TP_START[j+1] - 1``, the last phase in use up to ``P - 1``. Its enables are
``TP_CTRL`` mask ``j`` on ``tp_ctrl_en_o`` and ``TP_OBS`` mask ``j`` on
``tp_obs_en_o``. The configuration check (code 22) refuses a table whose
phase 0 does not start at pattern 0 or whose starts do not ascend strictly
below ``P``. A phase may start on any pattern, a reseed, an interval's last
pattern and a pattern with a mask entry included. With the reset values
(one phase, both masks zero) every enable stays low.

17.2 Enable timing
------------------

``tp_ctrl_en_o`` and ``tp_obs_en_o`` are low in every cycle in which
``test_mode_o`` is low. In a BIST session they take the masks of the phase of
pattern ``p`` in the cycle of the first tick of load ``p``, the cycle in
which ``chain_shift_en_o`` first shows that load's first tick (section 4.2,
the first tick of the outer pass of a split load), and keep them until the
first tick of load ``p+1``. They change in no other cycle of the session, so the
enables are stable from the first tick of a load through its capture window,
and every capture sees the enables of its own pattern. Through the final
unload they keep the masks of pattern ``P - 1``, and they fall in the cycle
in which ``test_mode_o`` falls. A top-up session uses the masks of phase 0
from the first tick of load 0 that shifts the chains (the first tick after
its warm-up ticks) until ``test_mode_o`` falls.

After an abort or a watchdog that section 3.6 acts on after ``isolate_o``,
the enables are low from the second cycle after the request, with the shift
and capture enables. An abort that section 3.6 ignores leaves them as they
are. A low
``rst_ni`` clears them at once.

The enables change at the clock edge that begins the first tick, together
with ``chain_shift_en_o``. Shifting cells take the scan path, so the control
points' forcing gates have the whole load and the settle cycles to settle
before the capture that uses them.

18 IEEE 1687 client
===================

The 1687 client lets an IJTAG network reach the block beside the 1149.1
TDR. It behaves as a rising-edge segment of the network. A
segment-insertion bit (SIB) heads its segment. With the SIB closed the
segment is the SIB alone, and with it open the segment also holds a command
register in the TDR's format and a status register, so that a status poll
needs no command.

18.1 Segment
------------

The scan path of the open segment is listed below from ``ijtag_si_i`` to
``ijtag_so_o``. Bits leave at ``ijtag_so_o`` in the order SIB, status bit 0
to 31, command bit 0 to 49. The closed segment is the SIB alone, which then
takes ``ijtag_si_i`` directly.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Captures
     - Update
   * - command
     - 50
     - result of the last command, as the TDR (section 12)
     - performs the command, as the TDR
   * - status
     - 32
     - the status image below
     - none, shifted-in bits are discarded
   * - SIB
     - 1
     - its update stage (1 open)
     - its update stage takes the shifted bit

The SIB has a shift stage and an update stage, and the update stage selects
the path. The command and status registers capture, shift and update only
while the SIB's update stage is 1. At an update the SIB and the command
register act on the bits shifted in that scan, so a scan that opens the SIB
performs no command, and a scan that closes it performs the command shifted
in with it.

The status image is listed below.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - busy (``STATUS.busy``, also high in a bisection run)
   * - 1
     - done (``sm_done_o``)
   * - 2
     - pass (``sm_pass_o``)
   * - 3
     - fail (``sm_fail_o``)
   * - 4
     - error (``sm_error_o``)
   * - 6:5
     - result (``STATUS.result``)
   * - 7
     - first failing interval valid
   * - 15:8
     - first failing interval
   * - 19:16
     - error-log entries
   * - 20
     - error-log overflow
   * - 21
     - halted
   * - 22
     - paused
   * - 23
     - reserved, captures 0
   * - 31:24
     - code of the first error-log entry, 0 when the log is empty

18.2 Commands
-------------

A command is performed as an APB access with the same locks and errors,
exactly as a TDR command (section 12): a write when bit 48 is set, else a
read. The next capture loads the data of the last read (zero after a write
or an error, except a store parity error of section 20.4), the address and write flag of the last command and its error
flag. A command still in progress at a capture is captured with the error
flag set and zero data, and an update while a command is in progress
records the new command with the error flag and performs nothing. A CTRL
write from the client starts, aborts or clears with the source code 4. An
APB, a TDR and a client access performed in the same cycle are all
performed, in that order.

An update is acted on only when, since the client's last update or reset,
a capture and then at least one shift have been seen with the client
selected. Every update clears this record, whether it is acted on or not and
whether the client is selected or not. A reset in mid-shift therefore never
performs a partial command or opens the SIB, and a capture followed by an
update with no shift performs nothing.

Every other update with the SIB open performs the command shifted in, so a
scan that only polls the status register must shift in a harmless command.
A read has no side effect. The ICL gives the command register a default
load value of zero, a read of ID, and the shipped PDL procedures write every
command field in each scan, shifting a read of STATUS where they only poll.

18.3 Timing
-----------

``ijtag_tck_i`` and the other six inputs pass through two-flop synchronizers
and TCK edges are detected in ``clk_i``. At a synchronized rising edge of TCK
the client shifts or captures, taking ``ijtag_si_i`` from the sample taken
together with the last low sample of TCK. ``ijtag_so_o`` is the shift stage of
the SIB and changes at the ``clk_i`` edge that ends the cycle in which the
synchronized rising edge is seen, two to three ``clk_i`` cycles after the true
rising edge. Select and the three enables are taken from the last high
sample of TCK, before the synchronized falling edge, so a parent SIB that
deselects the client at the falling edge of its own update does not cut that
update short. They are acted on at the next synchronized rising edge (capture
and shift), and an update is acted on at the synchronized falling edge that
ends a TCK high phase with the update enable and select high, its command
being performed in the cycle that section 12 gives. A
command is captured as still in progress when its request is held in the
cycle in which the rising edge of the capture is seen, and an update seen in
a cycle in which the request is held, the completing cycle included, is
dropped with the error flag as section 18.2 states.

A TCK edge inside the sampling window of the first synchronizer flop can be
resolved either way and then be seen one cycle later. Counting this, the
sample of ``ijtag_si_i`` is taken between one ``clk_i`` cycle plus the flop's
hold time before the true rising edge and its setup time after it, and ``ijtag_so_o`` changes at
most three ``clk_i`` cycles plus the sampling window and the clock-to-output
delay after the true rising edge. Every TCK phase must be longer than one
cycle plus the sampling window, so that the first flop takes a clean sample of
each level, which two cycles give. A rising-edge segment after the client
takes ``ijtag_so_o`` one period after the rising edge, so the period must be
at least four cycles. A falling-edge TDO flop takes it at the falling edge, so
the high phase must be at least four cycles. Another client of this design
samples its scan input up to one cycle ahead of the edge, which adds a cycle
to the period. At 320 MHz the spare cycle covers the sampling window, the
clock-to-output delay and the next flop's setup time. The TCK limits are
listed below.

.. list-table::
   :header-rows: 1

   * - What follows the client
     - TCK high phase
     - TCK low phase
     - TCK period
     - TCK at 50% duty
   * - a rising-edge segment
     - at least 2 ``clk_i`` cycles
     - at least 2 ``clk_i`` cycles
     - at least 4 ``clk_i`` cycles
     - at most ``clk_i/4``
   * - a falling-edge TDO flop
     - at least 4 ``clk_i`` cycles
     - at least 2 ``clk_i`` cycles
     - at least 6 ``clk_i`` cycles
     - at most ``clk_i/8``
   * - another 1687 client of this design
     - at least 2 ``clk_i`` cycles
     - at least 2 ``clk_i`` cycles
     - at least 5 ``clk_i`` cycles
     - at most ``clk_i/5``

``ijtag_si_i`` must be stable from one ``clk_i`` cycle plus the synchronizer
flop's setup and hold time before each rising edge of TCK at ``ijtag_tck_i``
until that setup and hold time after it, so TCK at the client may lag TCK at
the segment before it by less than that segment's clock-to-output delay less
the setup and hold time. Select and the
enables must be stable from one ``clk_i`` cycle plus the synchronizer flop's
setup and hold time before each falling edge of TCK at ``ijtag_tck_i`` until
that hold time after it. Select may change at the falling edge itself, as it
does behind a parent SIB, so TCK at the client may lag TCK at the parent SIB
by less than the parent's clock-to-output delay less the hold time.
Inside the block, the paths from ``ijtag_tck_i`` and from each other client
input to their first synchronizer flops, each counted to its flop's clock,
differ by at most 8 ps at the fast corner and 20 ps at the slow corner, and
TCK at the client must lag by that much less in both rules above.
``ijtag_reset_ni`` must stay low for at least two ``clk_i`` cycles.

A register command completes in about 4 cycles and a store command in at most
16 when APB and the TDR leave the store port free. A command is finished at
the next capture when it completes within 3P - H - 3 cycles of its request,
where P and H are the TCK period and high phase in ``clk_i`` cycles and
Update-DR leads straight to Select-DR-Scan. Every Run-Test/Idle cycle in
between adds P, so at ``clk_i/4`` a store command needs three.

18.4 Resets
-----------

A low ``ijtag_reset_ni`` closes the SIB, clears both stages of the SIB, the
command register, its last result and the record of a capture and shift,
and has no other effect. A command in progress completes with its response
discarded, and a running session, the TDR and APB are not touched. While
``rst_ni`` is low the client is reset, ``ijtag_so_o`` is low, no bit is
taken and no command is performed, so the network reads zeros from the
client and loses the bits shifted into it. After either reset the first
scan of the network sees the closed segment.


19 Bisection
============

A bisection run finds the first failing pattern of a failing interval. After
a BIST session has failed in interval ``k``, software writes a table of
prefix goldens for that interval and starts a run with the session's
programming still in the registers. The run replays the session from pattern
0 several times under one power grant, one quiesce and one isolation. Each
replay compacts only the responses of the first ``m`` patterns of interval
``k`` and compares the MISR with golden ``m``, and a binary search over ``m``
finds the shortest failing prefix. Replays are needed because held chains
carry captured responses into the next pattern, so the stimulus of a pattern
depends on every earlier one. Load 0 shifts every chain, so each replay
starts from the same state.

The run leaves the failing session's results alone. Its own result goes to
the registers BISECT_STATUS, BISECT_PATTERN and BISECT_SIG0 to BISECT_SIG3,
with an interrupt bit of its own. In this section ``I`` is
``INTERVAL_LENGTH``, ``N`` is ``INTERVALS``, ``P = I*N``, ``k`` is
``BISECT_INTERVAL`` and ``MW = ceil(MISR_W/64)``.

19.1 Programming
----------------

Every programming register keeps the value it had for the failing session.
Two more are written, BISECT (the interval ``k``) and BISECT_BASE (the word
address of the table). Both are programming registers, shadowed at the start
and locked during the run like the others.

The table holds ``I`` entries of ``MW`` words. Entry ``m``, for ``m`` from 1
to ``I``, is golden ``m`` and lies at word ``BISECT_BASE + (m-1)*MW`` in the
golden format of section 8.3 (word ``w`` holds bits ``64*w`` to ``64*w+63``,
and bits at or above ``MISR_W`` are ignored). Golden ``m`` is the MISR value
of section 8.3 that starts from zero and absorbs, in tick order, the slices
of loads ``k*I+1`` to ``k*I+m`` of the session, which are the responses of
patterns ``k*I`` to ``k*I+m-1``. Golden ``I`` therefore equals the golden
value of interval ``k``.

The configuration check refuses a run whose table does not lie inside the
store (check 26) or overlaps another region (check 27). The regions that
check 27 compares with the table ``[BISECT_BASE, BISECT_BASE + I*MW)`` are
listed below. Two regions ``[a, a+x)`` and ``[b, b+y)`` overlap when both
hold at least one word and ``a < b+y`` and ``b < a+x``, so an empty mask list
overlaps nothing.

.. list-table::
   :header-rows: 1

   * - Region
     - Words
     - Compared
   * - seeds
     - ``[SEED_BASE, SEED_BASE + SEED_COUNT*SW)``
     - always
   * - goldens
     - ``[GOLD_BASE, GOLD_BASE + N*MW)``
     - always
   * - dumps
     - ``[DUMP_BASE, DUMP_BASE + N*MW)``
     - when ``DUMP_ENABLE`` is set
   * - static mask
     - ``[SMASK_BASE, SMASK_BASE + CW)``
     - when ``STATIC_MASK_ENABLE`` is set
   * - mask list
     - ``[PMASK_BASE, PMASK_BASE + PMASK_COUNT*(CW+1))``
     - when ``PATTERN_MASK_ENABLE`` is set

A top-up configuration is refused (check 24), and ``k`` must be below ``N``
(check 25).

19.2 Start
----------

A run is started by CTRL ``bisect`` written from APB, the TDR or the 1687
client. Its source code is that of a start from the same port (2, 3 or 4).
The safety manager has no bisection request. Requests that meet in one
cycle give one run with the source by the priority APB, TDR, 1687 client.
The request is accepted when the sequencer is idle and no start is accepted
in the same cycle. Otherwise it is refused like a start (section 3.1): it is
logged as ERR_START_REFUSED with its source, sets the ``refused`` interrupt
bit and changes nothing else.

An accepted request sets BISECT_STATUS busy and clears BISECT_STATUS done,
cause and replays, BISECT_PATTERN and BISECT_SIG0 to BISECT_SIG3. They read
so from the cycle after the CTRL write acts, together with STATUS.busy. From then until the sequencer is idle again,
STATUS.busy is high, STATUS.state shows the sequencer state and PROGRESS
shows the load and interval of the replay in progress. The programming
registers are locked and the store refuses writes as in a session.

The run then follows steps 1 to 7 of section 3.2, with the replays in place
of step 5. At step 1 the configuration check of section 3.5 runs with checks
24 to 27. A refused run ends at once with the cause refused, no replay and
``ERR_CONFIG``, and nothing is asserted at the ports. Steps 3, 4, 6 and 7
happen once per run, so ``pwr_req_o``, ``quiesce_req_o``, ``isolate_o`` and
``test_mode_o`` stay high from the first replay to the end of the last.

19.3 Replays
------------

A replay with prefix ``m`` runs the session from pattern 0 and ends after
load ``E = k*I + m``. Each replay begins as a session does at step 4. Seed 0
and the static mask are loaded, the CSR is filled, ``scan_en_o`` rises, and
the first tick of load 0 forces every shaper gate. Loads 0 to ``E`` are the
loads of the session with the same numbers, with the same seeds and reseeds,
per-pattern masks, held chains, capture mode, groups, test-point enables and
timing. Load ``E`` is therefore a split load when ``E = P`` and ``HOLD > 0``.
Load ``E`` ends as the final unload of a session does (section 4.3).
``se`` falls ``d`` cycles after its last tick and no capture follows, so the
responses of pattern ``E`` are never captured.

Only the slices of loads ``k*I+1`` to ``k*I+m`` enter the MISR, which is
zero before the first of them. After the last slice of load ``E`` the MISR
value is compared with golden ``m`` over ``MISR_W`` bits. The replay fails
when they differ and passes when they match. Golden ``m`` is read once per
replay through the store's golden client while the replay runs.

A replay makes no interval compare and no dump, changes no fail map bit, sends
no signature words on ``chan_out_o`` and holds no tick back for the signature
queue, whatever ``DUMP_ENABLE`` and ``SIG_UNLOAD`` are. ``chan_out_valid_o``
and ``chan_in_req_o`` stay low during the run. The test-point enables follow
section 17.2 within each replay and keep their value between replays until
the first tick of the next load 0.

STATUS.state follows section 11.3 within a replay. Between replays it shows
DRAIN while the verdict of the replay is awaited, ISOLATE for one cycle at
the start of the next replay, and INIT while the gap runs and seed 0 and the
masks load.

19.4 Search
-----------

Replay 1 uses ``m = I`` and confirms the failure. When it passes, the run
ends with the cause not reproduced after exactly one replay. When it fails,
the search starts with ``lo = 0`` and ``hi = I``. While ``hi - lo > 1``, the
next replay uses ``m = floor((lo + hi)/2)``. A failing replay sets
``hi = m`` and records its MISR value, and a passing one sets ``lo = m``.
The run then ends with the cause found, the first failing pattern
``k*I + hi - 1`` and the MISR value recorded for ``hi`` (that of replay 1
when ``hi`` stays ``I``). A run takes at most ``1 + ceil(log2(I))`` replays,
and one replay when ``I = 1``.

The example below has ``I = 6`` and a first failing response in pattern
``k*I + 3``.

.. list-table::
   :header-rows: 1

   * - Replay
     - ``lo``, ``hi`` before
     - ``m``
     - Outcome
     - ``lo``, ``hi`` after
   * - 1
     - 
     - 6
     - fail
     - 0, 6
   * - 2
     - 0, 6
     - 3
     - pass
     - 3, 6
   * - 3
     - 3, 6
     - 4
     - fail
     - 3, 4

The run ends after three replays with the pattern ``k*I + 3``. The reported
prefix ``hi`` always failed, and its prefix ``hi - 1`` passed or ``hi`` is 1.
When an error is cancelled in the MISR by a later one, failures are not
monotonic in ``m``, and a shorter failing prefix may then exist outside the
path of the search.

19.5 Results
------------

The run posts its result in the cycle in which a session would post its
own (step 7, at once for a refusal, a timeout before ``isolate_o`` or a
tile-reset timeout). BISECT_STATUS busy falls and done rises in one cycle,
and the ``bisect`` interrupt bit is set in the next, for every cause. The
posting cycle ``Q`` is the last cycle in which BISECT_STATUS reads busy. The
cycles that follow it are listed below.

.. list-table::
   :header-rows: 1

   * - Cycle
     - What changes
   * - ``Q + 1``
     - BISECT_STATUS reads done with the cause, replays, BISECT_PATTERN and BISECT_SIG0 to BISECT_SIG3 read the result
   * - ``Q + 2``
     - IRQ_STATUS ``bisect`` reads 1, the sequencer is idle (STATUS.busy 0, STATUS.state IDLE) unless it halted
   * - ``Q + 3``
     - ``irq_o`` is high when the ``bisect`` bit is enabled

The causes are listed below.

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
     - Meaning
   * - 0
     - none
     - no result since the last reset or clear, or a run in progress
   * - 1
     - found
     - replay 1 failed and the search ended
   * - 2
     - not reproduced
     - replay 1 passed
   * - 3
     - refused
     - the configuration check refused the run
   * - 4
     - aborted
     - an abort ended the run
   * - 5
     - timeout
     - the watchdog, a handshake or tile-reset timeout or a withdrawn grant ended the run
   * - 6
     - parity
     - a store word or the shadow failed its parity check (section 20.3)

The registers that each cause leaves are listed below.

.. list-table::
   :header-rows: 1

   * - Cause
     - BISECT_STATUS replays
     - BISECT_PATTERN
     - BISECT_SIG0 to BISECT_SIG3
   * - found
     - replays run, 1 to ``1 + ceil(log2(I))``
     - ``k*I + hi - 1``, valid set
     - MISR value recorded for ``hi``
   * - not reproduced
     - 1
     - 0
     - 0
   * - refused
     - 0
     - 0
     - 0
   * - aborted, timeout, parity
     - replays begun, the one cut short included
     - 0
     - 0

A replay counts as begun from its ISOLATE cycle, the cycle before its seed
load starts. BISECT_STATUS replays also shows the count so far while the
run is in progress. The
results hold until the next accepted bisect request, a CTRL clear while
idle or ``rst_ni``.

19.6 Abort, timeouts and reset
------------------------------

An abort, the watchdog, the grant pause and every timeout act on a run as
section 3.6 states for a session, in a replay and between replays alike. An
abort or the watchdog after ``isolate_o`` drops every shift, capture and
test-point enable and ``scan_en_o`` from the second cycle after the request,
also between replays, and the run then completes steps 6 and 7. An abort
reaches idle within 64 cycles under the conditions of section 3.6.

An abort from any source, or the watchdog, that acts during steps 6 and 7,
in the posting cycle ``Q`` (section 19.5) or in the cycle after it is
ignored. In a run, step 6 begins, for this rule, in the fifth cycle after
the last tick of load ``E`` of the last replay, or in the cycle before
``se`` falls after that load when that is later. An ignored abort or
watchdog changes neither the cause nor BISECT_STATUS replays, and nothing is
logged for it. When the configuration check refuses the run or a
handshake-busy, power or quiesce timeout expires, that cycle is ``Q``, so an
abort or the watchdog of the same cycle is ignored as well and the run ends
refused or on the timeout.

An abort ends the run with the cause aborted. The watchdog, a power,
quiesce or tile-reset timeout, ``ERR_HANDSHAKE_BUSY`` and a grant that stays
withdrawn past the power timeout end it with the cause timeout, and the
error log tells which (section 13.1). The first of these events gives the
cause. A tile-reset timeout after an abort therefore leaves the cause
aborted, and a tile-reset timeout after the search has ended gives the cause
timeout, with BISECT_PATTERN and BISECT_SIG0 to BISECT_SIG3 zero, even when
the search had found the pattern.

The ends of a run on a timeout are listed below. In every row the run's
own source is in the entry, the ``error`` and ``bisect`` interrupt bits are
set, the ``done`` and ``fail`` bits and the seven safety-manager outputs of
section 13.2 are unchanged, and BISECT_PATTERN and BISECT_SIG0 to
BISECT_SIG3 are zero.

.. list-table::
   :header-rows: 1

   * - Event
     - Entry and detail
     - BISECT_STATUS
     - Ports and state
   * - handshakes still busy at step 3
     - ERR_HANDSHAKE_BUSY, 0
     - cause timeout, replays 0, posted at once
     - no request rises, idle
   * - power timeout at step 3
     - ERR_PWR_TIMEOUT, 0
     - cause timeout, replays 0, posted at once
     - ``pwr_req_o`` stays high until ``pwr_grant_i`` is seen, then completes in the background, nothing else rises, idle
   * - quiesce timeout at step 3
     - ERR_QUIESCE_TIMEOUT, 0
     - cause timeout, replays 0, posted at once
     - ``pwr_req_o`` and ``quiesce_req_o`` complete in the background, ``isolate_o`` never rises, idle
   * - grant withdrawn past the power timeout, in a replay or before load 0 of a later one
     - ERR_GRANT_TIMEOUT, the load that waited (section 13.1)
     - cause timeout, replays begun, posted at step 7
     - as an abort after ``isolate_o``, then steps 6 and 7, idle
   * - watchdog after ``isolate_o``, in a replay or between replays
     - ERR_WATCHDOG, the load of the last tick (section 13.1)
     - cause timeout, replays begun, posted at step 7
     - as an abort after ``isolate_o``, then steps 6 and 7, idle
   * - watchdog before ``isolate_o``
     - ERR_WATCHDOG, 0
     - cause timeout, replays 0, posted at once
     - as an abort before ``isolate_o``, idle
   * - tile-reset timeout
     - ERR_RESET_TIMEOUT, 0, after the entry of any earlier abort or timeout
     - cause timeout, or the cause of the earlier event, replays as counted so far, posted at once
     - ``tile_reset_req_o``, ``isolate_o``, ``quiesce_req_o`` and ``pwr_req_o`` stay high, ``test_mode_o`` low, halted

After a tile-reset timeout the sequencer halts as section 3.6 states.
STATUS.busy and STATUS.halted stay high and STATUS.state reads RESET_HALT,
the programming registers stay locked and ``sm_busy_o`` stays low. A start,
``sm_start_i`` or a bisect request is refused and logged, an abort is
ignored, and CTRL ``clear`` restarts the wait without clearing the bisection
results. When ``tile_reset_ack_i`` is seen, ``tile_reset_req_o`` and
``isolate_o`` fall together, ``quiesce_req_o`` and ``pwr_req_o`` fall, and
the sequencer goes to idle without a second posting, so the ``bisect``
interrupt bit is not set again.

The watchdog counts in units of 1,024 cycles from the accepted request, as
in a session, and restarts from zero one cycle before the seed load of every
later replay, so its value bounds one replay and its gap, not the whole run.
With ``W`` the WATCHDOG value, it acts in cycle ``A + 1024*W + 2 + z``, where
``A`` is the cycle in which the request acts (section 11.2) or the ISOLATE
cycle of a later replay, and ``z`` (0 to 3) is the number of low-order bytes
of ``W`` that are zero. A session's watchdog acts in the same cycle counted
from its accepted start. The count of the replay before can still act in the
ISOLATE cycle of a later replay. That replay then counts as begun, and the
ERR_WATCHDOG detail is 0 because it has had no tick (section 13.1). The
power grant is checked before every load of every replay, load 0 included.

A low ``rst_ni`` ends a run as it ends a session (section 14) and clears the
bisection results with every other register. ``tap_reset_i`` and
``ijtag_reset_ni`` do not affect a run. A run leaves the following
unchanged: ``sm_busy_o``, ``sm_done_o``, ``sm_pass_o``, ``sm_fail_o``,
``sm_error_o``, ``sm_fail_interval_o`` and ``sm_source_o``, STATUS done,
result, error and both source fields, FAIL_INTERVAL, FAIL_MAP, STALLS, the
``done`` and ``fail`` interrupt bits, and every word of the store.

19.7 Run length
----------------

Inside a replay every load boundary has the timing and the overhead of a
session (section 4.3). The gap between two replays runs from the last tick
of load ``E`` of one replay to the first tick of load 0 of the next. It is
96 cycles at every divider, SETTLE, ``SE_PIPE`` and build, because the
sequencer raises ``scan_en_o`` for the next replay at a fixed count from
that last tick. The gap is longer only when the grant is withdrawn before
load 0, or when the verdict of the replay or a store read of the restart
(seed 0, the static mask, the first mask-list entry, golden ``m``) is late
because an APB, TDR or 1687 client access meets it.

The length of a replay with prefix ``m``, from the first tick of load 0 to
the last tick of load ``E = k*I + m``, is given below. ``T`` is the
pattern period of section 4.3 for a load of one pass, from its first tick
to the first tick of the next load, with the overhead of 2 cycles.

``len(m) = E*T + H*L*d + (n-1)*d``

``H`` is 1 when load 0 is a split load (``HOLD > 0``) and 0 otherwise, and
``n`` is the tick count of load ``E``: ``2*L`` when it is a split load
(``E = P`` and ``HOLD > 0``) and ``L`` otherwise. A run of ``R`` replays
with prefixes ``m1`` to ``mR`` lasts

``len(m1) + len(m2) + ... + len(mR) + 96*(R-1)``

cycles from the first tick of load 0 of replay 1 to the last tick of load
``E`` of replay ``R``, when no tick is late and the grant stays. Before
replay 1 the run takes the steps of a session (section 3.2), and after
replay ``R`` ``se`` falls ``d`` cycles after the last tick, as after a final
unload.

20 Integrity
============

The store and the programming registers are protected by parity, so that an
upset in a word that a session trusts ends the session as a controller
error (``sm_error_o``), never as a pass or a fail. Every store lane carries
an even and an odd parity bit (section 10). Every word that the sequencer
side reads keeps its parity bits through every buffer up to its use and is
checked there. Port-side reads are checked in the read path. Every
programming register carries one parity bit, which the configuration check
tests at the start, and the shadow keeps these bits and is checked for the
whole session. Four injection bits in CTRL let software test every checker.

20.1 Words read
---------------

The store words that a session or a bisection run reads are listed below
per reader. No reader reads any other word, so no read leaves its region or
list, and no reader reads ahead past the end of a region or list. ``SW``,
``MW`` and ``CW`` are defined in section 3.5, ``R`` is ``RESEED_PERIOD``,
``C`` the number of active channels and ``E`` the last load of a replay
(section 19.3). A top-up session reads no seed and a replay reads no
golden and no stream word. The reader code is the one reported in the
detail of ERR_STORE_PARITY.

.. list-table::
   :header-rows: 1

   * - Code
     - Reader
     - Words read
     - When read
   * - 1
     - seed (BIST session and replay)
     - seed ``j`` at ``SEED_BASE + j*SW`` to ``SEED_BASE + j*SW + SW - 1``, for seed 0 and, when ``R > 0``, for seed ``(p/R) mod SEED_COUNT`` of every load ``p`` with ``0 < p < P`` and ``p mod R = 0`` (in a replay ``p <= E``, and also ``p = E + 1`` when ``E + 1 < P``)
     - seed 0 at step 4, the seed of load ``p`` during load ``p-1``
   * - 2
     - static mask (``STATIC_MASK_ENABLE``)
     - ``SMASK_BASE`` to ``SMASK_BASE + CW - 1``
     - at step 4 and at the start of every replay
   * - 3
     - mask list (``PATTERN_MASK_ENABLE`` and ``PMASK_COUNT > 0``)
     - the header ``PMASK_BASE + i*(CW+1)`` of entry 0, the ``CW`` mask words of every entry ``i`` whose pattern ``q`` is at most ``P`` (``E`` in a replay), and with them the header of entry ``i+1`` when ``i+1 < PMASK_COUNT``
     - header 0 at step 4 and at the start of every replay, the words of entry ``i`` during load ``q``
   * - 4
     - golden (both kinds of session)
     - golden ``k`` at ``GOLD_BASE + k*MW`` to ``GOLD_BASE + k*MW + MW - 1``, for every interval ``k``
     - during load ``(k+1)*I``
   * - 5
     - stream (top-up with ``STREAM_FROM_STORE``)
     - the first ``ceil((P*(WARMUP+L) + L) / floor(64/C))`` words of the region in the cyclic order of section 9.3, and up to three more in that order, read ahead and never unpacked
     - ahead of the ticks, from step 4 until the final unload ends
   * - 6
     - bisection table (replay)
     - golden ``m`` of the replay at ``BISECT_BASE + (m-1)*MW`` to ``BISECT_BASE + m*MW - 1``
     - during load 0 of the replay

The mask list is read on the assumption of section 8.1 that the patterns of
its entries ascend strictly. Some words in the list are read and never
used, namely the seed of load ``E + 1`` in a replay, the mask words of an
entry for pattern ``P`` (``E`` in a replay), and the stream words read
ahead. They are not checked (section 20.2), so their contents do not
matter.

A session or bisection run ends for its store reads in the cycle in which
an abort, the watchdog, a timeout or a parity error acts. From the next
cycle no reader presents a new store read, except the goldens of
signatures whose interval-end tick has already been issued, which are
still compared (section 9.7). A read presented by then completes and its
word is dropped unchecked.

20.2 Checks at the point of use
-------------------------------

A check recomputes both parity bits of a lane and compares them with the
parity bits read with it. Only the lanes that hold at least one bit that
the reader uses are checked. The high lane of word ``w`` of a seed, a
signature or a chain mask is checked when the value has more than
``64*w + 32`` bits (``PRPG_W``, ``MISR_W`` or ``CHAINS``), the low lane
always. A mask-list header is checked in its low lane only, and a stream
word in both lanes. A checked lane covers all of its 32 bits, those that
the reader ignores included. The cycles in which each reader checks are
listed below.

.. list-table::
   :header-rows: 1

   * - Reader
     - Checked
   * - seed
     - in the cycle in which the seed is loaded into the ring, before the first tick of its load
   * - static mask
     - every cycle, from the cycle after its words arrive until the session or run ends
   * - mask-list header
     - every cycle, from the cycle after it arrives through the cycle before the first read of its entry's mask words, or until the session ends. A header read with the mask words of the entry before it is first checked within the span given for those words
   * - per-pattern mask
     - first in one cycle from the last tick of load ``q`` to the third cycle after the first tick of load ``q+1``, the cycle within that span being free, then in every later cycle of load ``q+1``, in which it is installed for the unload it masks
   * - golden, bisection table
     - in the cycle of its compare, and a golden that fails is not compared
   * - stream
     - every cycle in which the unpacker takes a channel word from it, and every channel word in the channel-word buffer again in the tick that injects it

A copy of a store word held in the block (a seed buffer, the mask stage,
the mask in use, a golden register, a stream word or a channel word) keeps
the parity of the lane it came from, so an upset of the copy is flagged at
the next check of that copy, and never after the copy is first used.
Channel words taken from the pins carry no parity. Nothing that a reader holds from an earlier
session or run is checked, so a report never outlives the session or run
in which it was made.

Every check is registered. The report reaches the sequencer in the cycle
after the check, called ``F``, so a flop of the static mask, of the mask in
use or of a held header that shows an upset value in cycle ``t`` gives
``F = t + 1``. A golden or table word that fails is not compared in its own
cycle, and every later compare stops at ``F`` (section 20.3). The first
compare that any other failing word could affect comes at least three
cycles after its use, so it is never made.

The detail of ERR_STORE_PARITY is listed below. When one reader reports
several failing lanes in one cycle, the lowest store word is reported, and
its low lane when both fail. When several readers report in one cycle, the
one with the lowest code is reported.

.. list-table::
   :header-rows: 1

   * - Detail bits
     - Content
   * - 11:0
     - store word address
   * - 12
     - lane (0 low, 1 high)
   * - 15:13
     - reader code of section 20.1, 0 for a port-side read

Lane ``l`` of the static mask or of a per-pattern mask (chains ``32*l`` to
``32*l+31``) is reported as the word it came from, ``SMASK_BASE + l/2`` or
the entry's first mask word plus ``l/2``, with lane ``l mod 2``. A channel
word is reported as the stream word it came from with the lane that holds
its bit 0.

20.3 Ending on a parity error
-----------------------------

A store report, or a mismatch of the shadow (section 20.5), ends the session
or bisection run as an abort whose request cycle is ``F - 1``. The sequencer
therefore acts in cycle ``F``. The consequences are listed below.

- Before ``pwr_req_o`` rises, nothing is asserted at the ports. Before
  ``isolate_o`` rises, the requests complete in the background and no tile
  reset is requested.
- After ``isolate_o`` rises, ``scan_en_o``, ``chain_shift_en_o``,
  ``capture_en_o``, ``tp_ctrl_en_o``, ``tp_obs_en_o``, ``chan_in_req_o`` and
  ``chan_out_valid_o`` are low from cycle ``F + 1``, also inside a double
  pulse or a launch-on-shift window, and steps 6 and 7 follow.
- The sequencer is idle within 64 cycles of ``F - 1`` under the conditions
  of section 3.6.
- No interval compare and no replay verdict is made from ``F`` on.
  Signatures still in the observe pipeline are dumped when ``DUMP_ENABLE``
  is set, unless the error is a DUMP_BASE mismatch (section 20.5), but they
  are neither compared nor sent, and no fail-map bit is set for them.
- The entry is ERR_STORE_PARITY with the detail of section 20.2, or
  ERR_CONFIG_PARITY with the register index in bits 7:0. Its source is the
  start source of the session or run.
- A session posts its result at step 7, fail when an interval failed before
  ``F`` and incomplete otherwise, with ``sm_error_o`` high.
- A bisection run ends with cause 6 (parity) and the replays begun, with
  BISECT_PATTERN and BISECT_SIG0 to BISECT_SIG3 zero, and sets the ``error``
  and ``bisect`` interrupt bits. It leaves the failing session's results as
  section 19.6 lists.

A parity error is acted on from the shadow load until the last interval of
the session has been compared, or the verdict of the last replay of a run
has been taken. In the drain after the final unload the enables are already
low, so the error stops the compares that remain and steps 6 and 7 run as
usual. A parity error is ignored, and nothing is logged for it, once an
abort, the watchdog, a timeout or another parity error has acted, after the
last compare, and while the sequencer is halted. A parity error whose ``F``
is the cycle after the last interval compare of a session is ignored. In a
run, the verdict of a replay is taken in the cycle after its compare, and a
parity error whose ``F`` is that cycle stops it.

20.4 Port-side reads
--------------------

A store read from APB, the TDR or the 1687 client checks the lane that it
returns, in the cycle in which the read completes. A lane that fails is
returned as read, with PSLVERR on APB, and with the error flag of the TDR or
client response, whose captured data is then the lane as read rather than
zero. The read is logged as ERR_STORE_PARITY with the port's source code (2
APB, 3 TDR, 4 1687 client) and the detail ``{3'b000, lane, word}``, whether
a session or run is in progress or not. The entry is visible in ERR_STATUS
and the ``error`` interrupt bit is set from the cycle after the one in which
the read completes, so the next access from any port sees it. A
port-side error never ends a session or run. A read above the last word
ends as section 10.1 states, with no check and no entry. A port-side error
changes no posted result, no bisection result and no safety-manager
output.

20.5 Configuration parity
-------------------------

Every programming register, from MODE at ``0x080`` to the last TP_OBS
register, carries one parity bit. The parity is the XOR of the register's
read image, so reserved bits and bits at or above a build limit, which read
0, do not count. It is stored with every accepted write from any port,
whatever the strobes, over the value after the write, and is not readable.
A register read returns the register's value whatever its parity. A
register is named by its register index, its byte address divided by 4.
The indices of the registers that carry parity are listed below, and the
indices of unmapped addresses in the range name no register.

.. list-table::
   :header-rows: 1

   * - Registers
     - Index
   * - MODE to WATCHDOG (``0x080`` to ``0x0A8``)
     - 0x20 to 0x2A
   * - SEED_BASE to BISECT_BASE (``0x0B0`` to ``0x0DC``)
     - 0x2C to 0x37
   * - POLY0 to POLY3
     - 0x40 to 0x43
   * - TP_START0 to TP_START7 of existing phases
     - 0x80 to 0x87
   * - TP_CTRL words of existing phases
     - 0x90 to 0x9F
   * - TP_OBS words of existing phases
     - 0xA0 to 0xAF

At every start or bisect request the configuration check tests each
register against its parity bit first (check 28 of section 3.5). When one
or more fail, the request is refused as an invalid configuration with
ERR_CONFIG, with 28 in detail bits 4:0 and the lowest failing index in bits
15:8. The register passes again once it is written.

The shadow load of step 2 copies every register with its parity bit. From
then on the parity of each shadowed register is recomputed from the shadow
and compared with the stored bit, within the window of section 20.3. A
mismatch that the load itself makes, through ``inject_shadow``, acts in
cycle ``A + 6`` for every register (section 3.2, step 2). For a shadow flop
that changes later, the latency of the comparison depends on the register,
as listed below, where ``t`` is the first cycle in which the flop shows the
failing value.

.. list-table::
   :header-rows: 1

   * - Registers
     - Latency
     - Action
   * - MODE, CAPTURE
     - none, ``F = t``
     - the next state of ``scan_en_o``, ``chain_shift_en_o`` and ``capture_en_o`` is forced low in cycle ``t``, so they are low from ``t + 1``
   * - DUMP_BASE
     - none, ``F = t``
     - no dump write is granted from cycle ``t`` on, and a dump write waiting in cycle ``t`` is withdrawn and never made
   * - every other register
     - two cycles, ``F = t + 2``
     - ending from ``F`` as section 20.3 states

The detail of ERR_CONFIG_PARITY is the lowest index among the mismatches
that act in cycle ``F``. The first comparison of every register reaches the
sequencer before ``pwr_req_o`` can rise. A shadow that fails at its load
therefore ends the session or run with nothing asserted at the ports, as an
invalid configuration does, but logged as ERR_CONFIG_PARITY, with the
result incomplete and ``sm_error_o`` high, or the cause parity and
replays 0 for a run.

Because MODE and CAPTURE hold every field that times the scan and capture
enables (capture mode, divider, group enables, settle, dead and gap), an
upset there never puts a capture enable inside a settle window, and the
capture-window rules of section 4.3 hold in every cycle. An upset of
another register can act on the units in cycles ``t`` and ``t + 1``, so in
those two cycles and until the enables fall the invariants of the design
need not hold, and store reads may leave the words of section 20.1. The
session still ends with ERR_CONFIG_PARITY and no compare from ``F``, except
that an upset timeout or watchdog value that expires before ``F`` ends it
on that timeout with its own entry.

20.6 Injection
--------------

Four CTRL bits arm a parity error on purpose. They are not programming
registers, so they carry no parity, are not shadowed and can be written
while the registers are locked. Each is a one-shot pending bit, shown in
STATUS bits 17 to 20, and clears when the write or shadow load that it
applies to is made. The bits are listed below.

.. list-table::
   :header-rows: 1

   * - CTRL bit
     - Name
     - Effect on the next write or load
   * - 4
     - inject_even
     - the next port store write is stored with its even parity bit inverted
   * - 5
     - inject_odd
     - the next port store write is stored with its odd parity bit inverted
   * - 6
     - inject_reg
     - the next accepted programming-register write is stored with its parity bit inverted
   * - 7
     - inject_shadow
     - the next shadow load inverts the shadow parity bit of the register whose index is ``inject_index``
   * - 15:8
     - inject_index
     - register index for ``inject_shadow``

Writing 1 to a bit sets it pending from the cycle after the CTRL write acts
(section 11.2), and writing 0 leaves it. ``inject_index`` is taken when bit
7 is written 1 with ``PSTRB[0]`` and ``PSTRB[1]`` set, and is otherwise
kept. It is not readable, and an index that names no register of section
20.5 inverts nothing. Both store bits can be pending together, and then the same write
inverts both parity bits of its lane. ``rst_ni`` clears every pending bit
and ``inject_index``. ``clear``, ``tap_reset_i`` and ``ijtag_reset_ni``
leave them.

A port store write takes the store bits when it is presented to the store
while they are pending. An APB write is presented in its first access
cycle, and a TDR or client write in the cycle after the one in which it is
performed or, when it waits for the store port, in the cycle in which it
gets the port.
A programming-register write takes ``inject_reg`` when it is performed
while the bit is pending and ends without PSLVERR or the error flag. A
shadow load takes ``inject_shadow`` at step 2 of every session or run that
passes the configuration check, and the bit is used up in cycle ``A + 6``
(section 3.2, step 2), so an abort acting earlier leaves it pending. Dump
writes, writes refused for the lock, the strobes or the address, and starts
that the configuration check refuses take nothing.

The injected fault stays until software writes the word or register again.
A store lane so written fails every read of it (section 20.4) and every
session or run that checks it (section 20.3). A register so written makes
the next start fail check 28, and a shadow so loaded ends the session
before ``pwr_req_o`` rises (section 20.5).

20.7 Faults outside the checks
------------------------------

The checks cover the store, each copy of a store word up to its use, the
programming registers and the shadow. An upset of the test's own state (the
ring, the MISR and the signatures, the CSR, the observe pipeline, the
channel words from the pins, the counters and the sequencer state) is not
detected as such. It still ends as a fail or a timeout, which is the safe
side.
