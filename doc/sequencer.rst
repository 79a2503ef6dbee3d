Operating-point sequencer
=========================

The sequencer moves every rail's regulator and every core's clock generator
to the operating points that the allocator and the caps ask for. On each rail
it raises the voltage before any frequency that needs it and lowers the
frequencies before the voltage, so the rail always serves the fastest core on
it. It keeps a sound lower bound on each rail's voltage and a sound upper
bound on each core's frequency, and it never issues a request that would let
the second need more than the first.

The unit is ``msk_opp_sequencer``. It contains one rail engine per rail
(``msk_seq_rail``), one regulator channel per rail (``msk_seq_vreg_channel``)
and one clock channel per core (``msk_seq_clk_channel``). Core ``c`` is on
rail ``c / 8``. Both kinds of channel run their handshake, timeout, faults,
re-issue and restart guard in the same module (``msk_seq_handshake``) and
add their own tracked state around it.

Effective target
----------------

Each core has a target level, which is loaded from ``target.level`` in every
cycle in which ``target.valid`` is high. The target resets to 0 and is loaded
with ``cfg.init_level`` in the cycle in which the initialization starts,
unless ``target.valid`` is high in that cycle. The effective target of core
``c`` is::

   committed[c] = min(max(target[c], sw_floor[c]),
                      sw_ceiling[c], thermal_cap[c], droop_cap[c], idle_cap[c])

Caps therefore win over the software floor. The effective target is
computed in three pipeline stages. A change of a cap or of the software
floor or ceiling is seen in ``opstate.committed`` and by the rail engines
three cycles later, and a new target four cycles after ``target.valid``.
Frequency increases do not wait for this pipeline. They also compare with
the droop and thermal caps of the cycle in which they are issued, as given
in `Frequency increases`_.

The op-point table gives for each level a clock-generator code
(``cfg.op_clk_code``) and a minimum regulator code (``cfg.op_vmin``). The
table must be non-decreasing in level, because the safety rules compare
levels and use the voltage of the highest one. The table and
``cfg.init_level`` must not change after the first enable.

Configuration
-------------

=========================  ======  =================================================
Field                      Scope   Use
=========================  ======  =================================================
``loop_en``                block   first high cycle starts the initialization
``init_level``             block   level set on every core by the initialization
``op_clk_code[16]``        level   clock-generator code of each level
``op_vmin[16]``            level   minimum regulator code of each level
``slew_step``              block   modelled slew, rail codes per cycle (UQ4.8)
``settle``                 block   cycles added after every slew
``vreg_timeout``           block   regulator handshake timeout in cycles
``clk_timeout``            block   clock handshake timeout in cycles
``sw_floor``               core    software floor of the effective target
``sw_ceiling``             core    software ceiling of the effective target
``vreg_fault_clr``         rail    clears the rail's faults and arms a re-issue
``clk_fault_clr``          core    clears the core's faults and arms a re-issue
=========================  ======  =================================================

Tracked state
-------------

The sequencer keeps the following state. The rules below refer to these
names.

=================  ========  ====================================================
Name               Scope     Meaning
=================  ========  ====================================================
``setpoint``       rail      last code sent to the regulator
``vfloor``         rail      lowest code the regulator may be at or heading to
``vhigh``          rail      highest such code
``known``          rail      the regulator output is modelled exactly
``level``          core      last acknowledged level
``last_req``       core      last level sent to the clock generator
``ceiling``        core      highest level the core may be running at
=================  ========  ====================================================

Reset sets ``vhigh`` to the top regulator code (255), because the regulator
may hold any code until the first clean handshake. When a regulator request
with code ``N`` is issued, ``setpoint`` becomes
``N``, ``vhigh`` becomes ``max(vhigh, N)`` and, if ``N`` is below
``vfloor``, ``vfloor`` becomes ``N`` at once. An increase therefore leaves
the floor where it was. When the slew wait of a clean handshake ends,
``vfloor`` and ``vhigh`` both become ``N`` and ``known`` is set.

When a clock request with level ``L`` is issued, ``last_req`` becomes ``L``
and ``ceiling`` becomes ``max(ceiling, L)``. When the request is acknowledged,
``level`` becomes ``L``. If the core's channel has no fault at that moment,
the handshake is clean and ``ceiling`` becomes ``L`` as well.

A timeout changes none of these bounds, because they already include the
code that was in flight. The rail's floor is then the lowest and its
``vhigh`` the highest code requested since the last clean handshake, and the
core's ceiling is the highest level requested since then. Only a later clean
handshake (for a rail, followed by its full slew wait) narrows them again.

Every rule of the sequencer keeps this invariant once a rail has finished its
initialization::

   op_vmin[ceiling[c]] <= vfloor[c / 8]     for every core c

