Idle states
===========

The idle-state unit (``msk_idle_states``) gates the clock and the power of
each core on the core's request and brings the core back on a wake event. It
drives the clock enable, the isolation, the retention save and restore
requests and the power switch of every core, asks the ramp limiter for a
grant before every wake, and caps the core's level through ``msk_cap_if`` so
that a woken core starts at the wake level. It contains one state machine per
core (``msk_idle_core``) and runs whether or not the control loop is enabled.

All timing below counts clock cycles. "In cycle t" means the value is present
during cycle t and is sampled by the edge that ends it. A port output listed
for a state is a flop that holds its value in every cycle of that state, so it
changes at the edge that enters the state.

Ports
-----

===================  ====  ===========================  ==============================================
Port                 Dir   Width or modport             Description
===================  ====  ===========================  ==============================================
``clk``              in    1                            clock
``rst_n``            in    1                            synchronous reset, active low
``warm_rst``         in    1                            reset of the block alone, read while ``rst_n`` is low
``idle_req``         in    NUM_CORES                    core asks to idle (level)
``wake_event``       in    NUM_CORES                    wake request (a one-cycle pulse is enough)
``ret_save_ack``     in    NUM_CORES                    retention save acknowledge
``ret_restore_ack``  in    NUM_CORES                    retention restore acknowledge
``pwr_good``         in    NUM_CORES                    power-good acknowledge of the core's domain
``core_clk_en``      out   NUM_CORES                    core clock enable
``core_iso``         out   NUM_CORES                    isolation enable
``ret_save``         out   NUM_CORES                    retention save request
``ret_restore``      out   NUM_CORES                    retention restore request
``pwr_sw_on``        out   NUM_CORES                    power switch on
``cfg``              in    ``msk_cfg_if.idle``          ``idle_timeout``, ``wake_level``, ``idle_fault_clr``
``opstate``          in    ``msk_opstate_if.consumer``  ``ceiling``, ``core_fault``, ``clk_fresh``, ``init_done``
``temp``             in    ``msk_temp_if.consumer``     ``critical``
``est``              in    ``msk_est_if.consumer``      ``window_close``, ``window_done``
``idle``             out   ``msk_idle_if.idle``         ``state``, ``powered``, ``waking``
``cap``              out   ``msk_cap_if.source``        idle cap per core
``ramp``             out   ``msk_ramp_if.requester``    wake requests to the ramp limiter
``status``           out   ``msk_status_if.idle``       ``idle_fault`` per core
===================  ====  ===========================  ==============================================

``cfg.loop_en`` and the other members of the consumer interfaces are not
read.

States and sequences
--------------------

Each core is in one of the states below. The columns give the port outputs
in every cycle of the state and the value of ``idle.state``. The unit leaves
a state by the first row of the transition table below that applies.

=====================  ==========  ======  ===  ====  =======  ======  =====  ==================
State                  clk_en      iso     sw   save  restore  ramp    timed  ``idle.state``
=====================  ==========  ======  ===  ====  =======  ======  =====  ==================
``ACTIVE``             1           0       1    0     0        0       no     ``IDLE_ACTIVE``
``CLOCK_GATED``        0           0       1    0     0        0       no     ``IDLE_CLOCK_GATED``
``ISO_ON``             0           1       1    0     0        0       yes    ``IDLE_TRANSITION``
``SAVE``               0           1       1    1     0        0       yes    ``IDLE_TRANSITION``
``SAVE_RELEASE``       0           1       1    0     0        0       yes    ``IDLE_TRANSITION``
``SWITCH_OFF``         0           1       0    0     0        0       yes    ``IDLE_TRANSITION``
``POWER_GATED``        0           1       0    0     0        0       no     ``IDLE_POWER_GATED``
``RAMP_POWER``         0           1       0    0     0        1       no     ``IDLE_TRANSITION``
``SWITCH_ON``          0           1       1    0     0        0       yes    ``IDLE_TRANSITION``
``RESTORE``            0           1       1    0     1        0       yes    ``IDLE_TRANSITION``
``RESTORE_RELEASE``    0           1       1    0     0        0       yes    ``IDLE_TRANSITION``
``RAMP_CLOCK``         0           0       1    0     0        1       no     ``IDLE_TRANSITION``
``CLOCK_WAIT``         0           0       1    0     0        0       yes    ``IDLE_TRANSITION``
``FAULT_ENTRY``        0           1       1    0     0        0       no     ``IDLE_TRANSITION``
``FAULT_WAKE``         0           1       1    0     0        0       no     ``IDLE_TRANSITION``
=====================  ==========  ======  ===  ====  =======  ======  =====  ==================

