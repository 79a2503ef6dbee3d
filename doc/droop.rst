Droop response
==============

The droop response (``msk_droop_response``) turns each core's droop-sensor
code into a clock-stretch request, an issue-throttle request and a level cap.
Each core is handled by its own instance of ``msk_droop_core``, and cores do
not interact. The code is registered at the port and compared with two
thresholds, each with a release level for hysteresis. The stretch and throttle
outputs are flops, so a code reaches them two cycles after it is presented. A
droop that persists lowers the core's droop cap one level at a time, and the
sequencer lowers the core's frequency as soon as the cap drops. Once the droop
has gone, throttle and then the cap are released one step per release time,
and every release step waits for a grant from the ramp limiter.

All timing below counts clock cycles. "In cycle t" means that a value is
present during cycle t and is sampled by the edge that ends it. The unit reads
its configuration fields in every cycle, so a field that changes in cycle n is
used by every compare of cycle n. A register write therefore acts from the
cycle after the write completes.

Ports
-----

==================  ====  ============================  ==================================================
Port                Dir   Width or modport              Description
==================  ====  ============================  ==================================================
``clk``             in    1                             clock
``rst_n``           in    1                             synchronous reset, active low
``warm_rst``        in    1                             reset of the block alone, read while ``rst_n`` is low
``droop_code``      in    NUM_CORES x 4                 sensor code per core, 0 no droop, 15 deepest
``clk_stretch``     out   NUM_CORES                     clock-stretch request per core
``issue_throttle``  out   NUM_CORES                     issue-throttle request per core
``cfg``             in    ``msk_cfg_if.droop``          configuration fields below
``opstate``         in    ``msk_opstate_if.consumer``   ``level``, the present level of each core
``cap``             out   ``msk_cap_if.source``         droop cap per core
``droop``           out   ``msk_droop_if.droop``        ``stretch``, ``throttle``, ``hold``, ``active``, ``escalations``
``ramp``            out   ``msk_ramp_if.requester``     release requests, ``grant`` is an input
``status``          out   ``msk_status_if.droop``       ``droop_set``
==================  ====  ============================  ==================================================

Configuration
-------------

The short names in the last column are used in the rules below.

========================  ============================  ====
Field                     Register field                Name
========================  ============================  ====
``stretch_threshold``     ``DROOP_STRETCH.THRESHOLD``   ST
``stretch_release``       ``DROOP_STRETCH.RELEASE``     SR
``throttle_threshold``    ``DROOP_THROTTLE.THRESHOLD``  TT
``throttle_release``      ``DROOP_THROTTLE.RELEASE``    TR
``droop_persist``         ``DROOP_PERSIST.CYCLES``      P
``droop_release``         ``DROOP_RELEASE.CYCLES``      R
========================  ============================  ====

Stretch and throttle
--------------------

In every cycle, ``droop_code[c]`` is registered into the port register
``code``. From ``code`` the unit computes, in every cycle:

.. code-block:: none

   stretch_set   = (code >= ST) or (code >= TT)
   stretch_next  = stretch_set or (stretch and code >= SR)
   throttle_set  = (code >= TT)

``clk_stretch[c]`` is the flop ``stretch``, which takes ``stretch_next`` at the
end of the cycle. ``issue_throttle[c]`` is the flop ``throttle``. It is set at
the end of every cycle with ``throttle_set`` and stays set until a release step
clears it (see Release).

A code presented in cycle t is in ``code`` in cycle t+1 and acts on
``clk_stretch`` and ``issue_throttle`` in cycle t+2. This holds for every code
in every state of the unit, including cycles with a grant, an escalation or a
register change, and only a reset interrupts it. Stretch release has the same
timing. Between the port and the output there is only the port register, one
4-bit compare per level and the output flop.

Stretch has hysteresis. Once set, it holds while ``code >= SR``, so with
``SR < ST`` a code between SR and ST keeps stretch set but does not raise it.
Throttle never falls in a cycle with ``code >= TR`` (see Release).