It follows that a frequency increase to ``L`` is issued only if
``op_vmin[max(ceiling, L)] <= vfloor``, and a voltage decrease to ``N`` only
if ``N >= op_vmin[ceiling]`` for every core of the rail.

Sequence
--------

A rail engine in normal operation waits in ``IDLE`` until its rail has work:
a core without a clock fault whose effective target is above its
``last_req``, or a voltage target different from ``setpoint``. It then takes a
snapshot of its cores' effective targets (the plan) and runs these phases in
order:

#. ``FREQ_DOWN`` waits until no clock request of the rail is high and every
   core has ``last_req`` at or below its planned level or its present
   effective target, or has a clock fault. The decreases themselves are issued by the rule in
   `Frequency decreases`_.
#. ``VOLT_UP`` computes the voltage of the plan, the highest
   ``op_vmin[min(plan[c], committed[c])]`` over cores without a clock fault.
   If it is above ``setpoint``, the increase is issued and the phase waits
   for the acknowledge, the slew wait and the settle time.
#. ``FREQ_UP`` raises each core to ``min(plan[c], committed[c])`` through
   the ramp limiter, as given in `Frequency increases`_. It ends when no core
   has a ramp request or a clock request high and every core is at its goal,
   faulted or blocked by the floor rule.
#. ``VOLT_DOWN`` is skipped if ``VOLT_UP`` issued an increase, so only one of
   the two voltage steps occurs in a sequence. Otherwise it computes the
   highest ``op_vmin[max(committed[c], ceiling[c])]`` over the rail's cores
   (a core with a clock fault counts with its ceiling only). If that is below
   ``setpoint``, the decrease is issued as soon as no core of the rail has
   ``droop_hold`` high, and the phase waits for the acknowledge, the slew
   wait and the settle time. While a droop hold keeps the decrease waiting,
   the phase ends without a request as soon as a core of the rail without a
   clock fault has an effective target above its ``last_req``. The rail then
   starts a new sequence, which raises that core and computes the decrease
   again in its own ``VOLT_DOWN``.

Each phase waits ``log2(cores per rail) + 2`` cycles (five in both builds)
after it is entered before it acts, and so does ``IDLE`` when normal
sequencing starts. The rail's voltage targets come
from pipelined compare trees, and the wait lets them reflect every ceiling
and target of the previous phase.

The plan is the running sequence and the latest effective targets act as the
queued one. A change of target in mid-sequence trims the running sequence:

- pending increases go no higher than the new target, because ``FREQ_UP``
  uses ``min(plan[c], committed[c])``;
- decreases are issued as soon as each clock channel is idle;
- a voltage decrease that has not been issued is recomputed every cycle, and
  ``VOLT_DOWN`` ends without a request if the new voltage is no longer below
  ``setpoint``.

Handshakes already issued and slew waits already started run to completion.
A target above the plan waits for the next sequence.

A decrease that a droop hold keeps waiting is given up for such a target,
because the order of the two does not matter to the safety rules. Until it
is issued, the decrease changes neither ``setpoint`` nor ``vfloor``, and the
new sequence raises a core only where ``op_vmin[max(ceiling, L)] <= vfloor``
holds, after its own ``VOLT_UP`` if the core needs more voltage. The rail is
lowered later than it would be without the increase, and while the droop
lasts it could not be lowered anyway. A rail whose droop hold stays high
therefore serves increases with the latency of a quiet rail plus at most one
phase wait.

Frequency decreases
~~~~~~~~~~~~~~~~~~~

Once a rail has finished its initialization, a core whose effective target
is below its ``last_req`` is sent its effective target in the first cycle in
which its clock channel is ready. During the clock step of the
initialization, the initial level of `Reset and initialization`_ takes the
place of the effective target. This happens in any phase, mid-sequence and
while its rail or the core itself has a fault. A cap that drops below a
core's present level thus takes effect after one clock handshake at most.
Decreases do not use the ramp limiter.

Frequency increases
~~~~~~~~~~~~~~~~~~~

Let ``fast_cap[c]`` be the lower of ``droop_cap[c]`` and ``thermal_cap[c]``
as presented in the present cycle, without the three cycles of the
effective-target pipeline.

In ``FREQ_UP``, a core with goal ``G = min(plan[c], committed[c])`` above its
``last_req`` raises ``ramp.req[c]`` with ``from_level = last_req`` and
``to_level = G``, provided that ``fast_cap[c]`` is also above ``last_req``, its
clock channel is ready, neither the core nor its rail has a fault, and
``op_vmin[max(ceiling, G)] <= vfloor``. The ramp request is held until
``ramp.grant[c]`` is seen high. In that cycle the clock request is issued
with::

   L = min(to_level, G, fast_cap[c])