The columns are ``core_clk_en``, ``core_iso``, ``pwr_sw_on``, ``ret_save``,
``ret_restore`` and ``ramp.req``. States marked in the timed column are
waits with a timeout (see `Timeouts`_). The transitions, checked in the order
given for each state, are:

=====================  ===================================================  =====================
State                  Condition in the cycle                               Next state
=====================  ===================================================  =====================
``ACTIVE``             ``idle_req`` and the request is armed                ``CLOCK_GATED``
``CLOCK_GATED``        wake                                                 ``RAMP_CLOCK``
``CLOCK_GATED``        ``idle_req`` high for the 256th cycle in a row       ``ISO_ON``
``ISO_ON``             wake                                                 ``RAMP_CLOCK``
``ISO_ON``             ``ret_save_ack`` low                                 ``SAVE``
``SAVE``               ``ret_save_ack`` high                                ``SAVE_RELEASE``
``SAVE_RELEASE``       ``ret_save_ack`` low and wake                        ``RAMP_CLOCK``
``SAVE_RELEASE``       ``ret_save_ack`` low                                 ``SWITCH_OFF``
``SWITCH_OFF``         ``pwr_good`` low                                     ``POWER_GATED``
``POWER_GATED``        wake and no fault                                    ``RAMP_POWER``
``RAMP_POWER``         ``ramp.grant``                                       ``SWITCH_ON``
``SWITCH_ON``          ``pwr_good`` high and ``ret_restore_ack`` low        ``RESTORE``
``RESTORE``            ``ret_restore_ack`` high                             ``RESTORE_RELEASE``
``RESTORE_RELEASE``    ``ret_restore_ack`` low                              ``CLOCK_WAIT``
``RAMP_CLOCK``         ``ramp.grant``                                       ``CLOCK_WAIT``
``CLOCK_WAIT``         ``opstate.ceiling`` at or below the charged level    ``ACTIVE``
``CLOCK_WAIT``         ``opstate.clk_fresh[c]``                             ``RAMP_CLOCK``
``FAULT_ENTRY``        ``cfg.idle_fault_clr``                               ``CLOCK_GATED``
``FAULT_WAKE``         ``cfg.idle_fault_clr``                               ``SWITCH_ON``
=====================  ===================================================  =====================

Entry therefore runs, one step per edge at the earliest: clock off, then
isolation on, then ``ret_save`` high until ``ret_save_ack``, then ``ret_save``
low until the acknowledge falls, then the switch off until ``pwr_good`` falls.
A wake from power gating runs the ramp request until its grant, then the
switch on until ``pwr_good`` is high, then ``ret_restore`` high until
``ret_restore_ack``, then ``ret_restore`` low until the acknowledge falls, then
isolation off, then the clock on once the ceiling allows it. A wake from clock
gating runs only the ramp request and the clock step. Isolation always drops
at least one cycle before the clock is enabled. Each wait that follows a step
of the unit is timed, and its timeout leads to a fault state (see
`Timeouts`_).

Both retention channels are four-phase. A request is raised only in the cycle
after its acknowledge was seen low, which also covers an acknowledge that is
still high after reset. It is held until the acknowledge is seen high, and the
next step waits until the acknowledge has fallen. An acknowledge that arrives
outside its own wait is ignored.

Idle requests
~~~~~~~~~~~~~

``idle_req`` is a level. An active core is clock-gated at the edge that ends
the first cycle in which ``idle_req`` is high and the request is armed. The
request is disarmed whenever the core becomes active (after reset and after
every wake), and it is armed again by a cycle in which the core is active and
``idle_req`` is low. A core that still holds ``idle_req`` when it wakes
therefore runs until it drops the request and raises it again.

A clock-gated core moves on to power gating when ``idle_req`` has been high
in 256 consecutive cycles of ``CLOCK_GATED``. A cycle with ``idle_req`` low
restarts the count and leaves the core clock-gated. ``idle_req`` low never
wakes a core. Only ``wake_event`` does.

