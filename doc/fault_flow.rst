.. ===========================================================================
.. fault_flow.rst : kyupy fault coverage flow and its checks
.. ===========================================================================

======================
Amble-LBIST Fault Flow
======================

1 Flow
======

The fault flow measures what a BIST session of the block detects in the
testbench CUT (``dv/tb/amb_cut_logic.sv``). Yosys maps the next-state logic
of the CUT with its test points to two-input gates
(``dv/fault/amb_cut_flow_logic.sv``, ``dv/scripts/cut_netlist.ys``), and
kyupy 0.0.5 simulates that netlist with the flops cut open, so that
``state_i`` and ``next_o`` are its pseudo-primary inputs and outputs. The
state vector holds the CUT flops, the observe cells and the test-point
enables (section 4). The ticks of a session (scan-in bits, shift enables
and the drop vector) come from the C reference model, programmed with the
registers and store words that the top-level testbench writes. The chains
are those of the default build, in which 256 chains of 8 to 14 cells hold
the 2,916 flops and the 16 observe cells of the CUT. Every load shifts
L = 16 ticks, so the shorter chains are padded at the scan-in end.

All patterns of a session are simulated at once, one bit each. A chain that
is held in a load keeps its previous capture, so the good machine of a
session with non-shift chains is first simulated pattern by pattern. A fault
simulation is then exact up to the first pattern whose faulty capture stays
in a held chain, and the next pass starts after that pattern with those
flops inverted. The RAM read data, which is the X source of the CUT, is
driven 0. This is exact because no flop that depends on it is observed or
held, and the flow fails when one is.

The fault list has stuck-at 0 and 1 on every stem and on every branch of a
net with two or more readers, 189,226 faults in all. It includes the
forcing gates, the observe multiplexers and the enable inputs. A fault is
detected when a faulty capture differs from the good one in a bit that
reaches the MISR.

2 Sessions
==========

Every session has 4,096 patterns in 64 intervals, 16 seeds with a reseed
every 256 patterns (seed 1 of the flow), all capture groups enabled and one
simultaneous capture. The modes are listed below.

.. list-table::
   :header-rows: 1

   * - Mode
     - Stimulus
     - Non-shift chains
     - Fault models
   * - ``plain``
     - plain mode
     - none
     - stuck-at, transition
   * - ``k1h0``
     - shaper, k = 1
     - none
     - transition
   * - ``k1``
     - shaper, k = 1
     - 51 of 256 (20%), stride 7
     - stuck-at, transition
   * - ``k2``, ``k3``, ``k4``
     - shaper, k = 2, 3 and 4
     - 51 of 256 (20%), stride 7
     - stuck-at
   * - ``k1tp``
     - shaper, k = 1, with the test-point phases of section 4.4
     - 51 of 256 (20%), stride 7
     - stuck-at

The test-point enables are low in every mode but ``k1tp``.

3 Transition Faults
===================

A slow-to-rise and a slow-to-fall fault sit on every stuck-at site. A
transition fault is detected by a pattern when the launch vector v1 holds
its line at the initial value of the transition and the stuck-at fault at
that value is detected with the second vector v2, whose capture is
unloaded. The two capture modes differ in v1 and v2 as shown below.

.. list-table::
   :header-rows: 1

   * - Capture mode
     - v1
     - v2
     - Held chains
   * - launch-on-capture (LOC)
     - the loaded state
     - the first capture of v1
     - keep the second capture for the next pattern
   * - launch-on-shift (LOS)
     - the state one shift tick before the end of the load
     - the loaded state
     - launch nothing, because v1 equals v2 there, and keep the capture

In launch-on-shift a chain launches when it shifts in the last tick of its
load. Load 0 of a session with non-shift chains is split into two passes,
and only the chains of the second pass shift in its last tick, so the
chains of the first pass launch nothing in pattern 0. A chain as long as the
load would launch the captured value of its first cell into its last, which
the flow does not model and refuses. In launch-on-capture the first capture
is fault-free, because the launch from the last shift tick is slow, and the
RAM read data reaches the RAM stage flops after two captures, which sit in
statically masked chains as well. The launch condition is evaluated on the
faulty machine, so a difference carried in a held chain can launch or block
a later transition.

4 Test Points
=============

4.1 Sites
---------

The CUT logic has eight test-point sites in every lane and one shared
site, numbered lane by lane and then the shared one (97 sites in the
default build of 12 lanes, 9 in a build of one lane). Each site is a named
node of ``amb_cut_logic`` that can be forced and read. They are listed
below.

