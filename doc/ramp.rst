Ramp limiter
============

The ramp limiter (``msk_ramp_limiter``) spaces out the moments at which cores
draw more current, so that the current of a rail rises in steps the supply can
follow. Every wake, throttle release, droop-cap raise and frequency increase
first asks the limiter for a grant. Each rail has its own token bucket and its
own set of slots: a grant spends the request's current step from the bucket,
which refills at a fixed rate, and holds a slot for a programmed time, so that
only a set number of cores ramp at once. This is the staggered switching of
*Power Emulation and DVFS for Smart-Card Multiprocessors*, section 2.2.2 (run-time
based approaches), where the switching-on of clock-gated components is delayed
so that only a few switch together. The current step is taken from a per-level
worst-case table, not from the last estimate, because an idle core's estimate
is near zero.

All timing below counts clock cycles. "In cycle t" means the value is present
during cycle t and is sampled by the edge that ends it. "At the end of cycle
t" means the edge that ends cycle t, so a register written there shows the new
value in cycle t+1.

Ports
-----

================  ====  ===========================  =================================================
Port              Dir   Width or modport             Description
================  ====  ===========================  =================================================
``clk``           in    1                            clock
``rst_n``         in    1                            synchronous reset, active low
``warm_rst``      in    1                            reset of the block alone, read while ``rst_n`` is low
``cfg``           in    ``msk_cfg_if.ramp``          ``ramp_concurrent``, ``ramp_bucket``,
                                                     ``ramp_refill``, ``ramp_time``, ``ramp_age``,
                                                     ``ramp_step``
``seq_ramp``      in    ``msk_ramp_if.limiter``      frequency increases from the sequencer
``idle_ramp``     in    ``msk_ramp_if.limiter``      wakes from the idle-state unit
``droop_ramp``    in    ``msk_ramp_if.limiter``      throttle releases and cap raises from the droop
                                                     response
``stat``          out   ``msk_rampstat_if.limiter``  ``hold``, ``waiting``, ``longest_wait``,
                                                     ``active``, ``tokens``
================  ====  ===========================  =================================================

``cfg.wake_level`` is part of the modport but is not read, because the
idle-state unit puts the wake level into its own requests.

Every requester follows the handshake of ``msk_ramp_if``. It raises
``req[c]`` with ``from_level[c]``, ``to_level[c]`` and ``full[c]`` and keeps
the three fields unchanged for as long as ``req[c]`` is high. ``grant[c]`` is
a one-cycle pulse. It is qualified by the request of the same cycle, so it is
high only in a cycle in which ``req[c]`` is high, and it depends on
``req[c]`` combinationally. A requester must therefore never derive
``req[c]`` from ``grant[c]`` of the same cycle. After a grant in cycle g the
requester drops ``req[c]`` in cycle g+1, and it may raise a new request in
cycle g+2.

A requester may withdraw a request by dropping ``req[c]`` in any cycle
before its grant, also while the limiter is deciding it. A request that is
low in cycle d gets no grant in cycle d or later, so it is not charged, takes
no slot and does not move the round-robin pointer. After a withdrawal in
cycle d (the first cycle with ``req[c]`` low), the requester keeps ``req[c]``
low in cycle d+1 as well and may raise a new request in cycle d+2 at the
earliest. The new request is decided with its own fields, because every
decision that could still pick the withdrawn request ends by cycle d+1. The
sequencer and the idle-state unit never withdraw a request. The droop
response withdraws a release request in the cycle after a new crossing
reaches its port, once the crossing is in its port register (see the chapter
*Droop response*).

Requesters and steps
--------------------

Core c belongs to rail c / 8. Each rail therefore has 24 requesters, the
three classes of its eight cores, numbered in the order below. Requester k of
rail r is class k / 8 of core 8r + (k mod 8).

=========  ==============  ==============
Index k    Class           Interface
=========  ==============  ==============
0 to 7     sequencer       ``seq_ramp``
8 to 15    idle states     ``idle_ramp``
16 to 23   droop response  ``droop_ramp``
=========  ==============  ==============

