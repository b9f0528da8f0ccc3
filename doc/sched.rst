.. ===========================================================================
.. sched.rst : Amble-LBIST power scheduler specification
.. ===========================================================================

==============================================
Amble-LBIST Power Scheduler Specification
==============================================

1 Design
========

``amb_sched`` shares one test-power budget between up to 32 Amble-LBIST
instances. It sits between the PMU and the instances' power handshakes, runs
on the PMU's clock ``clk_i`` and has its own asynchronous active-low reset
``rst_ni``, whose deassertion is synchronous to ``clk_i``. Every tile input
is asynchronous and passes through a synchronizer of ``SYNC_STAGES`` flops.
Every grant leaves a flop.

Each tile asks for power with a 4-phase request and states the cost of its
session in budget units. A tile is charged its cost while its grant or its
active level is high, and the scheduler keeps the sum of these charges (the
charged sum) as a running total that adds a cost when a tile becomes charged
and subtracts it when the charge ends. A request is granted only when the
charged sum plus its cost stays within the limit, the lower of the PMU's
budget and the software cap. Requests are served oldest first, and a younger
request may pass an older one that does not fit only while the older one has
waited less than the programmed age. When the limit falls below the sum of
the granted costs, the newest grants are withdrawn until the rest fit. A
withdrawn tile stays charged until its active level falls at its next
pattern boundary.

1.1 Parameters
--------------

The parameters are listed below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``TILES``
     - 2 to 32
     - 8
     - tiles served
   * - ``COST_LIMIT``
     - 1 to 255
     - 255
     - largest cost that can be granted, equal to every instance's
       ``PWR_LIMIT``
   * - ``SYNC_STAGES``
     - 2 or 3
     - 2
     - synchronizer flops on every tile input
   * - ``BUDGET_W``
     - 13 (local)
     - 13
     - width of budget, cap and sums, ``PWR_UNITS_W + 5``

In the rest of this document ``N`` is ``TILES``, ``S`` is ``SYNC_STAGES``,
``H`` is the value of the HOLD register and ``T`` is the period of
``clk_i``.

2 Ports
=======

All ports are listed below. Outputs leave flops.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, the PMU's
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
     - 12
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
   * - ``budget_i``
     - in
     - ``BUDGET_W``
     - the PMU's budget in units, synchronous to ``clk_i``
   * - ``tile_req_i``
     - in
     - ``TILES``
     - power request of each tile, asynchronous
   * - ``tile_units_i``
     - in
     - ``TILES`` x 8
     - session cost of each tile, asynchronous
   * - ``tile_active_i``
     - in
     - ``TILES``
     - tile loading or capturing, asynchronous
   * - ``tile_grant_o``
     - out
     - ``TILES``
     - power grant of each tile
   * - ``irq_o``
     - out
     - 1
     - interrupt, level

2.1 Integration
---------------

Instance ``t`` drives ``tile_req_i[t]``, ``tile_units_i[t]`` and
``tile_active_i[t]`` from its ``pwr_req_o``, ``pwr_units_o`` and
``pwr_active_o``, and ``tile_grant_o[t]`` drives its ``pwr_grant_i``. Unused
tile inputs are tied low. ``COST_LIMIT`` is set equal to the instances'
``PWR_LIMIT``.

The cost is sampled through the synchronizer like the request, so the
scheduler relies on the instance's rule that ``pwr_units_o`` settles at
least one of its clock cycles before ``pwr_req_o`` rises and holds until the
handshake is complete. ``pwr_active_o`` is never high while ``pwr_req_o`` is
low.

Between two requests a tile must keep ``tile_req_i[t]`` low for at least
``S + 1`` cycles of ``clk_i`` plus the delay of its own grant synchronizer.
A grant decided just before the scheduler sees the request fall can still
rise after the fall, and it is low again ``S`` cycles after the first edge
that samples the request low (section 4.1). A shorter low phase could let
the tile take that grant for the grant of its next request. An Amble-LBIST
instance clocked no faster than ``clk_i`` meets this rule.

3 Operation
===========

3.1 Timing convention
---------------------

Cycle ``k`` is the clock period that begins at rising edge ``k``. A tile
input sampled at edge ``e`` is seen by the scheduler's logic in cycle
``e + S - 1``. The synchronized request, active level and cost of tile ``t``
are called ``r[t]``, ``a[t]`` and ``u[t]``. A register set at the end of
cycle ``k`` shows its new value in cycle ``k + 1``.