.. list-table::
   :header-rows: 1

   * - Site
     - Node
   * - 0 ``issue``
     - operand issue of the lane
   * - 1 ``count_full``
     - issue counter at 255, which loads the mode from the CRC
   * - 2 ``count_zero``
     - issue counter at 0, which reloads the accumulator
   * - 3 ``byte_last``
     - last byte of the CRC word in byte mode
   * - 4 ``wrap``
     - signed overflow of the accumulator sum
   * - 5 ``clamp``
     - overflow with saturation, which selects the clamp value
   * - 6 ``sum_sign``
     - sign of the extended sum, which selects the minimum or maximum
   * - 7 ``sticky``
     - next value of the sticky overflow flag
   * - shared 0 ``cycle_wrap``
     - cycle counter at a multiple of 16, which rotates the global mode

4.2 Control and Observe Points
------------------------------

The CUT model (``amb_cut``) has TP_CTRL control points and TP_OBS observe
cells (1 to 64 each, default 16), enabled by ``tp_ctrl_en_i`` and
``tp_obs_en_i``. A control point is an AND gate that forces its site to 0
while its enable is high, or an OR gate that forces it to 1. Where an AND
point and an OR point share a site and both are enabled, the OR point wins.
An observe cell is a scan cell that captures its site in a capture pulse
of its chain's group while its enable is high, with the X flag of a
functional flop. While its enable is low it captures nothing and keeps its
shifted value.

Observe cell j is placed at the scan-out end of a chain shorter than the
longest chain, one cell per chain in each round, in the chain order
c = i x s mod CHAINS (i = 0, 1, ...), where s is the CUT's scramble stride
(97 in every tested build). X chains get no observe cell, and no chain
grows past the longest chain, so every original cell receives the same
scan-in bit as before after a load of at least the longest chain. A build
whose chains have fewer free places than TP_OBS fails elaboration. In the
reference class (``amb_cut_ref``) and in the stitching table of the flow,
observe cell j is cell number FLOPS + j.

With every enable low, the next-state logic is that of the CUT without test
points, and the captures of all flops are unchanged. The CUT self-test
(``dv/tb/cut_selftest/cut_selftest.mk``, run by ``make test``) checks that
an enabled control point forces its site and changes nothing where the site
already holds the forced value, and it compares the observe cells with the
reference class under random enables in every build it runs (8, 256 and
1,024 chains, with 1, 16 and 64 test points of each kind). The scan-out
stream of a chain with an observe cell is one bit longer at the scan-out
end, so the MISR signatures of a session differ from those of the CUT
without test points, while the model and the CUT reference still agree.

4.3 Site Selection
------------------

``make fault-tp-sites`` ranks the sites of the default build. It maps a
netlist with an AND point, an OR point and an observe cell on every site,
simulates a plain session of 4,096 patterns (seed 1) with kyupy and
measures for every site the probability of 1 in the good machine and its
observability, which is the fraction of patterns in which forcing the site
to 0 or to 1 changes a flop that reaches the MISR. The control list ranks
the sites by the probability of their rarer value, lowest first, with an
OR point where that value is 1. The observe list ranks them by
observability, lowest first. The first 64 entries of each list are copied
by hand into the site table of ``amb_cut_pkg`` (``CTRL_RANK``,
``CTRL_ONE``, ``OBS_RANK``).

Control point j and observe cell j take entry j of their list. A build with
fewer lanes skips the entries of missing lanes and, when the list runs out,
starts again at its top, so a small build puts several points on one site.
The shared site is the last site of every build. The first sites of the
default build are listed below.

.. list-table::
   :header-rows: 1

   * - Points
     - Sites
   * - control 0 to 7
     - OR on ``clamp`` of lanes 5, 1, 3, 0, 2, on ``wrap`` of lane 1, on
       ``clamp`` of lane 4 and on ``wrap`` of lane 2
   * - control 8 to 15
     - OR on ``clamp`` of lanes 7, 8, 9, 10, on ``wrap`` of lane 5, on
       ``clamp`` of lane 11 and on ``wrap`` of lanes 0 and 3
   * - observe 0 to 11
     - ``sum_sign`` of lanes 3, 4, 5, 0, 1, 2, 7, 8, 9, 10, 11 and 6
   * - observe 12 to 15
     - ``wrap`` of lanes 5, 8, 10 and 4

4.4 Phases in the Flow
----------------------

The flow netlist (``amb_cut_flow_logic``) turns the observe cells and the
enables into flops of its state vector. The next state of a disabled
observe cell is its own value, and the next state of an enable is its own
value. The enables are in no chain, and the flow loads them in every
pattern from the phase table of the run, as the block's phase outputs do
at the first tick of each load. The phase table of the ``k1tp`` runs is
given below, with starts for 4,096 patterns (``FAULT_PHASES`` in
``dv/fault/fault.mk``). The cross-check scales the starts to its 64
patterns.