Wake events
~~~~~~~~~~~

A wake event is taken in every state other than ``ACTIVE`` and the wake
states (``RAMP_POWER`` to ``CLOCK_WAIT`` and ``FAULT_WAKE``), and it is
remembered until the wake starts. A wake that a ``CLOCK_WAIT`` timeout or the
unused state code interrupts is remembered in the same way (see
`Timeouts`_). In the cycle in which an armed idle request
gates the clock, a wake event of the same cycle is remembered too, so the core
gates and wakes again at once. In the tables, "wake" means a wake event in this
cycle or a remembered one, while ``temp.critical`` is low. A wake event in
``ACTIVE`` or during a wake is dropped.

The outcome of a wake event during entry depends on how far the entry got:

- in ``CLOCK_GATED`` and ``ISO_ON`` the entry stops at once, isolation drops
  and the core runs the wake from clock gating;
- in ``SAVE`` and ``SAVE_RELEASE`` the save handshake is completed first,
  then isolation drops and the core runs the wake from clock gating, and the
  switch stays on;
- in ``SWITCH_OFF`` the entry completes to ``POWER_GATED``, and the wake from
  power gating starts from there, because the domain may already be
  discharging and closing the switch again needs a ramp grant.

An idle request during a wake is not taken. The wake completes, and the
request is taken once it has been re-armed in ``ACTIVE``.

Ramp requests and the clock enable
----------------------------------

Every wake, from clock gating or from power gating, raises ``ramp.req[c]``
with ``full[c] = 1`` and ``from_level[c] = to_level[c]`` equal to the
charged level, and holds all of them until ``ramp.grant[c]``. The request
drops at the edge that ends the grant cycle. The charged level is taken in
the cycle in which the wake starts:

=================================================================  ========================
Condition in that cycle                                            Charged level
=================================================================  ========================
``opstate.core_fault[c]`` or ``opstate.clk_fresh[c]`` high, or     ``opstate.ceiling[c]``
``opstate.init_done`` low
otherwise                                                          ``cfg.wake_level``
=================================================================  ========================

The clock is enabled in ``CLOCK_WAIT`` at the edge that ends the first cycle
in which ``opstate.ceiling[c]`` is at or below the charged level. Because the
ceiling includes any level in flight, the core never runs above the level it
was charged at. In normal operation the idle cap has held the core at the
wake level since it was gated, so the sequencer has already lowered it and
the clock is enabled in the first cycle of ``CLOCK_WAIT``. A faulted clock
channel cannot be lowered, so its wake is charged at its ceiling and its clock
is enabled at once. Before the sequencer has initialized (``init_done`` low)
it has set no clock, so every wake is charged at the ceiling (level 15 after
reset) and the wake level is not enforced. This lets the unit work with the
control loop disabled.

``opstate.clk_fresh[c]`` is high from reset until the core's clock channel
first raises a request. While it is high the clock generator still holds the
level it had before the reset, which the sequencer's ceiling of 15 covers, and
the sequencer will not lower it before you enable the loop. A wake of such a
core is charged at the ceiling and its clock is enabled in the first cycle of
``CLOCK_WAIT``, whether or not the loop has been enabled. A core that reaches
``CLOCK_WAIT`` with a fresh channel and a charged level below the ceiling has
had its wake cut by a reset of the block alone after its grant (see
`Reset`_). Its grant was given by the ramp limiter before that reset and its
charge is below the level the generator may hold, so the core returns to
``RAMP_CLOCK`` at the next edge and asks for a new grant, charged at the
ceiling. The clock is then enabled in the first cycle of ``CLOCK_WAIT`` after
that grant.

A clock channel that faults after a wake was charged at the wake level,
while the ceiling is still above it, holds the core in ``CLOCK_WAIT`` until
the fault is cleared and a clean handshake lowers the ceiling, or until the
wait times out. The wake after the clear of that timeout is charged at the
ceiling while the channel's fault is still set.

Level changes during an idle request
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An idle request is taken while the sequencer changes the core's level, that
is while ``opstate.level`` differs from ``opstate.ceiling`` or a ramp or clock
request of the sequencer is pending. The clock gate is placed after the clock
generator, so gating the core does not touch the generator's handshake, which
completes or times out as usual. Safety rests on the clock-enable rule above:
the clock comes back only once the ceiling, which covers every level
requested and not yet cleanly acknowledged, is at or below the charged level.