3.2 Tile state
--------------

The scheduler keeps the state below for each tile. All of it but the
dropped mark is readable in the tile's registers (section 6).

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - taken
     - the request has been accepted and its cost recorded
   * - over-limit
     - the recorded cost is above ``COST_LIMIT``
   * - grant
     - ``tile_grant_o[t]``
   * - charged
     - the cost is part of the charged sum
   * - cost ``c[t]``
     - the recorded cost
   * - wait ``W[t]``
     - cycles spent waiting, 16 bits, saturating at 65,535
   * - withdrawn
     - the last grant of the current request was withdrawn, cleared when
       the tile is granted again
   * - hold
     - cycles left of the charge held after a withdrawal, 8 bits
   * - dropped
     - the grant fell because ``r[t]`` was low and ``c[t]`` has not yet left
       the granted sum

A tile is waiting in a cycle when its request is taken, ``r[t]`` is high,
its grant is low and it is not over-limit. While a tile is neither taken nor
charged, ``c[t]`` follows ``u[t]``.

3.3 Taking a request
--------------------

A request is taken in the first cycle in which ``r[t]`` is high while the
tile is neither taken nor charged. The cost ``c[t]`` is set to ``u[t]`` of
that cycle, ``W[t]`` is cleared, and the request is placed at the back of
the age order. Requests taken in the same cycle are ordered by tile index,
the lowest index oldest. A request whose cost is above ``COST_LIMIT`` is
marked over-limit instead (section 4.4).

In every cycle in which ``r[t]`` is low, the tile's taken, over-limit and
withdrawn marks are cleared and its grant falls (section 3.4). ``W[t]``
increments in every cycle in which the tile is waiting.

A tile stays charged until the cost of its last grant has left the granted
sum, so a request that rises again before then is taken only once that
charge has ended. Every request is therefore taken with its own cost, and no
grant decided for an earlier request serves it.

3.4 Charging
------------

A tile should be charged whenever its grant or ``a[t]`` is high, and for
``H`` cycles after a withdrawal of its grant. The hold covers a tile that
starts a load on the grant it saw before the withdrawal reached it, whose
active level the scheduler sees only a synchronizer delay later. ``H`` must
therefore be at least ``S + 1`` plus the longest time, in cycles of
``clk_i``, from ``pwr_grant_i`` falling at an instance to the last cycle in
which that instance can raise ``pwr_active_o`` (for an Amble-LBIST instance,
three cycles of its own clock). The reset value of 32 covers instances
clocked down to a ninth of ``clk_i`` at ``S = 3``.

The grant of every tile whose ``r[t]`` is low falls at the end of that
cycle, for all tiles at once. Its cost leaves the granted sum later, through
the drop server. Two round-robin servers bring the sums in line with the
tile inputs, each serving at most one tile per cycle:

- the drop server serves a tile whose grant is high while ``r[t]`` is low,
  or whose dropped mark is set. It subtracts ``c[t]`` from the granted sum
  and clears the dropped mark. A tile whose grant falls without being served
  in that cycle is marked dropped.
- the charge server serves a tile whose charged mark differs from
  (grant OR dropped OR ``a[t]`` OR hold above zero). It sets or clears the
  mark and adds or subtracts ``c[t]`` from the charged sum.

Each server picks the first tile that needs it at or after its pointer,
counting upwards from the pointer and wrapping at ``N``, and then moves the
pointer to the tile after the one served. A tile that needs a server is
therefore served within ``N`` cycles. A tile with both inputs low and its
grant high is served by the drop server first and the charge server
afterwards, so its charge ends within ``2N`` cycles of ``r[t]`` first being
low.

The charged sum follows the charged marks, and the granted sum follows the
grant and dropped marks together. Both lag by one cycle, so a mark set or
cleared by a decision or a server at the end of cycle ``k`` is added or
subtracted at the end of cycle ``k + 1``. A grant is made charged in the
same cycle in which it rises, and a tile with its grant high or its dropped
mark set is always charged, so the charged sum is never below the granted
sum.

3.5 Decisions
-------------