The step of a request, in 2^-16 A, is

.. code-block:: none

   step = full ? RAMP_STEP[to] : max(RAMP_STEP[to] - RAMP_STEP[from], 0)

where ``from`` and ``to`` are the request's levels. Each requester class
sets ``full`` as below.

=================================  ========  ===============================  ===============
Request                            ``full``  ``from_level``                   ``to_level``
=================================  ========  ===============================  ===============
sequencer frequency increase       0         present level                    new level
idle-state wake                    1         wake level                       wake level
droop throttle release             1         present level                    present level
droop cap raise                    0         new cap                          new cap
=================================  ========  ===============================  ===============

A frequency increase is therefore charged the rise of the table between its
two levels, and a droop cap raise is charged nothing, because the frequency
increase that follows it is charged. The step is computed in
two register stages: the table is read with the levels of cycle t and the
difference is registered at the end of cycle t+1. The step used by a decision
in cycle t is therefore computed from the request and the ``RAMP_STEP``
entries of cycle t-2. Because a request holds its levels, only a table write
can change the step of a waiting request, and the new entries reach the
decisions two cycles after they change.

Design
------

Each rail has its own decision pipeline of three stages, and the rails work
in parallel. In the compare stage every waiting request's step is compared
with the tokens, and the slot count with the limit. The next two stages pick
the winner round-robin, first among the eight requesters of each class and
then among the three classes. The last stage qualifies the winner with its
request of that cycle. If the request is still high, the stage gives the
grant pulse, charges the winner's step to the bucket, takes a slot for it and
moves the round-robin pointer, all in the same cycle. If the winner has
withdrawn its request, the decision grants nothing.

A decision sees the bucket, the slots and the pointer only after every earlier
grant of its rail has been charged. To keep it so, a grant cancels the two
decisions behind it in the pipeline. A decision that grants nothing cancels
nothing, so a request that becomes eligible is seen in the next cycle.

The rate of the limiter is one grant per rail every three cycles, eight grants
every three cycles in the large build, and this rate is part of the design. A
grant every cycle would need the charge of one grant, the refill and the
compare of the next request in one stage, which does not fit 450 MHz at one
compare-select per stage. The bounds below are stated at this rate.

Small requests raised again right after their grants could keep the tokens
below a large waiting step forever, because round-robin lets every eligible
request pass one that does not fit. An age limit prevents this. A request
that has waited longer than ``AGE`` cycles is aged, and while a rail has an
aged request, only aged requests of that rail are granted, each only when the
bucket is full. Later requests therefore wait behind every aged one, and the
bucket refills to the largest step before each aged grant.

Cycle timing
------------

The rules below give the state of rail r in every cycle. ``MAX``, ``SIZE``,
``RATE``, ``TIME`` and ``RAMP_STEP`` are the register fields of the cycle
named.

Candidates
~~~~~~~~~~

Requester k is a candidate in cycle t when its ``req`` is high in cycles
t-2, t-1 and t and it received no grant pulse in cycles t-2, t-1 or t. Put
simply, a request raised in cycle a is a candidate from cycle a+2 until its
grant pulse or its withdrawal.

Requester k is aged in cycle t when it is a candidate in cycle t, its
request was high and had no grant pulse in cycle t-1, and its wait in cycle
t-1 was at least ``AGE`` of cycle t-1. The wait of a request raised in cycle a
is t - a in cycle t, saturating at 65535, so the request is aged from cycle
a + max(2, ``AGE`` + 1) until its grant pulse. A withdrawn request loses its
wait, and a request raised again after it starts from 0.

Decisions
~~~~~~~~~

Every cycle t is a decision cycle of rail r, except the two cycles after a
decision that granted (cycles x+1 and x+2 after a granting decision in cycle
x). A decision in cycle x grants when it has a winner whose ``req`` is still
high in cycle x+2. In a decision cycle t, requester k is eligible when all of
these hold:

* k is a candidate in cycle t,
* ``active(t) < max(MAX, 1)``, where ``active(t)`` is the number of slots in
  use in cycle t,