Caps
----

The idle cap ``cap.cap[c]`` is registered from the state and follows it by
one cycle:

========================================================  ========================================
State                                                     Cap
========================================================  ========================================
``POWER_GATED``                                           0
``ACTIVE``, wake hold clear                               15
``ACTIVE``, wake hold set                                 ``cfg.wake_level``
``CLOCK_GATED``, ``ISO_ON`` to ``SWITCH_OFF``             ``cfg.wake_level``
``FAULT_ENTRY``                                           ``cfg.wake_level``
``RAMP_POWER`` to ``CLOCK_WAIT``, ``FAULT_WAKE``          ``min(cfg.wake_level, charged level)``
========================================================  ========================================

The wake hold is set in every cycle in which the core is not active. It is
cleared by an ``est.window_done`` only when the core has been active in every
cycle from the first cycle of the window that has just been estimated up to
and including the ``window_done`` cycle (``est.window_close`` marks the
closing cycle of a window). A core woken in the middle of a window therefore
keeps the wake level for the rest of that window, the whole next window and
the estimate latency. This also holds for a core that was gated and woken
between a window close and its ``window_done``, even though it was active in
all of the window being estimated, because that estimate does not show the
core at full activity after its wake. A core that is active when a power-on
reset ends starts with the hold clear.

Because the cap is 0 while a core is power-gated and the wake level while it
is clock-gated, the sequencer lowers the clock of a gated core. Its
clock-generator handshakes therefore go on while the core is gated, and the
clock generator must answer them whatever the state of the core's power.

Interface outputs
-----------------

All outputs to other units are flops and follow the state by one cycle.

=====================  =============================================================
Signal                 Value
=====================  =============================================================
``idle.state[c]``      as in the state table
``idle.powered[c]``    ``pwr_sw_on[c]`` and ``pwr_good[c]`` both high in the cycle before
``idle.waking[c]``     a wake state (``RAMP_POWER`` to ``CLOCK_WAIT``, ``FAULT_WAKE``),
                       or ``ACTIVE`` with the wake hold set
``cap.cap[c]``         as in `Caps`_
``status.idle_fault``  held fault (see `Timeouts`_), from the edge of the timeout
=====================  =============================================================

Timeouts
--------

Every wait that follows a step of the unit is timed. It lasts at most
``max(cfg.idle_timeout, 1)`` cycles. If the condition that ends the wait has
not been seen in the last of those cycles, the timeout takes effect at the
edge that ends it: the request output drops, ``status.idle_fault[c]`` is set
and the core goes to the state below, which is the safe side of the step. The
fault is held until ``cfg.idle_fault_clr[c]`` is high (a write of 1 to its
``IDLE_FAULT`` bit). The timeout counter restarts in the first cycle of every
state and in every reset cycle.

=====================  ===========================  =======================  =============================================
Wait                   Step that starts it          Next state               Safe side
=====================  ===========================  =======================  =============================================
``ISO_ON``             isolation on                 ``FAULT_ENTRY``          powered, isolated, clock off, nothing saved
``SAVE``               ``ret_save`` raised          ``FAULT_ENTRY``          as above, ``ret_save`` dropped
``SAVE_RELEASE``       ``ret_save`` dropped         ``FAULT_ENTRY``          as above
``SWITCH_OFF``         switch opened                ``POWER_GATED``          switch off, isolated, clock off, state saved
``SWITCH_ON``          switch closed                ``FAULT_WAKE``           switch on, isolated, clock off
``RESTORE``            ``ret_restore`` raised       ``FAULT_WAKE``           as above, ``ret_restore`` dropped
``RESTORE_RELEASE``    ``ret_restore`` dropped      ``FAULT_WAKE``           as above
``CLOCK_WAIT``         wake granted and charged     ``FAULT_ENTRY``          powered, isolated, clock off, wake remembered
=====================  ===========================  =======================  =============================================

The switch is never closed again after a ``SWITCH_OFF`` timeout, because the
domain may be partly discharged and only a granted wake may close it. The
other waits leave the switch as it is, so a core whose save failed is never
switched off.