The scheduler makes at most one decision per cycle, a grant or a
withdrawal. No decision is made in cycle ``k`` when any of the following
holds, so that every decision sees sums that include every change of the
marks made before it:

- a decision was made in cycle ``k - 1``;
- the drop server or the charge server served a tile in cycle ``k - 1``;
- ``k`` is below ``S`` or below ``H - 1`` after reset (section 5);
- a grant decision only: some tile has ``a[t]`` high and is not charged.

A withdrawal is made when the granted sum is above the limit and no tile
waits for the drop server (no grant high with ``r[t]`` low and no dropped
mark). It clears the grant of the tile granted most recently among the
tiles whose grant is high, sets that tile's withdrawn mark and the WITHDRAW
interrupt bit, and sets its hold to ``H``. The hold counts down by one in
every later cycle. The tile stays charged until the hold has run out and
``a[t]`` is low, and is then released by the charge server.

Otherwise a grant is made to the oldest waiting tile that meets all of the
following in that cycle:

- it is not charged and ``a[t]`` is low;
- charged sum + ``c[t]`` <= limit;
- no waiting tile older than it has ``W >= AGE``.

Its grant and charged marks are set at the end of the cycle, so
``tile_grant_o[t]`` rises in the next cycle. Both sums add ``c[t]`` one
cycle later. A request above the current limit waits, and a budget of zero
is normal operation.

A grant rises only while ``r[t]`` is high, and falls only at the end of a
cycle in which ``r[t]`` is low or through a withdrawal. A withdrawn grant
therefore stays low until the tile is granted again, and a grant that is
high in cycle ``k + 1`` had ``r[t]`` high in cycle ``k``. The grant of a
request is thus low before a new request of that tile can be seen.

3.6 Withdrawn tiles
-------------------

A withdrawn tile keeps its place. Its request stays taken, so it keeps its
position in the age order (behind every request taken before its own and
ahead of every request taken after it), and ``W[t]`` keeps its value and
counts on from the withdrawal. It can be granted again once it is no longer
charged, by the rules of section 3.5. A tile whose request falls starts
again at the back of the age order with ``W = 0``.

3.7 Limit
---------

The limit is min(``budget_i``, CAP). ``budget_i`` is registered at every
edge, and the limit register (LIMIT) takes the minimum of the registered
budget and CAP at the next edge, so a budget sampled at edge ``b`` is the
limit from cycle ``b + 1``. A CAP write takes effect in the limit one cycle
after the write (section 6).

4 Bounds
========

4.1 Latencies
-------------

The latencies are listed below. Each holds in every build.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound
     - Condition
   * - grant latency, from the edge that first samples ``tile_req_i[t]``
       high to ``tile_grant_o[t]`` high
     - ``S + 1`` cycles
     - the request is the oldest waiting request that fits in the cycle
       after its take, and no decision is barred in that cycle (section
       3.5)
   * - release, from the edge that first samples ``tile_req_i[t]`` and
       ``tile_active_i[t]`` low to the end of the charge in CHARGED
     - ``R = S + 2N`` cycles
     - no hold running. After a withdrawal in cycle ``w`` the charge ends
       in CHARGED by cycle ``w + H + N + 1`` if that is later.
   * - drop, from the edge that first samples ``tile_req_i[t]`` low to
       ``tile_grant_o[t]`` low
     - ``S`` cycles
     - none
   * - drop booked, from the edge that first samples ``tile_req_i[t]`` low
       to the cost leaving the granted sum in CHARGED
     - ``S + N`` cycles
     - none
   * - withdrawal, from the first cycle of a lower limit to the fall of the
       last grant withdrawn for it
     - ``D = 3N + 2`` cycles
     - the limit does not fall again in that time
   * - first grant after ``rst_ni`` rises
     - not before cycle max(``S + 1``, ``H``), and not before cycle
       ``S + A + 2`` when ``A`` tiles are active
     - section 5

The grant latency of ``S + 1`` cycles is 3 cycles in the default build.

4.2 Overshoot after a limit drop
--------------------------------

