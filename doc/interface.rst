Mudskipper-PMU interface specification
======================================

This document specifies what is seen at the ports and registers of
``msk_pmu``. It is written to be verified from. The arithmetic of each unit is
given in the unit chapters (:doc:`estimator`, :doc:`thermal`, :doc:`capping`,
:doc:`allocator`, :doc:`sequencer`), and the register map is at the end of this
document.

Builds
------

The block is one module, ``msk_pmu``, with three parameters. The two shipped
builds are parameter sets of that module.

=================  ===========  ===========
Parameter          Large build  Small build
=================  ===========  ===========
``NUM_CORES``      64           16
``NUM_RAILS``      8            2
``NUM_EVENTS``     16           8
=================  ===========  ===========

Core ``c`` sits on rail ``c / 8`` in both builds. Each core has 16 operating
levels (0 is the slowest). There is one clock, ``clk``, specified at 450 MHz.

Number formats
--------------

All formats are unsigned fixed point unless marked signed. They are defined
once, in ``msk_pkg``, and every register field, interface signal and test uses
them.

=========================  =====  ==================================================
Quantity                   Bits   Meaning of one code
=========================  =====  ==================================================
Activity sample            4      core clocks in one PMU cycle in which the event fired
Window count               12     sum of 256 activity samples (cannot saturate)
Event coefficient          16     2^-16 W per event per PMU cycle at Vref (UQ0.16)
Activity term              24     2^-16 W at Vref
Core power, leakage        24     2^-16 W (saturating)
Core current               24     2^-16 A (saturating)
Rail power                 27     2^-16 W
Rail current               27     2^-16 A
Package power, budget      30     2^-16 W
Regulator voltage code     8      5 mV, V = code x 5 mV
Rail voltage               16     25 uV, one regulator code is 200 rail codes
Vref                       --     32768 rail codes (0.8192 V)
Scale (V/Vref)^2           16     UQ2.14
Reciprocal voltage         23     2^-20 per volt (UQ3.20)
Leakage grid entry         16     2^-12 W
Retention fraction         8      1/256
Temperature                10     0.25 C, code 0 is -40 C
Level frequency            16     core clocks per PMU cycle, UQ4.12
Level frequency reciprocal 16     UQ1.15
Clock-generator code       8      opaque to the block, from the op-point table
Droop code                 4      0 no droop, 15 deepest
Timer                      16     clk cycles
Slew step                  12     rail codes per cycle, UQ4.8
PI gain                    16     UQ8.8
Energy counter             64     2^-16 W x 1 cycle (carried fraction below)
=========================  =====  ==================================================

Ports
-----

Every input except ``ext_hot_async`` is synchronous to ``clk``. Flat vectors
are indexed core-major: core ``c``'s field of width ``W`` is bits
``[c*W +: W]``, and the activity sample of core ``c``, event ``e`` is
``core_activity[(c*NUM_EVENTS + e)*4 +: 4]``.

===================  ====  ==========================  ================================================
Port                 Dir   Width                       Description
===================  ====  ==========================  ================================================
``clk``              in    1                           clock
``rst_n``            in    1                           synchronous reset, active low
``paddr``            in    16                          APB4 byte address
``psel``             in    1                           APB4 select
``penable``          in    1                           APB4 enable
``pwrite``           in    1                           APB4 write
``pwdata``           in    32                          APB4 write data
``pstrb``            in    4                           APB4 write strobes
``pprot``            in    3                           APB4 protection (see register map)
``prdata``           out   32                          APB4 read data
``pready``           out   1                           APB4 ready
``pslverr``          out   1                           APB4 error
``irq``              out   1                           OR of enabled interrupt status
``core_activity``    in    NUM_CORES x NUM_EVENTS x 4  per-cycle event counts
``droop_code``       in    NUM_CORES x 4               droop-sensor codes
``temp_code``        in    NUM_CORES x 10              temperature samples
``temp_valid``       in    NUM_CORES                   sample strobe per core
``clk_stretch``      out   NUM_CORES                   clock-stretch request
``issue_throttle``   out   NUM_CORES                   issue-throttle request
``clkgen_code``      out   NUM_CORES x 8               clock-generator code
``clkgen_req``       out   NUM_CORES                   clock-generator request
``clkgen_ack``       in    NUM_CORES                   clock-generator acknowledge (relock done)
``idle_req``         in    NUM_CORES                   core asks to idle
``wake_event``       in    NUM_CORES                   wake request for an idle core
``core_clk_en``      out   NUM_CORES                   core clock enable
``core_iso``         out   NUM_CORES                   isolation enable
``ret_save``         out   NUM_CORES                   retention save request
``ret_save_ack``     in    NUM_CORES                   retention save acknowledge
``ret_restore``      out   NUM_CORES                   retention restore request
``ret_restore_ack``  in    NUM_CORES                   retention restore acknowledge
``pwr_sw_on``        out   NUM_CORES                   power switch on
``pwr_good``         in    NUM_CORES                   power-good acknowledge
``vreg_code``        out   NUM_RAILS x 8               regulator voltage code
``vreg_req``         out   NUM_RAILS                   regulator request
``vreg_ack``         in    NUM_RAILS                   regulator acknowledge (command taken)
``ext_hot_async``    in    1                           external hot, asynchronous
``crit_shutdown``    out   1                           critical shutdown, latched until reset
===================  ====  ==========================  ================================================