``CLOCK_WAIT`` waits for the sequencer to lower the core's clock to the
charged level. The sequencer only runs once the loop has been enabled, but a
core waits in ``CLOCK_WAIT`` only with a clock channel that has raised a
request since reset (see `Ramp requests and the clock enable`_), so the
timeout never runs out while the unit waits for you to enable the loop. A
timeout there means that the clock generator or the sequencer did not let the
wake finish. The core is isolated at that edge with its clock still off, and
its wake is remembered, so after the clear it returns to ``CLOCK_GATED`` and
runs a new wake from clock gating with a new grant and a new charged level.

The states that are not timed wait for something the unit has not asked for:
an idle request (``ACTIVE``, ``CLOCK_GATED`` and its 256-cycle count, which is
fixed), a wake event (``CLOCK_GATED``, ``POWER_GATED``) or a clear
(``FAULT_ENTRY``, ``FAULT_WAKE``). The wait for the ramp grant
(``RAMP_POWER``, ``RAMP_CLOCK``) is not timed either, because the ramp
limiter grants every request within its stated bound, which at the limiter's
reset values can last about 1.2 s (see the chapter *Ramp limiter*). No
timeout includes the wait for a grant, and the unit never withdraws a wake
request.

The state code that names no state (15) sets ``status.idle_fault[c]`` at the
next edge, as a timeout does, and leads to the safe state that matches the
core's switch and its retention. A shadow flop next to the state register
records whether the domain owes a restore (from the edge that opens the
switch until the restore handshake ends) and another whether a wake is in
progress. The rule is, in this order:

- If the switch flop is off or ``pwr_good[c]`` is low, the core goes to
  ``POWER_GATED``, so the switch stays open and only a granted wake after the
  clear can close it.
- If the domain owes a restore, the core goes to ``FAULT_WAKE``, powered and
  isolated with its clock off. After the clear it runs the wake from
  ``SWITCH_ON``, so isolation drops only after the restore.
- Otherwise it goes to ``FAULT_ENTRY``, powered and isolated with its clock
  off.

A wake in progress is remembered when the core goes to ``POWER_GATED`` or
``FAULT_ENTRY``, so it starts again after the clear without a new wake event.
A corrupted state is therefore reported, never closes the switch, never drops
isolation before the restore, keeps a wake in progress, and the core waits for
a clear. A reset of the block alone keeps the code and both shadow flops, as
it keeps every state, together with the switch, isolation and clock-enable
flops, and the rule applies at the first edge after that reset.

A faulted core starts no new sequence until the fault is cleared. After the
clear, a core in ``FAULT_ENTRY`` returns to ``CLOCK_GATED`` (isolation drops
at that edge) and follows the rules of that state. A core in ``FAULT_WAKE``
retries from ``SWITCH_ON`` without a new ramp request, because its switch has
stayed on. A core in ``POWER_GATED`` with a fault keeps its wake events and
starts the wake once the fault is cleared. A fault set and cleared in the
same cycle stays set.

``cfg.idle_timeout`` is read through a register, so a change applies to every
wait, including waits in progress, one cycle after ``cfg.idle_timeout`` first
shows it. The register resets to the longest limit, so no wait can time out
in the first cycle after reset.

Thermal events
--------------

A critical shutdown (``temp.critical``) stops every wake from starting,
including the turn-back of an entry and a wake remembered through a reset of
the block alone. The wake events are kept, and because the thermal manager
keeps the shutdown until a power-on reset, through every reset of the block
alone, gated cores stay gated until then, in every cycle of such a reset and
the first cycle after it included. No switch closes while it is high: a core
in ``RAMP_POWER`` goes back to ``POWER_GATED`` with its wake remembered, at
the edge that ends its grant cycle (the grant is used up), or, in the first
cycle after a reset of the block alone, before it raises its request.
Entries continue, and a wake whose switch is already on runs to its end with
the level capped at 0 by the thermal manager. A thermal trip or external
hot changes nothing in the unit. A core that is gated or in mid-transition
when it trips continues its sequence, and its thermal cap lowers its ceiling
through the sequencer, which can only let the clock come back sooner.

Reset
-----

The unit tells a reset of the block alone from a power-on reset by the
``warm_rst`` input, which is high in every reset cycle of a reset of the block
alone. The two kinds act as below, one reset cycle at a time.