where ``G`` is taken again from the effective target of that cycle. A droop
escalation or a thermal trip that lowers a cap in the grant cycle, or in
either of the two cycles before it, is therefore obeyed, although
``committed`` does not show it yet. No request is issued if ``L`` is not
above ``last_req``, if the channel is no longer ready or if the floor rule
fails for ``min(to_level, G)``. That level is at least ``L`` and the table is
non-decreasing, so the rule then holds for ``L`` as well. Ramp requests are
raised only in ``FREQ_UP`` and only for increases. A grant that arrives after
``FREQ_UP`` has ended only clears the ramp request. ``FREQ_UP`` never ends in
a cycle in which a ramp request is pending or raised.

The idle cap and the software ceiling reach increases through ``committed``
only. The idle cap falls when a core is gated, and the gated core's clock
comes back only once its ``ceiling`` is at or below the level its wake was
charged at, so an increase issued in the three cycles does not make it run
faster. The software ceiling is changed by register writes, which have no
timing rule of this kind.

Handshakes and timeouts
-----------------------

Both channels follow the four-phase handshake of the interface
specification. A channel is ready when its request is low, its acknowledge
is low in the present cycle and it has no re-issue pending. The regulator
channel is also not ready during its slew wait. An acknowledge that is high
in a cycle in which the request is high completes the handshake. The request
drops at the next edge and the code is held until then.

``vreg_code`` carries ``setpoint``. ``clkgen_code`` carries
``op_clk_code[last_req]``. Both hold their value after the request drops.

The timeout counts the cycles in which the request is high. If the
acknowledge is still low in the last cycle of ``cfg.vreg_timeout`` (or
``cfg.clk_timeout``) cycles, the request drops at the following edge and the
channel's timeout fault is set. A timeout value of 0 behaves as 1. A
timeout also applies to the return phase: if the acknowledge stays high for
that many cycles after the request has dropped, the timeout fault is set,
but the handshake keeps its result.

Each channel leaves reset in its restart guard. A device may still finish a
request that a reset of the block alone cut short, and its acknowledge must
not be taken for the first request after reset. The guard therefore counts
the consecutive cycles in which the acknowledge keeps its present level,
from the first cycle after reset, and starts again from 1 in every cycle in
which the acknowledge changes. With a timeout of ``T`` cycles (the value of
``cfg.vreg_timeout`` or ``cfg.clk_timeout`` in force, 0 counting as 1), the
guard behaves as follows:

- When the acknowledge has been low in ``T`` consecutive cycles, the guard
  ends at the following edge and the channel is ready from the next cycle.
  The first request is therefore high at the earliest ``T + 1`` cycles after
  the first cycle of that low run, which is cycle ``T + 2`` after reset for an
  acknowledge that is low when reset ends.
- An acknowledge that rises during the guard is waited out. It sets no stray
  fault, and the count starts again.
- An acknowledge that is high in ``T`` consecutive cycles, counted from the
  first cycle after reset or from its rise, sets the channel's timeout fault
  at the end of the ``T``-th cycle, so the fault is seen ``T`` cycles after
  the rise (cycle ``T + 1`` after reset for an acknowledge high from reset).
  The channel stays in the guard. A fault clear while the acknowledge is
  still high starts the count again from the cycle after the clear, so the
  fault is set again exactly one timeout after the clear unless the
  acknowledge drops first. A clear while the count is still running leaves
  it as it is.

A rail or core whose channel is faulted in the guard is handled as any
timed-out channel: a regulator fault holds the rail in the voltage step of
the initialization, and a core with a clock fault counts as done in the
clock step. Because no request has been issued since reset, nothing is
re-issued after the clear, and the initial request is issued once the
acknowledge has been low for a full timeout. A request that a device
finishes late after a reset shows as an acknowledge that rises during the
guard, so the first request waits for the end of that acknowledge plus a
full timeout. The interface chapter gives the time within which a device
must finish such a request.

After a return-phase timeout in normal operation the channel stays not
ready for as long as the acknowledge is high. A fault clear in a cycle in which the acknowledge is
high puts the channel back in its return phase, and the timeout runs again
from the next cycle. If the acknowledge is still high in the last cycle of
that timeout, the timeout fault is set again, so it is seen exactly one
timeout after the clear. The channel becomes ready only once the acknowledge
is low. An acknowledge that stays high after a stray rise is handled in the
same way, and after the clear it shows as a timeout fault. A clear while the
return phase's timeout is still running leaves that timeout as it is.

An acknowledge that rises (low in one cycle, high in the next) while the
request is low sets the channel's stray fault once the restart guard has
ended. This includes a late acknowledge that arrives after a timeout has
dropped the request. During the guard a rise is never stray, and only the
guard's own timeout applies to it.

Faults
------