* ``step(k) <= T(t)`` or ``T(t) >= SIZE``, where ``T(t)`` is the rail's
  tokens in cycle t.
* if some requester of the rail is aged in cycle t, k is aged and
  ``T(t) >= SIZE``.

The bucket is full when ``T >= SIZE``, and a request larger than the bucket is
then granted, so no request waits forever for tokens it can never reach. T can
exceed ``SIZE`` only in the first cycle in which a lower ``SIZE`` is seen.

The winner is the first eligible requester in the order P, P+1, ..., 23, 0,
..., P-1, where P is the rail's pointer. The pointer is the index after the
last requester granted, (w + 1) mod 24 after a grant to w, and 0 after reset.
If no requester is eligible, the decision grants nothing. If the winner's
``req`` is low in cycle x+2, the decision grants nothing either, even when
other requesters were eligible. It then has no effect at all, and the
decisions of cycles x+1 and x+2 go on.

Grant, charge and slot
~~~~~~~~~~~~~~~~~~~~~~

A decision in cycle x that picks requester w, with ``req`` of w high in
cycle x+2, has these effects:

* ``grant[c]`` of w is high in cycle x+2, and only then.
* At the end of cycle x+2 the bucket is charged. The charge is
  ``min(step, T(x+2))``, where step is w's step in cycle x+1 (from the table of
  cycle x-1), so the tokens never go below zero.
* At the end of cycle x+2 a slot is taken with ``TIME`` of cycle x+2. The slot
  is in use in cycles x+3 to x+2+``TIME`` and free from cycle x+3+``TIME``.
  With ``TIME`` 0 no slot is taken.
* At the end of cycle x+2 the pointer becomes (w + 1) mod 24.

Refill
~~~~~~

The bucket refills at the end of every cycle, after the charge of that cycle
if there is one, and saturates at ``SIZE`` of the same cycle:

.. code-block:: none

   T(t+1) = min(max(T(t) - charge(t), 0) + RATE, SIZE)

``charge(t)`` is the step of the winner of the decision in cycle t-2 if that
decision granted (the grant pulse is in cycle t), and 0 otherwise. ``RATE``
and ``SIZE`` are those of cycle t.

Latency
~~~~~~~

A request raised in cycle a on a rail with no other request, a full enough
bucket and a free slot is a candidate and decided in cycle a+2, and its grant
pulse comes in cycle a+4. This is the shortest latency from a request to its
grant.

Worst-case latency
------------------

Both bounds below use these terms, from the register fields of the rail:

.. code-block:: none

   M = max(MAX, 1)
   H = TIME
   J = ceil(min(STEP_MAX, SIZE) / RATE), or 0 when min(STEP_MAX, SIZE) is 0
   F = ceil(SIZE / RATE), or 0 when SIZE is 0
   G = 2 + max(1, J)
   E = max(0, H + 3 - M * G)

where ``STEP_MAX`` is the largest ``RAMP_STEP`` entry. G is the longest gap
between two grants that the bucket and the cancelled decisions allow, and E is
the further wait for a slot on every M-th grant when the slots, not the
bucket, set the pace. F is the time to fill an empty bucket.

Every request
~~~~~~~~~~~~~

A request raised in cycle a has its grant pulse no later than cycle a + W,
with

.. code-block:: none

   W = 2 + max(2, AGE + 1) + max(2, F + 1, H + 2) + 23 * G + floor(23 / M) * E

The request is aged from cycle a + max(2, ``AGE`` + 1) at the latest. From
then on only aged requests are granted, and only with a full bucket, so the
request is eligible in every decision that grants. Round-robin then lets each
of the other 23 requesters pass it at most once, because a requester granted
after the request aged is placed behind it by the pointer and needs ``AGE``
more cycles to age again. The term max(2, F + 1, H + 2) covers the
grants still in flight when the request ages, an empty bucket and slots held
by them. The bound holds when all of these are true:

* ``MAX``, ``SIZE``, ``RATE``, ``TIME``, ``AGE`` and ``RAMP_STEP`` do not
  change from cycle a until the grant,