In a cycle with ``rst_n`` low and ``warm_rst`` high, every core keeps its state
and its ``core_clk_en``, ``core_iso`` and ``pwr_sw_on`` flops, and ``ret_save``,
``ret_restore`` and ``ramp.req`` are low. No switch closes and no clock is
enabled during the reset, because those outputs do not change. The timeout
and dwell counters restart, and the wake hold, the remembered wake, the armed
idle request, the charged level and the fault are kept. Three states are moved
back at the same edge, so that a handshake cut by the reset is run again from
its start after reset:

=================  =================  =============================================
State              State after        Reason
=================  =================  =============================================
``SAVE``           ``ISO_ON``         the save is raised again once its acknowledge
                                      is low
``RESTORE``        ``SWITCH_ON``      the restore is raised again once its
                                      acknowledge is low
``CLOCK_WAIT``     ``RAMP_CLOCK``     the sequencer has been reset, so the wake
                                      asks for a new grant
``RAMP_CLOCK``     unchanged          the request is raised again after reset
``RAMP_POWER``     unchanged          as above
=================  =================  =============================================

A core in ``RAMP_POWER`` or ``RAMP_CLOCK`` after such a reset raises its
request in the second cycle after reset, with the charged level taken in the
first cycle after reset by the rule of `Ramp requests and the clock enable`_.
Because the sequencer is reset as well, that level is the ceiling, 15, until
the loop is enabled again. A core caught in ``SWITCH_ON``, ``RESTORE`` or
``RESTORE_RELEASE`` keeps the level it was charged at before the reset. Its
clock channel is fresh after the reset, so in ``CLOCK_WAIT`` it asks for a
new grant at the ceiling, as given in `Ramp requests and the clock enable`_,
and it does not wait for the loop. A core caught in the middle of its entry
therefore completes the entry, a core caught in the middle of its wake
completes the wake with its retention restore whether or not you enable the
loop, and a clock-gated or power-gated core stays so until a wake event
brings it back through a ramp grant.

In a cycle with ``rst_n`` low and ``warm_rst`` low (a power-on reset),
``pwr_sw_on[c]`` and ``core_clk_en[c]`` equal ``pwr_good[c]``,
``core_iso[c]`` equals its inverse, and ``ret_save``, ``ret_restore`` and
``ramp.req`` are low. These outputs follow ``pwr_good`` combinationally, so a
powered core runs and an unpowered one stays gated and isolated. At the edge
that ends such a cycle each core is placed in ``ACTIVE`` if ``pwr_good[c]``
is high and in ``POWER_GATED`` otherwise. The wake hold is clear, no wake is
remembered, the idle request is disarmed and no fault is set. The flops of
the unit hold unknown values before the first power-on reset cycle, so a
power-on reset must have ``warm_rst`` low in its first cycle.

Registers
---------

===================  ===========  ======  ======  ============================================
Register             Field        Access  Reset   Use
===================  ===========  ======  ======  ============================================
``IDLE_TIMEOUT``     CYCLES       RW      0x1000  acknowledge timeout (``cfg.idle_timeout``)
``IDLE_WAKE``        LEVEL        RW      0       wake level (``cfg.wake_level``)
``IDLE_FAULT[w]``    CORE         W1C     0       held fault of core 32w + i, a 1 clears it
``IRQ_STATUS``       IDLE_FAULT   RO      0       any ``IDLE_FAULT`` bit set
``CORE_IDLE[c]``     STATE        RO      0       ``idle.state``
``CORE_IDLE[c]``     POWERED      RO      0       ``idle.powered``
``CORE_IDLE[c]``     WAKING       RO      0       ``idle.waking``
``CORE_IDLE[c]``     FAULT        RO      0       ``status.idle_fault``
``CORE_IDLE[c]``     RAMP_HOLD    RO      0       a ramp request of the core waits
``CORE_IDLE[c]``     CAP          RO      0       idle cap
===================  ===========  ======  ======  ============================================

The addresses are in the register map of the interface chapter.

Verification
------------