``status.vreg_timeout[r]``, ``status.vreg_stray[r]``,
``status.clk_timeout[c]`` and ``status.clk_stray[c]`` are levels. They are
set at the edge after the event and stay set until the matching bit of
``cfg.vreg_fault_clr`` or ``cfg.clk_fault_clr`` is high. A set in the same
cycle as a clear wins. ``opstate.rail_fault`` and ``opstate.core_fault`` are
the OR of the two faults of the rail or core.

While a rail has a fault, its engine starts no sequence and abandons a
running one at once, it issues no regulator request, and no core of the rail
is raised. Frequency decreases continue. While a core has a fault, it is not
raised and its acknowledges are not clean, so its ceiling stays at the
highest level requested since its last clean handshake, and the rail voltage
is held at or above the minimum voltage of that ceiling. Its decreases
continue.

A clear that removes a fault arms a re-issue. The channel sends its last
request again (``setpoint`` for a rail, ``last_req`` for a core) as soon as it
is ready. A rail's re-issue is followed by the slew wait described below,
which starts from the worst case. If the channel has issued no request
since reset, nothing is re-issued.

A clear does not end a fault whose cause is still present. While the
channel's acknowledge stays high after a return-phase or guard timeout or a
stray rise, a clear restarts that timeout as given in `Handshakes and
timeouts`_, and the timeout fault is set again one timeout later unless the
acknowledge drops first. A fault set again in this
way cancels the re-issue, and the next clear arms it again. A stuck
acknowledge therefore never leaves a rail or core without a fault for longer
than one timeout.

Slew wait and voltage in force
------------------------------

After the acknowledge of a regulator request with code ``N``, the channel
models the regulator output. The model starts at ``vfloor`` if ``N`` is above
``vfloor`` and at ``vhigh`` otherwise (both as they stand at the acknowledge),
so after a timeout or reset the wait always covers the worst case. The
remaining distance ``|N - start| x 200 x 256`` (rail codes in UQ16.8) is
reduced by ``max(cfg.slew_step, 1)`` every cycle. When it reaches zero, the
channel counts ``cfg.settle`` cycles, then the wait ends.

For a distance of ``d`` regulator codes and a slew step ``s``, the narrowed
bounds are seen ``ceil(d x 51200 / s) + settle + 5`` cycles after the
acknowledge cycle. The distance is loaded 3 cycles after the acknowledge
cycle, so ``opstate.vforce`` first moves in the 5th, and after a wait that
sets ``known`` it leaves ``vhigh x 200`` one cycle after the bounds narrow. A
regulator that slews at least ``s / 256`` rail codes per cycle from the moment
it takes the command is therefore at ``N`` when the wait ends.

``opstate.vforce`` is the modelled output in rail codes, registered once.
While ``known`` is set, it is ``N x 200`` with the remaining distance divided
by 256 (rounded down) subtracted for an increase or added for a decrease,
which gives ``N x 200`` once the slew has ended. While ``known`` is clear it
is ``vhigh x 200``. Because ``vhigh`` resets to the top code, it reads 51,000
(255 x 200) from the first cycle after reset until the slew wait of the first
clean handshake ends, across the first request and its acknowledge. The
register is loaded with that value in every reset cycle as well. The
op-point table is not used for it, because its ``op_vmin`` entries reset to
0 and may not be written yet. These values err high, so the power estimate
errs high while the regulator state is uncertain.

The product ``N x 200`` of the model's target is registered when the slew
wait loads its distance, and the tripled distance is registered one state
earlier, so neither the load nor ``opstate.vforce`` chains more than one
carry-propagate add. The wait and its latency are unchanged.

Reset and initialization
------------------------

After reset no request is issued, every ``vfloor`` is code 0, every
``vhigh`` is code 255, every ``ceiling`` and ``level`` is 15, ``known`` is
clear, the fault bits are clear and every channel is in its restart guard, as
given in `Handshakes and timeouts`_. The sequencer waits until ``cfg.loop_en`` is first seen high. That
cycle starts the initialization, which cannot be stopped by clearing
``cfg.loop_en`` again. Each rail then runs on its own:

#. The rail requests ``op_vmin[15]``. Its slew wait starts from ``vfloor =
   0``, so it covers the full range. A core that may be running above its
   caps is sent level 0 in this step, as given below.
#. When the wait has ended and ``vfloor`` is at least ``op_vmin[15]``, every
   core of the rail that was not sent level 0 is sent its initial level
   (defined below). These requests do not use the ramp limiter.
#. When every core has completed or timed out its request, or has a clock
   fault, the rail starts normal sequencing. The first sequence lowers the
   rail, and raises a core whose effective target is above its present
   level through the ramp limiter.

The initial level of core ``c`` is ``cfg.init_level`` lowered to every cap of
the core::

   init[c] = min(init_level, cap[c], fast_cap[c])

   cap[c]  = min(sw_ceiling[c], thermal_cap[c], droop_cap[c], idle_cap[c])

