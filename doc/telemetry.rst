Telemetry
=========

The telemetry unit (``msk_telemetry``) keeps the energy, residency and
throttle-reason counters that software reads to account for power. Each core,
each rail and the package has a 64-bit energy counter that carries a 16-bit
fraction, so that the rounding of one window is carried into the next and the
totals never drift. Each core also has three residency counters and six
throttle-reason counters of 48 bits that count cycles. A write of
``TEL_CTRL.SNAPSHOT`` copies every counter in one cycle into snapshot
registers, and every read returns a snapshot word through the unit's own read
pipeline.

Energy is added once per estimation window. Eight cores share one multiply
lane per rail and take their turns over eight cycles, but every counter takes
its window's increment on the same clock edge. A rail counter therefore equals
the sum of its cores' counters, and the package counter the sum of the rails,
to the bit in every cycle.

All timing below counts clock cycles. "In cycle t" means the value is present
during cycle t and is sampled by the edge that ends it. "At the end of cycle
t" means the edge that ends cycle t, so a register written there shows the new
value in cycle t+1.

Ports
-----

==========  ====  ============================  ==================================================
Port        Dir   Width or modport              Description
==========  ====  ============================  ==================================================
``clk``     in    1                             clock
``rst_n``   in    1                             synchronous reset, active low
``cfg``     in    ``msk_cfg_if.tel``            ``tel_snapshot``, ``tel_scale``
``est``     in    ``msk_est_if.consumer``       ``window_done``, ``power``
``idle``    in    ``msk_idle_if.consumer``      ``state``, for residency
``target``  in    ``msk_target_if.consumer``    ``reason``, for the limit reasons
``temp``    in    ``msk_temp_if.consumer``      ``trip``, ``ext_hot``, ``critical``
``droop``   in    ``msk_droop_if.consumer``     ``active``
``ramp``    in    ``msk_rampstat_if.consumer``  ``hold``
``read``    both  ``msk_telread_if.tel``        read ``start`` and ``word`` in, ``valid`` and
                                                ``rdata`` out
==========  ====  ============================  ==================================================

The parameters are ``NUM_CORES`` and ``NUM_RAILS`` (64 and 8 by default), and
core c belongs to rail c / 8. Three more parameters, ``SCALE_WIDTH``,
``ENERGY_INT_WIDTH`` and ``CYCLE_WIDTH`` (32, 64 and 48), narrow the scale and
the counters for the proof and for one unit test. A build must keep their
defaults.

Counter formats
---------------

======================  ============  ================================  =======================
Counter                 Bits          Unit                              Wraps at
======================  ============  ================================  =======================
core, rail, package     64 + 16       ``power`` code x ``TEL_SCALE``,   2^64 (2^80 with the
energy                  fraction      2^-16 W x cycle at reset          fraction)
residency, per core     48            cycles                            2^48
throttle reason,        48            cycles                            2^48
per core
======================  ============  ================================  =======================

Only the 64-bit integer part of an energy counter is copied into the snapshot
and read. The fraction stays in the live counter.

Energy arithmetic
-----------------

On each window, core c adds the exact product

``increment[c] = est.power[c] x TEL_SCALE``

where ``est.power`` is the 24-bit power of the committed bank (2^-16 W) and
``TEL_SCALE`` is UQ16.16. The 56-bit product has 16 fraction bits, which line
up with the counter's fraction, so nothing is rounded. Rail r adds the exact
sum of the increments of cores 8r to 8r+7, and the package adds the exact sum
of all of them. At the reset value of ``TEL_SCALE`` (256.0, one window of 256
cycles) the integer part counts 2^-16 W x 1 cycle and the fraction stays 0.
Another scale gives another unit, and the fraction then carries what the
integer part cannot hold yet.

Each lane splits the 24-bit power into two 12-bit parts and the 32-bit scale
into four 8-bit parts, and forms eight partial products of 12 x 8 bits in one
stage. Each product is left as a sum and a carry row from a carry-save tree of
its eight partial rows. The two rows add up to the product exactly, because
every row is non-negative and the product fits in 20 bits. The products are
never resolved on their own. Their sixteen rows enter two carry-save trees at
their weights:

- the core tree adds the product rows to the core's counter and leaves a sum
  and a carry row, which a two-stage adder turns into the core's new count;