The unit has a bound checker, ``msk_idle_states_chk``, with concurrent
assertions on every core: each retention request is held until its
acknowledge or its timeout, no request is raised before the acknowledge of
the previous one has fallen, entry runs clock off before isolation, isolation
before save and save before switch off, a wake runs grant before switch on,
power good before restore, restore before isolation off and isolation off
before clock on, isolation never drops while the domain owes a restore, the
clock is never enabled above the charged level, the switch never closes and
the clock is never enabled in a reset of the block alone, the switch never
closes without a wake grant after reset, a switch that is open while
``temp.critical`` is high stays open and raises no ramp request in the next
cycle (a reset of the block alone included), and the outputs follow
``pwr_good`` during a power-on reset. A second checker,
``msk_idle_core_chk``, is bound to each core's state machine and asserts
that no wake starts and no switch closes in a cycle with ``critical`` high.
The first checker also tells each timed wait from the
ports (isolated with no request, a retention request, the switch open with
power good still high, the clock wait after a grant or a restore) and asserts
that every one of them ends or faults within ``max(cfg.idle_timeout, 1)``
cycles, counted as the unit counts them.

The unit is tested at the top level of both builds (``make test``):
``top_idle_cycle``, ``top_wake_all``, ``top_reset_gated``,
``top_wake_clock_gated``, ``top_idle_timeout``, ``top_idle_races`` and
``top_residency``, against a cycle model of this chapter in the testbench.
The resets of the block alone in the middle of an entry, in the middle of a
wake and with cores clock-gated are tested by ``top_rv_reset_entry``,
``top_rv_reset_wake`` and ``top_rv_reset_clock_gated``, and the wake hold
after a gate and wake between a window close and its estimate by
``top_rv_wake_hold``. The ``RAMP_HOLD`` bit of ``CORE_IDLE`` is not tested
at the top level.

The unit tests in ``dv/unit/idle`` take their expected values from this
chapter:

=========================  ===================================================================
Test                       What it checks
=========================  ===================================================================
``idle_bad_state``         the unused code in an active core parks it in ``FAULT_ENTRY`` with
                           the fault, and a clear takes it to ``CLOCK_GATED``; in a
                           power-gated core, a powered core whose ``pwr_good`` has dropped
                           and a power-gated core in a reset of the block alone it goes to
                           ``POWER_GATED``, ignores a wake until the clear and never closes
                           the switch without a grant
``idle_bad_state_wake``    the unused code in ``RESTORE`` parks the core in ``FAULT_WAKE``
                           and the restore runs again after the clear before isolation
                           drops; in ``RAMP_POWER`` and in ``CLOCK_WAIT`` the wake starts
                           again after the clear without a new wake event
``idle_fresh_wake``        before the first enable, a wake from clock gating and from power
                           gating is charged at the ceiling and its clock is enabled in the
                           first cycle of ``CLOCK_WAIT``; the same holds with ``init_done``
                           high while the channel is still fresh; once the channel has
                           raised a request the wake is charged at the wake level and waits
                           for the ceiling
``idle_reset_wake``        a wake charged at the wake level and cut by a reset of the block
                           alone in ``RESTORE`` or in ``CLOCK_WAIT``, with the loop left off,
                           runs the restore again, asks for a new grant at the ceiling in the
                           cycle after isolation drops and enables the clock two cycles after
                           that grant
``idle_clock_timeout``     a ceiling that never falls ends ``CLOCK_WAIT`` after exactly one
                           timeout with the fault, isolated and with the clock off, from clock
                           gating and from power gating; the wake runs again after the clear,
                           charged at the ceiling while the channel's fault is set, and a
                           clear in the timeout's last cycle leaves the fault set
``idle_wait_timeouts``     each of the eight timed waits, held back, sets the fault exactly one
                           timeout after its step and leaves the core on the safe side of the
                           table in `Timeouts`_, the fault held until the clear
``idle_states_waits``      the unit with its bound checker: a power cycle with every answer in
                           time, then each timed wait held back until its timeout, with the
                           checker's count reaching the limit in each
``idle_crit_wake``         under ``critical``, a remembered wake of a power-gated core does not
                           start, in a reset of the block alone and after it; a power wake
                           granted under ``critical``, or cut by such a reset, goes back to
                           ``POWER_GATED`` with the switch open; a clock-gated core's wake
                           does not start
``idle_states_critical``   the same power-gated cases on the unit with both bound checkers
=========================  ===================================================================