Reset
-----

``rst_n`` is synchronous and active low. The integrator synchronizes it to
``clk``. While it is low, no port completes a transfer: ``pready`` is low,
every request output is low and every acknowledge input is ignored. Reset
leaves the cores running: ``core_clk_en`` and ``pwr_sw_on`` high, ``core_iso``,
``ret_save``, ``ret_restore``, ``clk_stretch`` and ``issue_throttle`` low, and
the control loop disabled. ``crit_shutdown`` is low.

After reset every handshake channel waits until its acknowledge input has been
seen low before it raises its first request. An APB access may start in the
first cycle after reset and completes normally.

The block is one reset domain. The regulators and clock generators are not
reset with it and keep their state. After reset the block therefore assumes
the worst case: every rail's voltage floor is regulator code 0 and every
core's frequency ceiling is level 15 until the initialization sequence of the
first enable has run (see :doc:`sequencer`).

A core that is power-gated when the block alone is reset must not be powered
at once beside running cores, because the inrush would pull down the shared
rail. While ``rst_n`` is low, ``pwr_sw_on`` and ``core_clk_en`` of each core
follow its ``pwr_good`` input and ``core_iso`` follows its inverse, so a gated
core stays gated and isolated. After reset such a core is woken through the
ramp-limited wake sequence. This rule belongs to the idle-state unit.

Handshakes
----------

The regulator and clock-generator channels are four-phase. The block raises
``req`` with a stable code, the device raises ``ack``, the block drops ``req``
and the device drops ``ack``. The code is held from the rise of ``req`` until
``ack`` is seen high. An acknowledge counts only while its own request is high
and after the acknowledge was seen low. An acknowledge that rises while no
request is outstanding is a stray acknowledge and sets the channel's fault.
Timeouts and fault handling are specified in :doc:`sequencer`.

Activity window and estimate timing
-----------------------------------

A free-running 8-bit window counter runs from reset. The cycle in which it
reads 255 is the closing cycle of the window. Each window count is the sum of
the 256 activity samples presented in the cycles of the window, the closing
cycle included. On the edge at the end of the closing cycle every count is
copied into the snapshot and the counters restart.

The estimate of a window is committed to every consumer at once, with a
one-cycle ``window_done`` strobe, no later than 160 cycles after the closing
cycle in the large build. The estimation tables used for it are the bank that
is active in the cycle after the closing edge (see the register map).

Internal interfaces
-------------------

Units are connected through SystemVerilog interfaces with modports. They are
listed here because the unit chapters refer to them.

=====================  ==========================  ==============================================
Interface              Producer                    Contents
=====================  ==========================  ==============================================
``msk_est_if``         estimator                   ``window_close``, ``window_done``, committed result bank
``msk_budget_if``      capping loop, allocator     capping result, floored and saturated flags, predictor deltas
``msk_target_if``      allocator                   target level, budget and binding limit per core
``msk_cap_if``         thermal, droop, idle        a level cap per core (15 when inactive)
``msk_opstate_if``     sequencer                   level, ceiling, committed target, rail set point, floor, voltage in force, faults
``msk_ramp_if``        sequencer, idle, droop      ramp request with from and to level, grant
``msk_railstate_if``   rail model                  rail voltage and predicted droop
``msk_temp_if``        thermal manager             filtered temperature, trip, external hot, critical
``msk_idle_if``        idle-state unit             idle state, powered and waking per core
``msk_cfg_if``         register block              configuration and active table bank
``msk_status_if``      every unit                  events and faults for status registers
=====================  ==========================  ==============================================