.. list-table::
   :header-rows: 1

   * - Phase
     - First pattern
     - Control enables
     - Observe enables
   * - 0
     - 0
     - none
     - all (``ffff``)
   * - 1
     - 2,048
     - 0 to 7 (``00ff``)
     - all
   * - 2
     - 2,731
     - 8 to 15 (``ff00``)
     - all
   * - 3
     - 3,414
     - none
     - all

5 Checks
========

The checks below run in CI as part of ``make test``, through ``make
fault-ci``. The transition-fault figures are reported with no target, so
their sample is checked against a second simulation of the same faults,
which can disagree. That replay (``dv/fault/two_vector.py``) reads the Yosys
netlist with the parser of the gate-level testbench, compiles it to Python,
shifts the chains tick by tick from the model's vectors and runs the good
machine and every faulty machine pattern by pattern. It shares no code with
kyupy, with the flow's per-flop tables or with its passes.

.. list-table::
   :header-rows: 1

   * - Check
     - Comparison
     - Pass rule
     - Target
   * - ``fault-crosscheck-k1``, ``-plain``, ``-k1tp``
     - kyupy good machine against the SystemVerilog CUT model replaying the
       same ticks and test-point enables
     - every known scan-out bit and every X flag equal over 64 patterns
     - ``make fault-coverage-ci``
   * - ``fault-exact``
     - pattern-parallel fault simulation against a pattern-by-pattern run of
       the compiled netlist, 24 faults, 12 of them carried in held chains
     - every capture equal over 64 patterns
     - ``make fault-coverage-ci``
   * - ``fault-coverage-k1``
     - stuck-at coverage at k = 1 with 20% non-shift chains against plain
       mode, 10,000 faults drawn on seed 1
     - within 1.0 point
     - ``make fault-coverage-ci``
   * - ``fault-transition-check-<capture>-<mode>``
     - transition faults of the flow against the replay, 16 faults for each
       capture mode and mode (``plain``, ``k1h0``, ``k1``)
     - every good and faulty capture and every first detection equal over
       256 patterns, and at least one fault carried in a held chain in
       ``k1``
     - ``make fault-transition-ci``

6 Results
=========

6.1 Stuck-at Faults
-------------------

The stuck-at coverage of the CUT at 4,096 patterns over the whole list of
189,226 faults is given below. ``make fault-coverage`` measured it in 42
minutes, with two runs side by side. The test-point enables are low in
every mode but ``k1tp``, which uses the phase table of section 4.4.

.. list-table::
   :header-rows: 1

   * - Mode
     - Coverage
     - Undetected faults
   * - ``plain``
     - 98.69%
     - 2,479
   * - ``k1``
     - 98.73%
     - 2,396
   * - ``k1tp``
     - 98.91%
     - 2,055
   * - ``k2``
     - 98.69%
     - 2,472
   * - ``k3``
     - 98.60%
     - 2,650
   * - ``k4``
     - 98.66%
     - 2,540

The phased test points raise the coverage at k = 1 by 0.18 points and leave
341 fewer faults undetected. These are reported figures with no target.

Before the test points were added, the list held 188,142 faults, and the
same target gave 98.79% in plain mode and 98.88%, 98.83%, 98.73% and
98.81% at k = 1 to 4. The 1,084 faults added with the forcing gates, the
observe multiplexers and the enable inputs are part of every figure above,
and some of them (a stuck-at 0 on an enable, for example) cannot be
detected while the enables are low, so the figures of the modes without
test points are lower than before.

The CI sample of 10,000 faults drawn on seed 1 (``make fault-coverage-ci``)
gives 98.63% in plain mode and 98.75% at k = 1, a difference of +0.12
points against the limit of 1.0 point.

6.2 Transition Faults
---------------------

The transition-fault coverage of the CUT at 4,096 patterns is given below
for the whole list of 188,142 faults of the netlist without test points.
``make fault-transition`` measured it in 33 minutes, with one core for each
capture mode. It was not measured again on the netlist with test points.

.. list-table::
   :header-rows: 1

   * - Capture mode
     - ``plain``
     - ``k1h0``
     - ``k1``
   * - launch-on-capture
     - 95.62%
     - 95.39%
     - 95.49%
   * - launch-on-shift
     - 98.11%
     - 97.78%
     - 97.88%

The CI sample of 2,000 faults drawn on seed 1 from the list of 189,226
faults of the netlist with test points, all enables low
(``make fault-transition-ci``), gives the figures below.

.. list-table::
   :header-rows: 1

   * - Capture mode
     - ``plain``
     - ``k1h0``
     - ``k1``
   * - launch-on-capture
     - 95.35%
     - 94.85%
     - 95.15%
   * - launch-on-shift
     - 98.35%
     - 97.85%
     - 98.00%

7 Bisection Runs
================