* every slot in use in cycle a was taken with the present ``TIME``,
* no request of the rail is withdrawn from cycle a until the grant.

A withdrawal wastes at most the two decisions that picked the request before
it dropped, so each withdrawal of another request of the rail from cycle a
until the grant lengthens the bound by at most two cycles.

Requests raised together
~~~~~~~~~~~~~~~~~~~~~~~~

When any number of the 24 requesters of a rail, up to all of them, raise
their requests in the same cycle a, every one of them has its grant pulse no later than cycle a + B, with

.. code-block:: none

   B = 2 + max(2, J, H) + 23 * G + floor(23 / M) * E

The term max(2, J, H) covers the first decision and slots still held by
earlier grants. B holds when the conditions of W hold and also:

* no request of the rail was waiting in cycle a-1,
* ``AGE`` is at least B, so no request of the burst ages,
* if other requests of the rail are raised after cycle a, no requester of the
  rail is granted twice before the last grant of the burst.

Register values
~~~~~~~~~~~~~~~

With ``RATE`` 0 and a nonzero step, J has no bound, and a request whose step
exceeds the tokens waits until you raise ``RATE`` or lower ``SIZE``.

The reset values are the slowest safe settings, so that a reset of the block
alone cannot let the cores of a rail close their switches together:

* ``MAX`` 1, one ramp per rail at a time,
* ``TIME`` 0xFFFF, the longest hold,
* ``RAMP_STEP[l]`` 0x0FFFFF + 0x100000 l, a table rising by 16 A a level
  to the largest step, 0xFFFFFF, at level 15,
* ``RATE`` 1, the slowest refill that is not 0,
* ``SIZE`` 0x7FFFFFF and ``AGE`` 128.

A refill of 0 would stop every rail after its first grant, so it is not used.
The table rises, because a flat table would charge a frequency increase
nothing (``full`` is 0 and the two entries are equal). Entry 0 is not 0, so a
wake at the reset wake level (0) is charged as well. At the reset values J
is 16,777,215, F is 134,217,727, G is 16,777,217 and E is 0. W is
520,093,850 cycles (about 1.16 s at 450 MHz), and it is the grant bound of
every request at the reset values, bursts included, because ``AGE`` cannot
reach B there (B would be 402,653,208 cycles).

The smallest step at the reset values is 0x0FFFFF, a wake to level 0, and a
frequency increase costs 0x100000 a level. After a reset, the first grant of
a rail with a nonzero step therefore comes no earlier than 1,048,575 cycles
after the reset (about 2.3 ms), when the empty bucket holds that step. A
droop cap raise has a step of 0 and needs only a free slot. These settings
are meant only to keep the rails safe until software programs the limiter,
which you should do before you wake cores or enable the control loop.

No wake timeout includes the wait for a grant. The idle-state unit has no
timeout in ``RAMP_POWER`` and ``RAMP_CLOCK``, and the clock timeout of the
sequencer starts with the clock request, which follows the grant. The droop
response has no timeout.

With ``MAX`` 8, ``SIZE`` 0x7FFFFFF, ``RATE`` 0xFFFFFF, ``TIME`` 0, ``AGE``
128 and every step at most 0xFFFFFF, J is at most 1, F is 9, G is 3 and E is
0. B is then 73 cycles and W is 210 cycles. A single request is granted after
4 cycles.

A lower ``AGE`` gives a shorter W. Aged grants wait for a full bucket,
though, so an ``AGE`` below B can slow a burst beyond B. You should keep
``AGE`` at or above B of your settings unless single requests matter more
than bursts.

``AGE`` 128 suits the settings above, whose B is 73 cycles. B grows as
``RATE`` falls and the steps grow. With ``SIZE`` 16 A, ``RATE`` 1/256 A per
cycle, every step 1 A, ``MAX`` 8 and ``TIME`` 0, B is 6,192 cycles, and at
``AGE`` 128 the last of a burst of 24 requests is granted about 5,900 cycles
after the burst is raised, against about 2,065 without aging. You should
therefore set ``AGE`` again whenever you change ``RATE``, ``SIZE`` or the
steps.