``status.droop_set[c]`` is high for one cycle, the first cycle in which
``clk_stretch[c]`` is high after being low (cycle t+2 above). A core that
stays stretched raises no further pulse.

Escalation
----------

Each core has a 16-bit persistence counter p. In a cycle in which
``clk_stretch[c]`` is low, p is cleared. In a cycle in which it is high, an
escalation occurs if ``p >= P`` and p is cleared, and otherwise p increments.
If ``clk_stretch[c]`` rises in cycle s, p is k in cycle s+k, the first
escalation occurs in cycle s+P and the cap is lower from cycle s+P+1. While
stretch stays high, each further escalation follows P+1 cycles after the one
before it. With P = 0 the cap drops in every cycle of stretch. A single cycle
with stretch low starts the count again.

An escalation in cycle e sets the cap, from cycle e+1, to:

.. code-block:: none

   cap = max(min(cap, level) - 1, 0)

Here ``cap`` and ``level`` (``opstate.level[c]``) are the values of cycle e.
The first escalation thus takes the core one level below its present level
even when its cap was higher. The same escalation increments
``droop.escalations[c]``, which saturates at 255.

Release
-------

A core is quiet in a cycle in which ``code`` is below all four levels ST, SR,
TT and TR. With the usual settings (``SR <= ST`` and ``TR <= TT``) this is
``code < SR`` and ``code < TR``. The thresholds are part of the rule so that a
crossed setting can never release while a threshold is being crossed.

Each core has a 16-bit quiet counter q. In a cycle that is not quiet, and in a
cycle with a grant that takes effect, q is cleared. In any other cycle q
increments while ``q < R`` and holds once ``q >= R``, so it never wraps.

A release step is requested in a cycle in which the core is quiet,
``q >= R``, no request of the core is waiting, and throttle is set or the cap
is below 15. ``ramp.req[c]`` is high from the next cycle, with these fields:

=====================  ========  =================================  ==================
Case                   ``full``  ``from_level``                     ``to_level``
=====================  ========  =================================  ==================
throttle set           1         ``opstate.level[c]``               same as from
throttle clear, cap    0         cap + 1                            cap + 1
below 15
=====================  ========  =================================  ==================

The fields are taken in the cycle in which the step is requested. Throttle is
therefore always released before the cap is raised. The request and its fields
stay unchanged until the cycle in which ``ramp.grant[c]`` is high or the
request is withdrawn (see `Withdrawal`_), and the request is low from the
cycle after the grant. A core has at most one request waiting.

A cap raise is charged no current by the ramp limiter, because its levels are
equal and its step is therefore 0. Raising the cap draws no current by
itself. The current rises when the sequencer raises the core's clock to the
new cap, and that frequency increase asks for its own grant, which is charged
the step from the core's level. A cap raise that was charged as well would
count the same step twice. The cap request still takes a slot for
``RAMP_TIME`` and its place in the rail's round-robin order, so the release
steps of a rail are spaced as before. Throttle releases keep the whole step
of the present level, because releasing throttle raises the core's current
at an unchanged clock.

A throttle grant in cycle g clears ``issue_throttle[c]`` from cycle g+1, and
a cap grant raises the cap by one from cycle g+1. The request shows on
``ramp.req[c]`` only in a quiet cycle (see `Withdrawal`_), and the limiter
grants only a request that is high in the grant cycle. Every grant therefore
takes effect. A grant never reaches a request that a registered crossing or a
level write has overtaken, but a grant in the cycle in which a crossing first
reaches the port does, as described under `Withdrawal`_.

Withdrawal
~~~~~~~~~~

A new crossing withdraws a waiting release request through the ramp
interface, so the limiter neither grants nor charges it and holds no slot for
it. The request is held in a register (``req_q``), and the unit shows it to
the limiter only in a quiet cycle:

.. code-block:: none

   ramp.req[c] = req_q and quiet

The limiter qualifies every grant with the request of the grant cycle
combinationally, so ``ramp.req[c]`` is formed from registers only (``req_q``,
``code`` and the configuration fields). A crossing presented at the port in
cycle t is in ``code`` in cycle t+1, so ``ramp.req[c]`` falls in cycle t+1
and ``req_q`` is cleared at the end of it. A request withdrawn in cycle t+1
gets no grant in cycle t+1 or later, also while the limiter is deciding it. A
level write that makes a cycle not quiet withdraws the request in the same
way, from the first cycle that uses the new level.

A grant in cycle t, the cycle in which the crossing first reaches
``droop_code[c]``, still takes effect. The code is registered at the port, so
``code`` holds the old value in cycle t, the cycle is quiet and the request
is high. A throttle grant clears ``issue_throttle[c]`` in cycle t+1, a cap
grant raises the cap by one from cycle t+1, and the step is charged. A
crossing at or above TT sets ``issue_throttle[c]`` again from cycle t+2, and
one at or above ST or TT sets ``clk_stretch[c]`` from cycle t+2, within the
two-cycle rule of `Stretch and throttle`_. A raised cap falls again only
through an escalation. This one-cycle exception is accepted because the
alternative, a compare of the port code gating the request, puts a path from
the ``droop_code`` input through the limiter's grant qualification to its
grant, charge and slot registers, and that path misses the clock with the
block's input budget.

After a withdrawal in cycle d (d = t+1 for a crossing), no step is requested
in cycle d+1, so ``ramp.req[c]`` is low in cycles d, d+1 and d+2, one cycle
more than the ramp interface requires. The quiet counter is cleared by the
crossing, so the next step is requested once the core has been quiet for R
cycles, and ``ramp.req[c]`` rises in cycle d+3 at the earliest. An escalation
needs ``clk_stretch[c]``, which follows a cycle that was not quiet, so a cap
request that is waiting when the cap falls has always been withdrawn first.

For example, let the core be quiet from cycle q0 on (the code has dropped at
the port in cycle q0-1) and let every request be granted in its first cycle.
The throttle request is raised in cycle q0+R, is high and granted in cycle
q0+R+1, and ``issue_throttle[c]`` is low from cycle q0+R+2. Each cap step then
follows R+2 cycles after the step before it, at q0+2R+4, q0+3R+6 and so on,
until the cap is 15. A later grant delays every following step by the wait.

Threshold settings
------------------

Equal or crossed levels are allowed, with these results:

* With ``SR = ST`` stretch has no hysteresis and follows ``code >= ST`` (or
  ``code >= TT``).
* A code at or above TT raises stretch as well as throttle, so with
  ``TT < ST`` stretch starts at TT.
* A release level above its threshold (``SR > ST``) adds nothing to the hold
  term, so stretch follows ``code >= min(ST, TT)`` without hysteresis. For the
  quiet rule the lower of each threshold and its release level applies.
* A threshold of 0 keeps its output set in every cycle. A release level of 0
  keeps stretch set once it is set. Any of the four levels at 0 means no cycle
  is quiet, so no release step is requested while it stays 0.
* With the reset values (all levels 15), stretch and throttle are raised at
  code 15 only, and every code below 15 is quiet.

Register changes during a droop
-------------------------------

A new level is used by the compare of the cycle in which it changes. A
threshold lowered to or below ``code`` sets its output from the next cycle,
and a stretch release level raised above ``code`` releases stretch from the
next cycle if no threshold holds it. Throttle falls only through a release
step, whatever the new levels.

A new P is compared with p from the cycle in which it changes. If it is at or
below the present count while stretch is high, the escalation occurs in that
cycle. A larger P lets the count run on to the new value. R behaves the same
way for q: a value at or below the present count makes a step due in the
first quiet cycle that sees it, provided no request is waiting. A register
write never changes the fields of a waiting request. It withdraws the request
only through the rule of `Withdrawal`_, when a level lowered to or below
``code`` makes the cycle not quiet.