7.1 Expected Results
--------------------

The bisection runs check the search of specification section 19 on a
faulty CUT. Every fault of the diagnosis table is injected into the
gate-level CUT, and for every fault whose session fails, a bisection run of
the failing interval follows. A fault whose session passes gets a run of the
last interval, which must end as not reproduced after one replay. That
replay ends with the split final unload (``E = P``). The 208 faults of the
diagnosis table were drawn from the fault list on seed 1 (200 detected and 8
undetected in the diagnosis session), so both runs share one gate-level
build, in which each fault is a site that the testbench can force.

The expected results come from kyupy and the C model, never from the RTL.
The faulty captures of the session are fed through the model, as for the
diagnosis table. The model keeps the MISR value after every load, which
gives the prefix signatures of specification section 19.1. The table of
interval ``k`` holds the prefix signatures of the good machine, and the
model runs the search of section 19.4 over the faulty prefix signatures
against it (``amb_model_bisect_predict``). This assumes that every replay
captures what the session captured, which holds because a replay repeats
the session's stimulus from pattern 0 and the fault is a stuck-at fault.
``make fault-bisect`` writes the table (``bisect_expect.txt``), whose
format is described in ``dv/fault/fault_run.py``.

The gate-level build takes the next state of the CUT flops and of the
observe cells from the netlist. The observe cells and their enables drive
the netlist's state inputs, so a disabled observe cell is held by the
netlist's own multiplexer, and every observe cell loads the netlist's next
state in a capture. A fault on that hold path therefore acts as kyupy
models it. Two of the 208 faults (``state_i[2919]`` and ``_30013_``, both
stuck-at 1) are detected only in a held observe cell, and their sessions
fail as the table states. The X flags of the observe cells and the
behavioural build of the CUT are unchanged.

The session is shorter than the diagnosis session, so that a run stays
short. Its settings are listed below.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - stimulus
     - shaper, k = 1, 51 of 256 chains held (20%), stride 7
   * - patterns
     - 96, in 8 intervals of I = 12
   * - seeds
     - 4, a reseed every 16 patterns
   * - load and capture
     - L = 16, d = 1, one simultaneous stuck-at pulse, SETTLE 2, DEAD 1
   * - masks and dumps
     - X chains statically masked, no mask list, dump enabled
   * - bisection table
     - ``BISECT_BASE`` 500, the last 12 words of the store

Because I is not a power of two, a run takes four or five replays.

7.2 Test
--------

The test ``diag_bisect`` of the gate-level build runs the faults one after
the other. For each fault the block is reset and programmed, and a session
runs with the faulty net forced. Its result, failing interval, fail map and
dumped signatures are checked against the table as in the diagnosis test.
The testbench then writes the prefix goldens of the interval of the
fault's run at ``BISECT_BASE``, programs ``BISECT``, forces the fault again
and starts the run from APB. BISECT_STATUS,
BISECT_PATTERN and BISECT_SIG0 to BISECT_SIG3 must equal the table. A run
that differs is printed as a ``MISS`` line and fails the test.

The scoreboard also checks every scan-in bit of every replay against the
model, which follows the scan-out of the gate-level CUT. It checks the
result registers against that model, the replay count, the gap between
replays and the run length, and that the run leaves the session's results,
interrupt bits, error log and every store word unchanged. The prefix
goldens of the table are compared once per simulation with those of the
behavioural good machine of the testbench.

The two targets are listed below.

.. list-table::
   :header-rows: 1

   * - Target
     - Faults
     - Pass rule
   * - ``make bisect``
     - all 208, in two simulations side by side
     - every session as the table states, and every run equal to the table
   * - ``make bisect-ci``
     - the first 6 of the table, 5 failing in interval 0 (one of them at
       pattern 0) and one in interval 1 at its last pattern, 23
     - as for ``make bisect``

7.3 Results
-----------

The figures of ``make bisect`` on this revision are given below. The run
took 7.2 minutes (9.3 CPU minutes) on a shared machine with two jobs, on a
gate-level build made beforehand, which took 7.5 minutes with two compile
jobs.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - faults injected
     - 208
   * - sessions that failed
     - 200, in interval 0 (185), 1 (8), 2 and 3 (2 each), 4, 5 and 6 (1
       each), every one as the table states
   * - runs of a failing session
     - 200 found, all equal to the table, 95 of four replays and 105 of five,
       the first failing pattern at ``k*I`` in 60 and at ``k*I + I - 1`` in 2
   * - runs of a passing session
     - 8 not reproduced after one replay, all equal to the table
   * - misses
     - 0

``make bisect-ci`` ran its 6 faults in 41 seconds (42 CPU seconds) on the
gate-level build that ``make diag-ci`` leaves, with every run equal to the
table.
