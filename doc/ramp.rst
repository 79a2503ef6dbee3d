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

================  ====  ============================  ==================================================================================
Field             Effect
================  ==================================================================================
``MAX``           decisions from the same cycle. A lower limit frees no slot early, so the rail grants
                  nothing until ``active`` is below the new limit.
``SIZE``          decisions and the refill of the same cycle, so tokens above a lower size are cut to
                  it at the end of that cycle
``RATE``          the refill at the end of the same cycle
``TIME``          slots taken at the end of the same cycle, while slots in use keep their time
``RAMP_STEP[l]``  decisions two cycles later, and the charge of a decision one cycle earlier than that
================  ==================================================================================

Reset
-----

While ``rst_n`` is low every grant is low. Reset fills every bucket to
0x7FFFFFF (the reset value of ``SIZE``), frees every slot, sets every pointer
to 0, empties the pipelines and clears ``waiting``, ``longest_wait`` and the
wait counters. In the first cycle after reset the rails decide normally, and
a request that was high during reset is a candidate from the third cycle after
reset.

Registers
---------

=====================  =======================  =======  ========  ======  =========  ============================================
Offset                 Register                 Bits     Field     Access  Reset      Use
=====================  =======================  =======  ========  ======  =========  ============================================
``0x0A80``             ``RAMP_CONCURRENT``      [3:0]    MAX       RW      8          slots per rail, 0 counts as 1
``0x0A84``             ``RAMP_BUCKET``          [26:0]   SIZE      RW      0x7FFFFFF  bucket size, 2^-16 A
``0x0A88``             ``RAMP_REFILL``          [23:0]   RATE      RW      0xFFFFFF   refill per cycle, 2^-16 A
``0x0A8C``             ``RAMP_TIME``            [15:0]   CYCLES    RW      0          cycles a grant holds a slot, 0 holds none
``0x0AC0 + 0x4 l``     ``RAMP_STEP[l]``         [23:0]   CURRENT   RW      0          worst-case step to level l, 2^-16 A
``0x510C + 0x20 r``    ``RAMP_STATE[r]``        [4:0]    WAITING   RO      0          ``stat.waiting[r]``
``0x510C + 0x20 r``    ``RAMP_STATE[r]``        [11:8]   ACTIVE    RO      0          ``stat.active[r]``
``0x510C + 0x20 r``    ``RAMP_STATE[r]``        [31:16]  LONGEST   RO      0          ``stat.longest_wait[r]``
``0x5110 + 0x20 r``    ``RAMP_TOKENS[r]``       [26:0]   TOKENS    RO      0          ``stat.tokens[r]``
=====================  =======================  =======  ========  ======  =========  ============================================

``CORE_IDLE[c]`` bit 12 (RAMP_HOLD) shows ``stat.hold[c]``.

Summary of timing
-----------------

=========================================  ===============================================
Event                                      Effect
=========================================  ===============================================
request raised in cycle a                  candidate from a+2, grant pulse at a+5 at the
                                           earliest
decision in cycle x picks w                grant pulse at x+3, charge, slot and pointer
                                           at the end of x+2, cycles x+1 and x+2 decide
                                           nothing
slot taken at the end of x+2               in use from x+3 to x+2+``TIME``
grant pulse in cycle g                     ``longest_wait`` from g+2
request state in cycle t                   ``waiting`` at t+1, ``hold`` at t
=========================================  ===============================================

Checks
------

The bound checker ``msk_ramp_limiter_chk`` is bound into each rail of the
limiter. It asserts that a grant comes only with its request, that a rail
grants at most once in three cycles, that a new slot never takes the count
above the limit of its decision, that the tokens follow the refill and charge
formula above exactly and never exceed ``SIZE`` of the previous cycle, and that
a request meeting the conditions of the bound is granted within B. It also
asserts the requester rules of the handshake. The unit tests of the limiter
are listed in ``dv/unit/ramp/testlist``.