Outputs
-------

Every output is a register or is formed from registers and the configuration
fields, so it changes in the cycle after its cause. No path leads from
``droop_code`` to an output within one cycle.

=========================  ===========================================================
Output                     Value
=========================  ===========================================================
``cap.cap[c]``             droop cap, to the allocator and the sequencer
``droop.stretch[c]``       ``clk_stretch[c]``
``droop.throttle[c]``      ``issue_throttle[c]``
``droop.hold[c]``          ``clk_stretch[c]``, the sequencer starts no voltage decrease
                           on the core's rail while it is high
``droop.active[c]``        ``clk_stretch[c] or issue_throttle[c] or cap.cap[c] != 15``
``droop.escalations[c]``   escalations since reset, saturating at 255
``status.droop_set[c]``    one-cycle pulse in the first cycle of ``clk_stretch[c]`` high
``ramp``                   ``req``, ``full``, ``from_level``, ``to_level`` as above
=========================  ===========================================================

Reset
-----

Reset is synchronous. From the first edge with ``rst_n`` low, ``code`` is 0,
stretch is low, both counters and the escalation count are 0, no request is
raised and no status pulse is high. A grant seen during reset is ignored. The
code presented in the last cycle of reset is lost, so if reset ends after
cycle u, the first code to reach the outputs is the one of cycle u+1, in
cycle u+3.

Throttle and the droop cap depend on the kind of reset. In a reset cycle
with ``warm_rst`` high (a reset of the block alone), ``issue_throttle[c]``
and ``cap.cap[c]`` keep their values. In a reset cycle with ``warm_rst`` low
(a power-on reset), throttle is cleared and the cap is set to 15. A core
throttled or capped when a reset of the block alone starts therefore stays
so through it, as the idle states keep their switches, and is released after
reset by the normal rule: first a throttle release step, charged the whole
step of ``opstate.level[c]``, then one cap step per grant, each after R quiet
cycles. The release cannot come sooner, because releasing throttle or
raising the clocks on a rail that may still be drooping, on many cores at
once, is the current step the limiter exists to space out.

The cap is kept for the sequencer. Its first requests after the reset are
limited by ``cap.cap[c]``, which holds the value from before the reset in
every reset cycle and after it. The cap rises by exactly one level in the
cycle after each cap grant and never rises otherwise. The first cap request
of a core follows R quiet cycles after the reset and the core's throttle
release, and the ramp limiter holds every slot for 65,535 cycles after a
reset of the block alone, so no cap rises before then. A core that was held
low by its droop cap before the reset is therefore started at or below that
level, and the cores of its rail climb back one granted level at a time.

The top (``msk_pmu``) forces ``clk_stretch`` low in every cycle in which
``rst_n`` is low, as it does with every request output, and forces
``issue_throttle`` low in every cycle in which ``rst_n`` and ``warm_rst`` are
both low. In a reset of the block alone ``issue_throttle`` shows the kept
value.

Registers
---------

The addresses and reset values are given in the register tables of the
chapter *Interface*.

=========================  ==============================================================
Register                   Use in this unit
=========================  ==============================================================
``DROOP_STRETCH``          THRESHOLD is ST, RELEASE is SR
``DROOP_THROTTLE``         THRESHOLD is TT, RELEASE is TR
``DROOP_PERSIST``          CYCLES is P
``DROOP_RELEASE``          CYCLES is R
``DROOP_STATUS[w]``        bit i is set by ``status.droop_set`` of core 32w + i, W1C
``IRQ_STATUS.DROOP``       bit 11, high while any ``DROOP_STATUS`` bit is set
``CORE_DROOP[c]``          CAP, STRETCH, THROTTLE, HOLD, ACTIVE and ESCALATIONS of core c
=========================  ==============================================================