- the rail tree adds the product rows to the rail's running increment, which
  it keeps as a sum and a carry row, so the running increment needs no carry
  propagation from one core to the next.

When the last core of a rail has passed, a three-row tree adds the rail's
running increment to the rail counter, and a tree of 2 x ``NUM_RAILS`` + 1
rows adds every rail's running increment to the package counter. Both end in
the same two-stage adder. All sums are taken modulo 2^80.

Adder timing
~~~~~~~~~~~~

The synthesized adders ripple, so no add of two operands in the unit ripples
over more than 20 bits in one cycle. The residency and throttle-reason
counters are exempt, because each half of a counter only increments, and an
incrementer's carry into a bit is the AND of the bits below it, which
synthesis builds as a tree. Each 80-bit add takes two cycles over four
20-bit segments. In the first cycle the lowest segment is added, and every
other segment is added once for a carry in of 0 and once for a carry in of 1.
All of these sums are registered with their carries out. In the second cycle
the carry out of each segment picks the registered sum of the next, so that
cycle holds three selects and no add.

These adds compute the new counts beside the counters, and a counter is only
ever written with a fully resolved value. No carry is in flight in a counter
at any edge, so a snapshot taken in any cycle copies exact values and needs no
correction on the read path.

The 48-bit cycle counters are kept as two 24-bit halves. A flag registered
with the low half says that it is all ones, so the high half steps on the same
edge as the low half wraps, and the counter holds its exact count after every
edge. Both halves are incremented ahead of the count enable, which only picks
the incremented or the held value, because some enables come late in the cycle
from the ramp limiter's grants.

Commit timing
-------------

Let ``est.window_done`` be high in cycle W. The unit copies ``cfg.tel_scale``
at the end of cycle W and reads ``est.power`` of core 8r+k in cycle W+1+k for
every rail r at once. The estimator holds the bank from cycle W until its next
``window_done``, so the eight cycles of reads see one bank. A ``TEL_SCALE``
write takes effect at the next ``window_done``.

======================  ==============================================================
Cycle                   Work
======================  ==============================================================
W                       ``window_done``, scale copied at the end
W+1+k, k = 0 to 7       lane selects the power of core 8r+k
W+2+k                   eight partial products, each as a sum and a carry row
W+3+k                   core tree and rail tree, both registered
W+4+k                   segment sums of the core's new count
W+5+k                   segment selects, the new count is held for the commit
W+11                    rail and package trees
W+12                    segment sums of the rail and package counts
W+13                    segment selects, and every counter takes its new count at the
                        end of this cycle (the commit)
======================  ==============================================================

The energy counters change only at the end of cycle W+13, and all of them
together. The next ``window_done`` must come in cycle W+14 or later, which
the estimator's 256-cycle window always gives. A ``window_done`` during a run
is not taken, its window is lost, and the checker reports it.

Residency and throttle reasons
------------------------------

Every cycle out of reset, each cycle counter of a core steps by one while its
condition holds in that cycle. Exactly one of the three residency counters
steps in each cycle, so their sum is the number of cycles since reset, modulo
2^48.

==========  =============================================================
Counter     Counts a cycle of core c when
==========  =============================================================
ACTIVE      ``idle.state[c]`` is ``IDLE_ACTIVE``
CGATED      ``idle.state[c]`` is ``IDLE_CLOCK_GATED`` or ``IDLE_TRANSITION``
PGATED      ``idle.state[c]`` is ``IDLE_POWER_GATED``
PKG         ``target.reason[c]`` is ``LIMIT_PACKAGE``
RAIL        ``target.reason[c]`` is ``LIMIT_RAIL``
THERM       ``target.reason[c]`` is ``LIMIT_THERMAL``
DROOP       ``droop.active[c]``
HOT         ``temp.trip[c]``, ``temp.ext_hot`` or ``temp.critical``
RAMP        ``ramp.hold[c]``
==========  =============================================================

The reasons are not exclusive, and a core can count several in one cycle.

Snapshot rule
-------------