``cap[c]`` is taken through the effective-target pipeline, as it stood three
cycles earlier, like ``committed``. ``fast_cap[c]`` is the droop and thermal
cap of the present cycle, as in `Frequency increases`_. The critical shutdown
reaches the sequencer as a thermal cap of 0, so a core with a critical
sample is set to level 0. The software floor is not applied to the initial
level, because caps win over floors and the floor takes effect through
``committed`` in the first sequence.

A cap can also fall while the rail is in its clock step. ``init[c]`` is
computed again in every cycle of that step, and a core whose request has
been issued and whose ``init[c]`` is below its ``last_req`` is sent
``init[c]`` in the first cycle in which its clock channel is ready. A cap
that falls during the clock step therefore lowers the core after one clock
handshake at most, as in normal operation. A cap that rises does not raise
the core before the first sequence.

During the voltage step the cores' present levels are unknown, and the
regulator may be anywhere at or above the lowest code it was sent. A core
could therefore be running above a cap, and the step can last as long as a
full-range slew (about 40,000 cycles) or, with a regulator fault, until
software clears it. A core is sent level 0 in the first cycle of the voltage
step in which its clock channel is ready and::

   min(cap[c], fast_cap[c]) < last_req[c]

``last_req`` is 15 after reset, so this holds for every core with a cap
below 15, and after the request it is 0, so the core is sent level 0 once.
The effective-target pipeline resets to 0, so ``cap[c]`` reads 0 in the
first three cycles after reset. If ``cfg.loop_en`` is first seen high in one
of those cycles, every core is sent level 0 in the voltage step and rises in
the first sequence through the ramp limiter. This is safe, and it can be
avoided by enabling the loop later.
Level 0 is safe at any voltage the rail can be at, because every code the
sequencer sends is at least ``op_vmin[0]``. The cap itself is not sent,
because the core may be running below it on a rail that is below ``op_vmin``
of the cap. The
request is issued while the rail or the core has a fault, as decreases are
in normal operation, and a cap that falls later in the voltage step lowers
its core in the same way. A core without a cap below 15 is left as it is
until the clock step.

A core that was sent level 0 counts as done in the clock step and is not
sent its initial level. It stays at level 0 until the first sequence of its
rail raises it through the ramp limiter. The clock step therefore raises no
capped core, and every increase of such a core is charged and spaced by the
limiter.

A timeout during initialization sets the fault as usual. A regulator fault
holds the rail in its voltage step until the fault is cleared and the
re-issued request completes. A core whose clock request times out counts as
done in step 3, and its request is re-issued after the clear as given in
`Faults`_. ``opstate.init_done`` is high once every rail has started normal
sequencing.

Each rail starts normal sequencing on its own, so the first sequences of a
rail that finishes early can move its cores before ``opstate.init_done``
rises. In the cycle in which a rail starts normal sequencing, each of its
cores whose requests of the initialization completed with clean handshakes
is at level 0 if it was sent level 0 in the voltage step, and otherwise at
the initial level of its last request in the clock step. With every cap at
15, that is ``cfg.init_level``. A core whose request timed out is at an unknown level at
or below its ceiling.

A reset of the block alone keeps each core's droop cap, as the droop chapter
gives. Cores that a drooping rail has escalated therefore have a droop cap
below 15 when the initialization starts, so they are sent level 0 in the
voltage step and rise afterwards only as the ramp limiter grants. The
initialization steps no such cores up together. Cores of the rail whose droop
cap is 15 get their initial level in the clock step as after a power-on
reset.

Because the regulators and clock generators keep their state through a reset
of the block, a reset in mid-sequence is safe. A request that the reset cut
short and the device finishes later lands in the restart guard, so the
initialization does not take it for its own handshake. The regulator may be anywhere
at or above the lowest code it was sent, and the initialization raises it to
the top voltage before any clock is set above level 0. Every level is safe at
the top voltage, so the caps do not change the safety of the clock step.

Interface outputs
-----------------

=======================  ======  ==============================================
Signal                   Scope   Value
=======================  ======  ==============================================
``opstate.level``        core    last acknowledged level (15 after reset)
``opstate.ceiling``      core    ``ceiling``
``opstate.committed``    core    effective target
``opstate.core_fault``   core    clock timeout or stray fault
``opstate.setpoint``     rail    ``setpoint`` (0 after reset)
``opstate.vfloor``       rail    ``vfloor``
``opstate.vforce``       rail    modelled regulator output in rail codes
``opstate.rail_fault``   rail    regulator timeout or stray fault
``opstate.init_done``    block   every rail in normal sequencing
=======================  ======  ==============================================

Verification
------------

The unit tests in ``dv/unit/seq`` run the sequencer against regulator and
clock-generator models with slew, latency and fault modes. A voltage-safety
checker compares, in every cycle, each rail's modelled output voltage with
the table voltage of the level at which each of its cores really runs.