Grants are checked against the charged sum, so the charged sum exceeds the
limit only after the limit falls, and only while withdrawn tiles finish their
load. Let ``P[t]`` be the longest time from ``pwr_grant_i`` falling at
instance ``t`` to its ``pwr_active_o`` falling. For an Amble-LBIST instance
this is its grant synchronizer plus its longest load period, because it
checks the grant only before a load and pauses before its next one
(Amble-LBIST Interface Specification, section 3.6). The longest load period
is one pattern period (``L*d`` cycles plus the capture window and the
overhead), or, in a session with held chains, the split load 0 or final
unload of two passes (``2*L*d`` cycles plus the capture window and the
overhead), both at the slowest shift divider in use. After the limit falls in cycle ``b``, the last
withdrawn grant falls by cycle ``b + D``, its active level is seen low by
cycle ``b + D + S`` plus ``P[t]``, its hold has run out by cycle
``b + D + H``, and the charge server and the sum update take ``N`` more
cycles. The overshoot therefore lasts at most

``T_over = (4N + 2) x T + max(H x T, max P[t] + S x T)``.

This holds when the limit does not fall again in that time and when no
instance raises its active level without a grant. Every grant decision is
checked against the charged sum of its own cycle, so charged sum +
``c[t]`` <= limit holds at every grant.

4.3 Age bound
-------------

A waiting request ``q`` with ``W[q] >= AGE`` blocks every younger request,
so no younger tile is granted while ``q`` waits. ``q`` is then granted in
the cycle after the first cycle ``k`` that meets all of the following:

- ``W[q] >= AGE`` (``W`` is 0 in the cycle after the take);
- no request older than ``q`` is waiting;
- ``q`` is not charged and ``a[q]`` is low;
- charged sum + ``c[q]`` <= limit;
- no grant decision is barred in cycle ``k`` (section 3.5).

``tile_grant_o[q]`` is then high in cycle ``k + 1``. The charges ahead of
``q`` end within ``R`` cycles of the inputs of their tiles falling (section
4.1), so the fourth condition is met at the latest ``R`` cycles after the
last of the tiles that must make room has dropped its request and active
level. With
``AGE = 0`` every waiting request blocks the younger ones, so service is
strictly oldest first.

4.4 Over-limit costs
--------------------

A request taken with ``c[t] > COST_LIMIT`` is over-limit. It is logged in
ERR_LOG with its tile and cost, sets the OVER_LIMIT interrupt bit, is never
granted, is not waiting and takes no place in the age order, so no request
waits for it. It stays over-limit while ``r[t]`` is high. Under the
instance's 4-phase rule its request falls only when the tile is reset, so
such a tile recovers only through its own reset. The next request of that
tile is taken anew.

5 Reset
=======

``rst_ni`` must stay low across at least one rising edge of ``clk_i``, which
a reset synchronizer guarantees. A low ``rst_ni`` clears every register of
the scheduler, the synchronizers included: every grant falls at once, the charged and granted sums, the age
order, the wait times, the error log and the interrupt status are cleared,
CAP, AGE and IRQ_ENABLE return to their reset values, and ``irq_o`` is low.
``pready_o`` is low while ``rst_ni`` is low, so no APB transfer completes.
The first APB access after ``rst_ni`` rises is served normally.

After ``rst_ni`` rises (edge 0 is the first edge with ``rst_ni`` high) no
decision is made and no server runs in cycles 0 to ``S - 1``, because the
synchronizers still hold reset values. The servers start in cycle ``S`` and
charge every tile whose ``a[t]`` is high, one per cycle, before any grant
can be made. Decisions also wait until cycle ``H - 1``, so that a tile that
saw its grant just before the reset and still starts a load is seen active
first. The charged sum is rebuilt from the active levels first, so a
tile that is still loading after a reset of the scheduler alone is charged
before anything is granted. A tile charged from its active level is granted
only after its active level falls and its charge ends. Its request is taken
by the rule of section 3.3, in the cycle in which ``r[t]`` is first seen if
the tile is not yet charged then, and otherwise once the charge has ended.

Reset of the scheduler alone withdraws every grant. Each instance pauses at
its next pattern boundary and waits for a new grant.

Reset of a tile alone drops its request, cost and active level. The
scheduler drops its grant within ``S`` cycles, releases its charge
within ``R`` cycles, clears its over-limit mark, and takes its next request
at the back of the age order.

6 Registers
===========