``cfg.tel_snapshot`` is high for one cycle when software writes 1 to
``TEL_CTRL.SNAPSHOT``. If it is high in cycle t, every snapshot register takes,
at the end of cycle t, the value its counter holds after that edge. An energy
commit in cycle t and the cycle counts of cycle t are therefore in the
snapshot, and nothing committed on that edge is left out. The snapshot then
holds until the next ``SNAPSHOT`` write, so the ``LO`` and ``HI`` words of one
counter always come from the same snapshot. Every snapshot register is 0
after reset, and every read returns 0 until the first snapshot.

Read timing
-----------

The register block sends ``read.start`` with the word address (byte address
>> 2) for a read in 0x6010 to 0x7FFF. ``read.valid`` is high, with
``read.rdata``, exactly 4 cycles later: a start in cycle t is answered in
cycle t+4. The register block completes the transfer one cycle after
``valid``, which gives 5 wait states. The register block forwards only mapped
words, so an unmapped word in that range ends in PSLVERR without a wait
state. The unit itself answers any other word with 0 at the same timing.

The read mux is pipelined one select level per stage:

=====  =============================================================
Stage  Work
=====  =============================================================
1      decode the word into a core and item, or a rail or package item
2      one word per group of four cores, and the rail or package word
3      one word per block of four groups
4      the block, or the rail or package word, into ``rdata``
=====  =============================================================

Wrap and reset
--------------

Every counter wraps without any flag: the energy counters modulo 2^64 in the
integer part (2^80 with the fraction), the cycle counters modulo 2^48. The
rail and package sums hold across a wrap because they hold modulo 2^80.

While ``rst_n`` is low, every counter, fraction, snapshot register and
pipeline register is cleared. A run in progress is dropped, so the window
whose ``window_done`` came before the reset is not counted. The cycle counters
start counting in the first cycle out of reset.

Registers
---------

The configuration is in the register block. The counters are read through the
read port, and every write to them ends in PSLVERR.

=========================  =====================  ==========================================
Register                   Offset                 Contents
=========================  =====================  ==========================================
``TEL_CTRL``               0x6000                 SNAPSHOT[0], WO, pulses ``cfg.tel_snapshot``
``TEL_SCALE``              0x6004                 SCALE[31:0], UQ16.16, reset 0x01000000
``TEL_PKG_ENERGY_LO/HI``   0x6010, 0x6014         package energy bits [31:0], [63:32]
``TEL_CORE_ENERGY_LO/HI``  0x6100 + 8c (+4)       energy of core c
``TEL_RAIL_ENERGY_LO/HI``  0x6300 + 8r (+4)       energy of rail r
``TEL_RES_ACTIVE_LO/HI``   0x6800 + 0x20c (+4)    ACTIVE of core c, bits [47:32] in HI[15:0]
``TEL_RES_CGATED_LO/HI``   0x6808 + 0x20c (+4)    CGATED of core c
``TEL_RES_PGATED_LO/HI``   0x6810 + 0x20c (+4)    PGATED of core c
``TEL_THR_PKG_LO/HI``      0x7000 + 0x40c (+4)    PKG of core c, bits [47:32] in HI[15:0]
``TEL_THR_RAIL_LO/HI``     0x7008 + 0x40c (+4)    RAIL of core c
``TEL_THR_THERM_LO/HI``    0x7010 + 0x40c (+4)    THERM of core c
``TEL_THR_DROOP_LO/HI``    0x7018 + 0x40c (+4)    DROOP of core c
``TEL_THR_HOT_LO/HI``      0x7020 + 0x40c (+4)    HOT of core c
``TEL_THR_RAMP_LO/HI``     0x7028 + 0x40c (+4)    RAMP of core c
=========================  =====================  ==========================================

Checker
-------

``rtl/checkers/msk_telemetry_chk.sv`` is bound to ``msk_telemetry`` and
asserts, in every cycle out of reset:

- each rail's energy counter equals the sum of its cores' counters, and the
  package counter the sum of the rails, modulo 2^80;
- the energy counters change only on the edge that ends a commit cycle, and a
  commit comes exactly 13 cycles after each ``window_done``;
- ``window_done`` never comes within 13 cycles of the one before;
- after a snapshot, every snapshot register equals its counter's value after
  that edge, and without a snapshot it holds;
- each cycle counter steps by exactly its condition of the cycle before;
- exactly one residency condition holds per core, and the three residency
  counters add up to the cycles since reset;