Status
------

========================  ==========  ==============================================================
Output                    Timing      Value
========================  ==========  ==============================================================
``stat.hold[c]``          same cycle  some request of core c is high and has no grant pulse in this
                                      cycle
``stat.waiting[r]``       1 cycle     number of requests of rail r that were high without a grant
                                      pulse in the previous cycle
``stat.active[r]``        same cycle  slots in use, ``active(t)``
``stat.tokens[r]``        same cycle  tokens, ``T(t)``
``stat.longest_wait[r]``  2 cycles    longest wait of a granted request of rail r since reset,
                                      saturating at 65535
========================  ==========  ==============================================================

The wait of a request raised in cycle a and granted in cycle g is g - a
cycles, so the shortest wait is 4. A grant pulse in cycle g updates
``longest_wait`` from cycle g+2. A request still waiting does not count until
it is granted. A request already high when reset ends counts from the first
cycle after reset.

Register changes in flight
--------------------------

You can write every register at any time. Each field takes effect as below,
counted from the first cycle in which the limiter sees the new value.

================  ==================================================================================
Field             Effect
================  ==================================================================================
``MAX``           decisions from the same cycle. A lower limit frees no slot early, so the rail grants
                  nothing until ``active`` is below the new limit.
``SIZE``          decisions and the refill of the same cycle, so tokens above a lower size are cut to
                  it at the end of that cycle
``RATE``          the refill at the end of the same cycle
``TIME``          slots taken at the end of the same cycle, while slots in use keep their time
``AGE``           the aged flags of the next cycle
``RAMP_STEP[l]``  decisions two cycles later, and the charge of a decision one cycle earlier than that
================  ==================================================================================

Reset
-----

While ``rst_n`` is low every grant is low. Every reset empties every bucket
(T is 0 in the first cycle after reset), sets every pointer to 0, empties the
pipelines and clears ``waiting``, ``longest_wait``, the wait counters and the
aged flags. The slots depend on the kind of reset:

* In a reset cycle with ``warm_rst`` high (a reset of the block alone), all
  15 slots of every rail are loaded with a hold of 0xFFFF at the end of the
  cycle. If reset ends after cycle u, each slot is in use in cycles u+1 to
  u+65535 and free from cycle u+65536, as if it had been taken at the end of
  cycle u with ``TIME`` 0xFFFF. ``active`` reads 15 until then.
* In a reset cycle with ``warm_rst`` low (a power-on reset), every slot is
  freed.

A wake granted just before a reset of the block alone may still draw its
inrush current after the reset, and the limiter has no record of it. The
busy slots and the empty bucket therefore let no core of the rail ramp for
the longest hold, whatever ``MAX`` and ``TIME`` software writes, and the
bucket must refill before the first grant. The slots after reset count as
taken with ``TIME`` 0xFFFF for the conditions of W and B. Requests that
wait through the hold age, so once the slots are free they are granted only
on a full bucket, the first of them no earlier than F cycles after the reset. You
should therefore lower ``SIZE`` or raise ``AGE`` as well as the other fields
when you program the limiter after a reset of the block alone.

In the first cycle after reset the rails decide normally, and a request that
was high during reset is a candidate from the third cycle after reset.

Registers
---------