Summary of timing
-----------------

===========================================  =============================================
Event in cycle t                             First cycle of the effect
===========================================  =============================================
``droop_code[c]`` at or above a threshold    ``clk_stretch``, ``issue_throttle``,
                                             ``droop_set``, ``hold``, ``active`` at t+2
``droop_code[c]`` below ST, TT and SR        ``clk_stretch`` low at t+2
``clk_stretch[c]`` rises (t = s)             first escalation in s+P, cap lower at s+P+1
escalation                                   cap and ``escalations`` at t+1
release step due                             ``ramp.req`` at t+1
grant                                        throttle low or cap + 1 at t+1, ``req`` low at t+1
crossing at the port, request waiting        a grant at t takes effect, ``req`` low at
                                             t+1, t+2 and t+3, no grant from t+1
level write ends quiet, request waiting      ``req`` low at t, t+1 and t+2, no grant
reset with ``warm_rst`` high                 ``issue_throttle`` and the cap kept
reset with ``warm_rst`` low                  throttle low, cap 15
===========================================  =============================================

Verification
------------

The checker ``msk_droop_response_chk`` is bound to every instance of the unit
and runs in every simulation. It asserts the two-cycle rule from the port for
both outputs, the stretch and throttle hysteresis, that the cap never rises
while ``clk_stretch`` is high and only by one with a cap grant, that throttle
falls only with a throttle grant, that a request shows only in a quiet cycle,
that a throttle grant clears throttle and a cap grant without stretch raises
the cap in the next cycle, that a waiting request drops in a cycle that is
not quiet and stays low for two more cycles, that throttle and the cap are kept through a reset of the block alone
and reset by a power-on reset, the request rules of the ramp interface, the
equal levels of a cap request, the ``droop_set`` pulse and the escalation
count.

The unit testbench in ``dv/unit/droop`` drives the small build's instance
with codes and grants cycle by cycle and compares every output with a
reference model of this chapter written in the testbench.

=====================  ==========================================================
Test                   Stimulus and check
=====================  ==========================================================
``release_withdraw``   a one-cycle crossing, to a code over SR only or over TT,
                       two to four cycles after a throttle or cap request is
                       raised, and a grant offered in one cycle from the
                       crossing cycle itself to nine cycles later, qualified by
                       the request as the limiter does. A grant in the crossing
                       cycle is taken and releases throttle or raises the cap in
                       the next cycle, and a crossing over TT sets stretch and
                       throttle again two cycles after it reaches the port. A
                       grant offered later is refused, throttle and cap are
                       unchanged, and the next request follows R quiet cycles
``warm_throttle``      a reset of the block alone with throttled, capped and
                       free cores, and a power-on reset. Throttle and cap are
                       kept through the first and reset by the second, and after
                       the first they are released only through granted
                       requests, throttle first and then one cap level per grant
``cap_charge``         every cap raise from 0 to 15 under a table of rising
                       steps; the request's step by the ramp chapter's formula
                       is 0, and a throttle release keeps the whole step
``random``             random codes, grant delays and register changes against
                       the model
=====================  ==========================================================

The top-level tests ``top_droop_*`` run the unit with the sequencer and the
ramp limiter. ``top_seq_withdraw_*`` crosses the release level just after a
throttle release request and checks that its grant leaves throttle set, and
``top_seq_droop_charge_*`` reads the rail's tokens through a release of three
escalations, in which each cap raise and the clock raise that follows it are
charged one step together. ``top_droop_warm_cap_*`` resets the block alone
while three cores are escalated and the droop lasts. It checks from the
registers and the device ports that each core keeps its cap, that the
initialization sends it level 0 and nothing above the cap, and that the cap
then rises one level per granted step, after the throttle release, once the
slots of the reset are free. A power-on reset in a second droop must set
every cap to 15.
