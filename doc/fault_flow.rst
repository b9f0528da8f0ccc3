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
of the CUT to two-input gates (``dv/scripts/cut_netlist.ys``), and kyupy
0.0.5 simulates that netlist with the flops cut open, so that ``state_i``
and ``next_o`` are its pseudo-primary inputs and outputs. The ticks of a
session (scan-in bits, shift enables and the drop vector) come from the C
reference model, programmed with the registers and store words that the
top-level testbench writes. The chains are those of the default build, in
which 256 chains of 8 to 14 cells hold the 2,916 flops of the CUT. Every
load shifts L = 16 ticks, so the shorter chains are padded at the scan-in
end.

All patterns of a session are simulated at once, one bit each. A chain that
is held in a load keeps its previous capture, so the good machine of a
session with non-shift chains is first simulated pattern by pattern. A fault
simulation is then exact up to the first pattern whose faulty capture stays
in a held chain, and the next pass starts after that pattern with those
flops inverted. The RAM read data, which is the X source of the CUT, is
driven 0. This is exact because no flop that depends on it is observed or
held, and the flow fails when one is.

The fault list has stuck-at 0 and 1 on every stem and on every branch of a
net with two or more readers, 188,142 faults in all. A fault is detected
when a faulty capture differs from the good one in a bit that reaches the
MISR.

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

4 Checks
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
   * - ``fault-crosscheck-k1``, ``-plain``
     - kyupy good machine against the SystemVerilog CUT model replaying the
       same ticks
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

5 Results
=========

The transition-fault coverage of the CUT at 4,096 patterns is given below
for the whole list of 188,142 faults. ``make fault-transition`` measured it
in 33 minutes, with one core for each capture mode.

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

The CI sample of 2,000 faults drawn on seed 1 (``make fault-transition-ci``)
gives the figures below.

.. list-table::
   :header-rows: 1

   * - Capture mode
     - ``plain``
     - ``k1h0``
     - ``k1``
   * - launch-on-capture
     - 95.50%
     - 95.10%
     - 95.60%
   * - launch-on-shift
     - 98.20%
     - 97.65%
     - 97.65%
