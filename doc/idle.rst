Idle states
===========

The idle-state unit is specified here ahead of its implementation. Until it
is built, the top level reports every core active and powered, holds
``core_clk_en`` and ``pwr_sw_on`` high and ``core_iso``, ``ret_save`` and
``ret_restore`` low, also during reset, and ignores ``idle_req``,
``wake_event`` and the acknowledges. The reset rule below is therefore not met
yet.

States and sequences
--------------------

Each core is active, clock-gated or power-gated with retention. Entry to power
gating runs clock gate, isolation on, retention save with acknowledge and power
switch off with acknowledge. Wake runs a ramp grant (inrush staggering), power
switch on with power-good acknowledge, retention restore, isolation off and
clock enable. Every acknowledge has a timeout, which sets a fault and leaves
the core on the safe side of the step, powered and isolated.

Wake level
----------

A waking core runs at no more than the programmed wake level until one full
active window has been estimated. The wake-level cap applies while a core is
clock-gated as well as while it is power-gated, so the sequencer lowers a
clock-gated core's clock to the wake level before the core is woken. The
clock is enabled only once the core's frequency ceiling is at or below the
wake level. When the core's clock channel is faulted, so that its ceiling
cannot be lowered, the wake is charged to the ramp limiter at the ceiling's
worst-case current step instead of the wake level's.

Reset of the block alone
------------------------

The power switches of a rail must never close together beside a running core,
because the inrush would pull down the shared rail while reset holds the droop
response off. While ``rst_n`` is low, each core's ``pwr_sw_on`` and
``core_clk_en`` follow its ``pwr_good`` input and ``core_iso`` follows its
inverse. A core that was power-gated thus stays gated and isolated through
the reset. After reset the unit finds such cores power-gated and brings them up
through the normal ramp-limited wake sequence when a wake event arrives. The
gated cores' logic must still be reset together with the block, because their
retention state is not restored after a reset of the block.