=====================  ==========================================================
Test                   Stimulus and check
=====================  ==========================================================
``init``               enable from reset, rails to the top voltage with a full
                       slew, then clocks to ``init_level``, then the rails lowered
``raise_lower``        targets raised and lowered, phase order and final state
``cap_in_slew``        thermal cap lowered during a voltage-up slew wait, no clock
                       request above the cap
``vreg_no_ack``        regulator never acknowledges, timeout, only decreases,
                       clear and re-issue
``clk_late_ack``       clock acknowledge after its timeout while a cap decrease is
                       pending, rail held up until clear and clean handshake
``reset_mid``          reset during a sequence with devices keeping their state
``stray_ack``          unprompted acknowledges on both channels, faults and
                       re-issue after clear
``random``             random targets, caps, droop holds and device latencies
``init_wait``          clock generators answer after random delays of up to 90
                       cycles; when ``init_done`` rises every init request is
                       complete and every core is at ``init_level``, on the
                       device and in ``opstate.level``
``vforce_down``        every core lowered from level 12 to 2; rail 0's
                       ``opstate.vforce`` never drops below the falling rail
                       voltage and stays between the two codes
``clk_ack_hold``       a clock acknowledge held 140 cycles after its request
                       drops; timeout fault set, no stray fault, level kept,
                       then the fault is cleared
``idle_latency``       core 1 raised on a quiet rail at 40 offsets; the latency
                       is the same at every offset and at most 32 cycles
``cap_at_grant``       a droop cap, then a thermal cap, lowered two cycles
                       before, one cycle before and in the cycle of a ramp
                       grant; the clock request is at or below the new cap
``hold_raise``         a droop hold keeps rail 0's decrease waiting; a core
                       raised to a level the rail already serves gets its
                       clock request within the quiet-rail latency plus one
                       phase wait, the decrease is issued only after the hold
``init_caps``          first enable with a thermal cap, a droop cap, an idle cap
                       and a software ceiling on four cores of each rail, a
                       thermal cap lowered on a fifth core after its initial
                       request and a droop cap on a sixth during the slew
                       wait; every core with a cap below 15 is sent level 0
                       in the voltage step, every other initial request and
                       decrease is at the initial level computed from the
                       caps, and every core is at its level when its rail
                       starts normal sequencing
``init_faults``        rail 0's regulator and a core of rail 1 never acknowledge
                       their initial requests; no clock of rail 0 is set and
                       ``init_done`` stays low until the faults are cleared,
                       then both re-issue; a decrease that times out while a
                       sequence of rail 0 waits in ``FREQ_DOWN`` leaves the
                       core's ceiling in place, the other cores are raised
                       and lowered, and the rail comes down only to the
                       voltage of that ceiling until the fault is cleared
``init_volt_caps``     rail 0's regulator never acknowledges its initial request;
                       three cores of each rail with caps below 15 at the enable
                       are sent level 0 in the voltage step, a thermal trip and
                       a software ceiling during the fault send level 0 within
                       a few cycles, no uncapped core of rail 0 moves, and after
                       the clear the lowered cores rise through the ramp limiter
``replace_queued``     every core raised from 2, then targets of 15 and of a
                       third level sent 8 cycles apart in rail 0's slew wait;
                       no request asks for level 15 or for more than the third
                       level and the running plan, and every core ends at the
                       third level (9 above a running plan of 6, then 4 below
                       one of 12)
``ack_at_reset``       core 0's clock acknowledge, then rail 0's regulator
                       acknowledge, high from reset with the loop enabled; the
                       timeout fault is set exactly one timeout after reset, no
                       stray fault, the other rails and cores initialize and
                       the channel works after the acknowledge drops and the
                       fault is cleared; an acknowledge that drops halfway
                       through the timeout sets no fault and only delays the
                       channel's first request
``ack_clear_high``     core 0's clock acknowledge, then rail 0's regulator
                       acknowledge, high from reset and cleared twice while
                       still high, then a clock acknowledge held 400 cycles
                       after a request in normal operation and cleared while
                       high; the timeout fault is seen again exactly one
                       timeout after each clear, no request is issued while
                       the acknowledge is high, and the channel works after
                       it drops and the fault is cleared
``floor_latency``      one write takes core 0's software floor from 0 to 10 and
                       its ceiling from 15 to 5; ``opstate.committed`` changes
                       exactly three cycles later, straight to 5, and a new
                       target is seen exactly four cycles after
                       ``target.valid``
``vforce_reset``       ``opstate.vforce`` equals 255 x 200 in every cycle from
                       the first after reset up to the first regulator
                       request
``freq_down_race``     core 2 of rail 0 lowered at 30 offsets against the start
                       of a sequence that raises core 1, so that a decrease is
                       issued in the cycle in which ``FREQ_DOWN`` could end