=====================  =======================  =======  ========  ======  =========  ============================================
Offset                 Register                 Bits     Field     Access  Reset      Use
=====================  =======================  =======  ========  ======  =========  ============================================
``0x0A80``             ``RAMP_CONCURRENT``      [3:0]    MAX       RW      1          slots per rail, 0 counts as 1
``0x0A84``             ``RAMP_BUCKET``          [26:0]   SIZE      RW      0x7FFFFFF  bucket size, 2^-16 A
``0x0A88``             ``RAMP_REFILL``          [23:0]   RATE      RW      1          refill per cycle, 2^-16 A
``0x0A8C``             ``RAMP_TIME``            [15:0]   CYCLES    RW      0xFFFF     cycles a grant holds a slot, 0 holds none
``0x0A90``             ``RAMP_AGE``             [15:0]   CYCLES    RW      128        wait after which a request is aged
``0x0AC0 + 0x4 l``     ``RAMP_STEP[l]``         [23:0]   CURRENT   RW      rising     worst-case step to level l, 2^-16 A
``0x510C + 0x20 r``    ``RAMP_STATE[r]``        [4:0]    WAITING   RO      0          ``stat.waiting[r]``
``0x510C + 0x20 r``    ``RAMP_STATE[r]``        [11:8]   ACTIVE    RO      0          ``stat.active[r]``
``0x510C + 0x20 r``    ``RAMP_STATE[r]``        [31:16]  LONGEST   RO      0          ``stat.longest_wait[r]``
``0x5110 + 0x20 r``    ``RAMP_TOKENS[r]``       [26:0]   TOKENS    RO      0          ``stat.tokens[r]``
=====================  =======================  =======  ========  ======  =========  ============================================

``RAMP_STEP[l]`` resets to 0x0FFFFF + 0x100000 l (see `Register values`_).
``CORE_IDLE[c]`` bit 12 (RAMP_HOLD) shows ``stat.hold[c]``.

Summary of timing
-----------------

=========================================  ===============================================
Event                                      Effect
=========================================  ===============================================
request raised in cycle a                  candidate from a+2, grant pulse at a+4 at the
                                           earliest
decision in cycle x picks w, ``req`` of w  grant pulse at x+2, charge, slot and pointer
high in x+2                                at the end of x+2, cycles x+1 and x+2 decide
                                           nothing
decision in cycle x picks w, ``req`` of w  nothing
low in x+2
request withdrawn in cycle d               no grant from d on, raised again at d+2 at the
                                           earliest
reset ends after cycle u                   bucket empty, with ``warm_rst`` high every slot
                                           in use until u+65535
slot taken at the end of x+2               in use from x+3 to x+2+``TIME``
grant pulse in cycle g                     ``longest_wait`` from g+2
request state in cycle t                   ``waiting`` at t+1, ``hold`` at t
request raised in cycle a, not granted     aged from a + max(2, ``AGE`` + 1)
=========================================  ===============================================

Checks
------

The bound checker ``msk_ramp_limiter_chk`` is bound into each rail of the
limiter. It asserts that no grant comes without its request in the grant
cycle and no charge or slot without a grant, that a rail
grants at most once in three cycles, that a new slot never takes the count
above the limit of its decision, that the tokens follow the refill and charge
formula above exactly and never exceed ``SIZE`` of the previous cycle, that
every request meeting the conditions of W is granted within W, lengthened by
two cycles for each withdrawal on its rail, and that a burst meeting the
conditions of B is granted within B. W is checked on every grant, whatever
the traffic. The checker also asserts the requester rules of the handshake,
the withdrawal rule included, and that every slot is in use after a reset
with ``warm_rst`` high.

The unit tests of the limiter are listed in ``dv/unit/ramp/testlist``, and
``ramp_check_large`` and ``ramp_check_small`` compare the trace of each with
the cycle model in every cycle. ``ramp_reset_large`` and ``ramp_reset_small``
run the reset values after a power-on reset and after a reset of the block
alone in the middle of traffic, and check the empty buckets, the busy slots
for 65,535 cycles and that nothing is granted before software opens the
limiter, frequency increases of one level included. ``ramp_withdraw_large`` and ``ramp_withdraw_small`` withdraw a
request before its decision, in the decision cycle, in the next cycle and in
the grant cycle, alone and beside a rival, and then withdraw requests at
random. ``ramp_starve_large`` and ``ramp_starve_small`` replay the starvation pattern
against the cycle model: seven small requesters of every rail are raised again
at once after their grants, beside one large wake. ``top_rv_ramp_starve_large``
and ``top_rv_ramp_starve_small`` replay it at the top level with clock-gated
wakes, where the large wake is that of a core whose faulted clock channel
charges it at its ceiling.