Registers are 32 bits at word-aligned byte addresses in a 4 KiB window
(``paddr_i[1:0]`` is ignored). A transfer has one wait state: ``pready_o``
is high in the second cycle of the access phase. A read returns the state of
the first cycle of the access phase. A write takes effect at the
end of the first cycle of the access phase. A write applies only the bytes
whose ``pstrb_i`` bit is set. An access to an unmapped address or a write to
a read-only register ends with PSLVERR, has no effect and reads zero.
Reserved bits read as zero. The tile registers of tiles at or above
``TILES`` are unmapped.

ID holds the device code ``0x414D53`` and the release as a major and a
minor revision. This release is 2.0.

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
     - 0x414D5320
   * - 0x004
     - BUILD
     - RO
     - 5:0 TILES, 15:8 COST_LIMIT, 17:16 SYNC_STAGES
     - build
   * - 0x008
     - CAP
     - RW
     - 12:0 cap in units
     - 0x1FFF
   * - 0x00C
     - AGE
     - RW
     - 15:0 age limit in cycles
     - 0x0100
   * - 0x010
     - LIMIT
     - RO
     - 12:0 limit, 28:16 registered budget
     - 0
   * - 0x014
     - CHARGED
     - RO
     - 12:0 charged sum, 28:16 granted sum
     - 0
   * - 0x018
     - GRANTS
     - RO
     - ``TILES-1``:0 ``tile_grant_o``
     - 0
   * - 0x01C
     - ERR_LOG
     - RO, bit 31 W1C
     - 7:0 cost, 12:8 tile, 30: overflow, 31: valid (write 1 clears the log)
     - 0
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0: OVER_LIMIT, 1: WITHDRAW
     - 0
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0: OVER_LIMIT, 1: WITHDRAW
     - 0
   * - 0x028
     - HOLD
     - RW
     - 7:0 ``H``, charge hold after a withdrawal in cycles
     - 0x20
   * - 0x100 + 8t
     - TILE_STATE(t)
     - RO
     - 0: request, 1: active, 2: grant, 3: charged, 4: waiting,
       5: withdrawn, 6: over-limit, 7: taken, 15:8 cost
     - 0
   * - 0x104 + 8t
     - TILE_WAIT(t)
     - RO
     - 15:0 wait ``W[t]``
     - 0

TILE_STATE shows the synchronized request and active level (``r[t]``,
``a[t]``) and the state of section 3.2. Its cost field shows ``c[t]``.

ERR_LOG holds the first over-limit request since the log was last cleared.
A further over-limit request sets overflow and is not stored. When several
are taken in one cycle, the lowest tile is stored and overflow is set.
Writing 1 to bit 31 clears the whole log, the other bits of a write to
ERR_LOG are ignored, and an over-limit request taken in the same cycle is
stored in the cleared log.

An IRQ_STATUS bit is set by its event and cleared by writing 1 to it. An
event in the cycle of the clearing write leaves the bit set. ``irq_o`` is
the OR of the IRQ_STATUS bits whose enable is set, registered.

7 Requests that meet
====================

The outcome where two events meet on one tile, register or resource is
listed below.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - requests taken in the same cycle
     - the lower tile index is older
   * - two requests fit in one decision
     - the older is granted, the other is decided at the earliest two
       cycles later against the new sums
   * - grant decision and limit drop in one cycle
     - the grant stands, and the withdrawal rule then applies to it first
       because it is the newest
   * - request falls in the cycle its grant rises
     - the grant is high for that cycle only, and its cost leaves the
       granted sum through the drop server
   * - request falls and rises again before the drop server has served the
       tile
     - the grant is already low, the tile stays charged until its cost has
       left the granted sum, and the new request is then taken with its own
       cost
   * - request falls while a withdrawal is due
     - the withdrawal waits until the drop server is idle, and the dropped
       grant counts against it
   * - budget and CAP change in one cycle
     - the limit is the lower of the two new values
   * - CAP write while grants are charged
     - no grant is withdrawn until the granted sum exceeds the new limit
   * - IRQ_STATUS clear and a new event of that bit in one cycle
     - the bit stays set
   * - ERR_LOG clear and a new over-limit request in one cycle
     - the log is cleared and holds the new request
   * - two over-limit requests in one cycle
     - the lower tile is logged, overflow is set, both set OVER_LIMIT
   * - a tile asks again after a withdrawal, while still active
     - waiting in its old place, granted only after its charge ends
   * - reset of a tile with its grant high
     - the grant falls within ``S`` cycles and the charge within ``R``