``guard_drop``         rail 0's regulator acknowledge and capped core 0's clock
                       acknowledge high from reset and dropped halfway through
                       the timeout, the regulator's raised again for 5 cycles;
                       no fault, and each first request comes exactly
                       ``T + 1`` cycles after the last drop, then the
                       initialization completes
``guard_stuck``        rail 0's regulator and core 0's clock acknowledges rise
                       in the guard and stay high; the timeout fault is seen
                       exactly ``T`` cycles after each rise, with no stray
                       fault and no request, rail 0 stays in its voltage step
                       while the other rails initialize, and both channels work
                       after the acknowledges drop and the faults are cleared
``guard_late_finish``  a reset of the block alone cuts rail 0's decrease, then
                       a capped core's decrease, and the device finishes each
                       late, taking the old code; the first request after reset
                       comes exactly ``T + 1`` cycles after the late
                       acknowledge drops, no fault is set, and the devices end
                       at the codes the sequencer publishes
``vhigh_reset``        rail 0's regulator never acknowledges its first request;
                       its ``opstate.vforce`` is 51,000 in every cycle from reset
                       through the timeout, and so is every other rail's up to
                       10 cycles after its first acknowledge
=====================  ==========================================================

Every test also checks in every cycle that no rail leaves ``FREQ_DOWN`` while
a clock request of the rail is high.

Each test runs at both builds and passes. At the top level,
``top_seq_hold_raise_*`` raises a core's software limits during a droop hold
on its rail and checks that the clock request comes while the hold lasts and
that the decrease follows its end.

Formal proofs
~~~~~~~~~~~~~

The harness ``dv/formal/msk_seq_formal.sv`` drives the sequencer with free
inputs and models the regulators and clock generators without a reset of
their own. A device may take the presented code in any cycle in which the
request is high and has always taken it when it acknowledges during the
request. Its acknowledge is otherwise free, so it may acknowledge late,
never or unprompted. A request that is high in a reset cycle without an
acknowledge is cut short, and the device may still finish it: in any later
cycle with its acknowledge high it may take the cut code, and it must have
done so by the last cycle of one timeout counted from that reset cycle (or
in the next cycle for a timeout of 1), whatever the block requests
meanwhile. A regulator moves toward its last taken code by at
least ``max(slew_step, 1)`` and at most the remaining distance every cycle.
The devices start in any state in which every rail is at or above the table
voltage of each of its cores and is heading to such a code. The reset input
is low in the first cycle and free afterwards, and so are the targets, the
software floors and ceilings, the thermal, droop and idle caps, the droop
holds, the ramp grants and the fault clears. The configuration is constant,
the table is non-decreasing and every clock code equals its level.

The harness has 4 cores on 2 rails (two cores per rail) unless a task sets
``NUM_CORES`` and ``NUM_RAILS``. Its default configuration is bounded so that
a full-range slew stays within the cover depth and the timeout counters stay
small: ``op_vmin[15]`` is at most 2, ``slew_step`` is at least 0xC00,
``settle`` is at most 1 and both timeouts are at most 3. The handshake and
cover proofs and the safety task ``small_build`` use these bounds. The safety
tasks ``two_rails`` and ``one_rail`` lift them, so every table code, slew
step, settle time and timeout is covered there.

``seq_safety`` asserts in every cycle that each rail's modelled voltage is
at least ``op_vmin`` of the level at which each of its cores runs. To close
the induction, the harness adds helper assertions under ``SEQ_HELPERS``.
They are proved together with the rule from the cycle after the first
reset. They state that every handshake state is legal and matches its
request output, that ``vfloor`` is at most ``setpoint`` and at most the code
the regulator last took, that the modelled voltage is at or above ``vfloor``, that during a
slew wait the voltage plus the remaining wait covers the target of an
increase, and that no clock generator runs above its core's ``ceiling``.
In the voltage step of the initialization they assert that a clock channel
has requested only level 0, and from the clock step on they assert the
invariant ``op_vmin[ceiling] <= vfloor``. While a cut request is pending,
they assert that its channel is in the restart guard with a count below the
cut's age and has no fault, that its rail has not left the voltage step (the
clock step for a clock cut), and that the cut code covers every level its
rail's cores run at or may finish at. The helpers read the channels and
rail engines by hierarchical name, so they must follow a rename there. The
voltage-target pipeline and the phase hold have no helpers, and the
induction depth spans them (depth 8 with eight cores per rail).