- ``read.valid`` is high exactly 4 cycles after each ``read.start`` and at no
  other time.

Proof
-----

``dv/formal/tel_energy.sby`` proves that no energy count is ever lost, with
the harness ``dv/formal/msk_tel_energy_formal.sv`` at the small build's sizes
(16 cores, 2 rails). The harness drives free ``est.power`` values, free
``TEL_SCALE`` values, free ``window_done`` and ``SNAPSHOT`` strobes and a free
reset. It assumes what the estimator guarantees: the first cycle is in reset,
``est.power`` changes only in a ``window_done`` cycle, and a ``window_done``
comes no sooner than 14 cycles after the one before. Beside the design it
keeps, per core, the sum of every increment given (``est.power`` x scale at
each ``window_done``, with its own multiply, added 13 cycles later) and copies
of those sums at each snapshot. It asserts that:

- every core counter equals the sum of all increments given to that core;
- every rail counter equals the sum of its cores' counters, and the package
  counter the sum of the rails;
- every snapshot register equals the harness's copy of its sum, taken after
  the edge of the snapshot cycle;
- the commit comes in the cycle the harness expects.

To split the arithmetic into steps a solver can take one at a time, the
harness also asserts what each lane stage holds in each phase of a run: the
selected power, the products against the harness's own product, the core and
rail trees against the sums they stand for, each new count, and the rail and
package trees and adds. A failing stage assertion fails the proof like any
other.

The proof narrows the design through its parameters. ``ENERGY_INT_WIDTH`` is
8, so the counters are 24 bits with the 16-bit fraction, and one window's
increment can wrap them. ``SCALE_WIDTH`` is 1, so the scale is 0 or 2^-16 and
the lane's products reduce to the two parts of the power. The 24-bit power
input keeps its full width. With a 4-bit or 8-bit scale, the solver had not
reached the first commit after 8 to 10 minutes, so the full-width products are
checked only in simulation.

====================================  =========================================  ===============
Figure                                Result                                     Make target
====================================  =========================================  ===============
no energy count is lost, 16 cores on  holds to depth 18 (bounded), 396 to 859 s  ``make formal``
2 rails
====================================  =========================================  ===============

Depth 18 covers reset, one window and its commit, which the earliest window
reaches in step 14, with a snapshot in any cycle, the commit cycle included.
It does not reach the commit of a second window. An unbounded proof by
k-induction at depth 4 with the same settings gave no answer within 25
minutes, the solver still being on its first induction step, so it is not
part of the proof file.

Two planted faults were run against the proof. Replacing the carry row of the
rail tree by its sum row fails a stage assertion in step 14, and a snapshot
that leaves out the increment of its commit cycle fails the snapshot
assertion in step 16.

What was run
------------

Lint (Verilator ``-Wall`` and slang) is clean on both builds with the unit
and its checker instantiated in the top, as ``make lint`` runs them. A smoke
testbench outside the repository ran both builds against an independent
model of every counter, with snapshots in commit cycles and reads of every
mapped and unmapped word. The unit testbench ``dv/unit/tel/`` compares every
counter, snapshot and read with a cycle-exact reference model on both builds
(``make test``, tests ``tel_*``). At full width the low half of a cycle
counter first wraps 2^24 cycles after reset, and no full-width test takes a
snapshot on that edge, so ``tel_halves_narrow`` runs the small build with
16-bit cycle counters and takes a snapshot on the edge of every low-half
wrap, or in the cycle before or after it, up to past the counters' own wrap.
Synthesis of the energy counters alone (``msk_tel_energy``) at the large
build's size meets the clock with ideal clocks with 549 ps to spare on the
present sources. The synthesis of the whole design (``make synth``) and the
layout of the telemetry block at one rail (``make pnr-telemetry``) ran on the
present lanes and adders; the README gives their figures. ``make coverage``
counts the unit's lines and branches with the rest of the RTL and prints
them for its folder.

Only the 64-bit integer part of each energy counter is snapshotted and read.
The 80-bit values of a rail and of its cores agree to the bit, but with a
``TEL_SCALE`` that has fraction bits the integer part of a rail can exceed
the sum of its cores' integer parts by up to the number of cores on the rail
less one, and the package likewise. With a whole-number scale, the reset
value among them, the integer parts agree to the bit.