``seq_handshake`` asserts that no request is high for more than its timeout
and that a request dropped without an acknowledge leaves the timeout fault
set, the rail floor at or below its code and the core ceiling at or above
its level. ``seq_cover`` shows that the initialization, a ramp request for a
frequency increase, a voltage decrease, an increase cut by a cap of its own
grant cycle and a held decrease left for an increase are reached under the
same assumptions. The bound checker ``msk_opp_sequencer_chk`` carries the same
rules as concurrent assertions in simulation, with the safety rule in its
internal form (``op_vmin[ceiling] <= vfloor``). It also asserts that every
clock request of the initialization is at or below ``cfg.init_level`` and the
droop and thermal caps of its own cycle, and that a request issued before the
rail's ``vfloor`` reaches ``op_vmin[15]`` is for level 0.

``make formal`` runs every task of every file. To run one task, use the
following command from ``dv/formal``, with a wall-clock limit of your own::

   TMPDIR=/tmp timeout 45m sby -f seq_safety.sby small_build

The results in the table were measured on the RTL before the restart guard,
with level 0 in the voltage step of the initialization and the channels
leaving reset in their return phase, by running ``sby -f`` on one task at a time, with six runs at once
and a wall-clock limit of 50 minutes for the safety tasks and 40 minutes for
the others. The times are wall-clock on a shared 8-core machine whose load
stood between 27 and 42 during the first runs. The ``small_build`` handshake
task and the cover task gave no verdict within 40 minutes in those runs, and
the times given for them come from a second run with a limit of 47 minutes,
during which the load fell from about 30 to about 10.

The restart guard, the shared handshake module and the harness's cut
requests were then run with ``make formal-seq_handshake``,
``make formal-seq_safety`` and ``make formal-seq_cover`` side by side, so
every task of a file ran at once, with a limit of 65 minutes, on the same
machine with a load of about 80. A bounded check of the safety assertions
and helpers on ``two_rails`` with the small bounds passed up to step 7
first. The ``two_rails`` handshake task passed (``abc pdr``, 49 min 34 s),
and the safety tasks ``small_build`` (53 min 19 s) and ``one_rail``
(56 min 9 s) passed by unbounded induction, and so did the handshake task
``small_build`` (59 min 48 s). The safety task ``two_rails`` and the cover
task had no verdict after 63 minutes, when one of the five covers had been
reached at step 40 or earlier.

=================  ===========  ======  =================  ===============  ======================  ===========  ======
File               Task         Mode    Depth              Engine           Result                  Run time     Limit
=================  ===========  ======  =================  ===============  ======================  ===========  ======
``seq_safety``     two_rails    prove   unbounded, k = 6   smtbmc bitwuzla  pass                    44 min 9 s   50 min
``seq_safety``     one_rail     prove   unbounded, k = 6   smtbmc bitwuzla  pass                    37 min 57 s  50 min
``seq_safety``     small_build  prove   unbounded, k = 8   smtbmc bitwuzla  pass                    37 min 22 s  50 min
``seq_handshake``  two_rails    prove   unbounded          abc pdr          pass                    32 min 12 s  40 min
``seq_handshake``  small_build  prove   unbounded          abc pdr          pass                    8 min 35 s   47 min
``seq_cover``      none         cover   120                smtbmc yices     all 5 reached, at       6 min 13 s   47 min
                                                                            steps 11, 27, 27,
                                                                            43, 44
=================  ===========  ======  =================  ===============  ======================  ===========  ======

The covers are listed in the order given above, so the increase cut by a cap
of its own grant cycle was reached at step 27, the held decrease left for an
increase at step 43 and the voltage decrease at step 44.

The ``one_rail`` task has 2 cores on 1 rail and ``small_build`` has the small
build's 16 cores on 2 rails.

The unbounded safety tasks replace the bounded ones of earlier versions
(depth 40 on two rails and 50 on one rail). With the yices solver, the
induction step of ``two_rails`` had not finished after 33 minutes and was
stopped, which is why the safety proof uses bitwuzla. A copy of the rail
engine whose voltage-down target ignored ``ceiling`` failed the one-rail
induction within seconds, so the proof does notice a lost floor.

The bounded configuration of the small-build tasks (timeouts at most 3,
``op_vmin[15]`` at most 2, ``slew_step`` at least 0xC00, ``settle`` at most
1) is taken to stand for longer values for the following reasons, which make
an argument and not a proof. The safety tasks ``two_rails`` and
``one_rail`` leave every value free and are unbounded proofs. Each rail's
engine and each core's channels are separate instances, and the only inputs
they share are the configuration and reset, so a longer value changes what
one instance does, which those tasks cover, and not how the instances act
together. A timer acts on control only through the compare that marks its
expiry, so a longer timeout or settle time adds cycles between the same
decisions. What the small-build tasks add to the two-rail ones is the rail's
eight-core max trees, whose result does not depend on the values in the
table.

Runs with every value free did not finish. The ``small_build`` safety task
gave no verdict in 45 minutes, and in earlier runs its induction step had not
finished after 50 minutes with bitwuzla or 26 minutes with boolector. A
two-rail handshake task with every value free (``abc pdr``) was still running
after 25 minutes when it was last checked.
