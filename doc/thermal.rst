Thermal manager
===============

The thermal manager (``msk_thermal``) filters each core's temperature samples
and turns them into a level cap per core. Three conditions lower the cap: a
core's filtered temperature at or above the trip limit, the external hot input
and a critical sample. The filtered temperatures go to the estimator, the
capping loop and the register block through ``msk_temp_if``, and the caps go to
the allocator and the sequencer through ``msk_cap_if``.

All timing below counts clock cycles. "In cycle t" means the value is present
during cycle t and is sampled by the edge that ends it. Configuration fields
are read in the cycle in which they are used, so a field written by the
register block affects the first compare or update after it has changed.

Ports
-----

=================  ====  ===========================  ===========================================
Port               Dir   Width or modport             Description
=================  ====  ===========================  ===========================================
``clk``            in    1                            clock
``rst_n``          in    1                            synchronous reset, active low
``warm_rst``       in    1                            high in a reset of the block alone
``temp_code``      in    NUM_CORES x 10               raw sample per core (0.25 C, 0 is -40 C)
``temp_valid``     in    NUM_CORES                    sample strobe per core
``ext_hot_async``  in    1                            external hot, asynchronous
``crit_shutdown``  out   1                            critical shutdown, latched until a power-on reset
``cfg``            in    ``msk_cfg_if.therm``         configuration fields below
``temp``           out   ``msk_temp_if.thermal``      ``temp``, ``trip``, ``ext_hot``, ``critical``
``cap``            out   ``msk_cap_if.source``        ``cap`` per core
``status``         out   ``msk_status_if.therm``      ``trip_set``, ``critical_set``, ``ext_hot_set``
=================  ====  ===========================  ===========================================

Configuration
-------------

================  =====  ==========================================================
Field             Bits   Use
================  =====  ==========================================================
``filt_shift``    3      filter shift k, 0 (no filtering) to 7
``trip_limit``    10     trip threshold on the filtered temperature
``trip_level``    4      cap of a tripped core
``crit_limit``    10     critical threshold on the raw sample
``hot_level``     4      cap of every core while external hot is active
``hot_hold``      16     cycles that external hot stays active after the input falls
================  =====  ==========================================================

Filter
------

Each core has a first-order IIR filter whose state ``y`` is 18 bits wide with
8 fraction bits, so it holds the temperature code times 256. Let ``x`` be
``temp_code[c]`` and ``k`` be ``filt_shift``, both in the cycle of the sample.
When ``temp_valid[c]`` is high in cycle t, the state is updated at the end of
cycle t:

.. code-block:: none

   first sample since reset:   y = x << 8
   later samples:              y = y + (((x << 8) - y) >>> k)

The difference is signed and ``>>>`` is an arithmetic shift (floor), so a
falling temperature rounds toward the lower code. The result always lies
between the old state and ``x << 8`` and never leaves 18 bits. With ``k = 0``
the filter follows each sample exactly.

The filtered temperature ``temp.temp[c]`` is ``y >> 8``. It shows the update
from cycle t+1. A core that has had no sample since reset reads 0 (-40 C). A
cycle without ``temp_valid[c]`` leaves the core's state unchanged, and cores
are filtered independently, so any set of cores can sample in the same cycle.

Caps
----

Each core's cap is the lowest level that applies to it:

.. code-block:: none

   cap[c] = min(15,
                trip[c]  ? trip_level : 15,
                hot      ? hot_level  : 15,
                critical ? 0          : 15)

``cap.cap[c]`` is a register. It is computed each cycle from the trip compare
of that cycle, the external hot state of that cycle, ``crit_shutdown`` and the
``trip_level`` and ``hot_level`` fields of that cycle, and shows the result
from the next cycle. `Reset`_ gives the caps after reset.

Trip
----

Core c is tripped while ``temp.temp[c] >= trip_limit``. The compare is done
every cycle with the filtered temperature and the limit of that cycle, and its
result is registered in ``temp.trip[c]`` and in the cap. A sample in cycle t
therefore changes the filtered temperature from cycle t+1 and the trip state
and cap from cycle t+2. Likewise, a trip limit that changes in cycle n is
first compared in cycle n and acts on trip and cap from cycle n+1. A new limit
written in the same cycle as a crossing therefore takes effect from the next
cycle, and the crossing is judged against the limit in force in the compare
cycle.

The trip has no hysteresis band, so a core leaves trip as soon as its filtered
temperature is below the limit. Choose ``filt_shift`` so that sensor noise
does not make the trip chatter. Because a core reads 0 before its first
sample, a trip limit of 0 trips every core, sampled or not.

``status.trip_set[c]`` is high for one cycle, the first cycle in which
``temp.trip[c]`` is high after being low. A core that stays tripped raises no
further pulse.

Critical shutdown
-----------------

A raw sample with ``temp_valid[c]`` high and ``temp_code[c] >= crit_limit``
in cycle t sets ``crit_shutdown`` from cycle t+1. It stays high until a
power-on reset (see `Reset`_), and neither the filter nor a later cooler
sample clears it. ``temp.critical``
is the same register. From cycle t+2 every core's cap is 0.

``status.critical_set`` is high for one cycle, cycle t+1, when
``crit_shutdown`` rises. Further critical samples raise no further pulse, nor
does a reset of the block alone that keeps the shutdown.
Samples are still filtered while the block is in critical shutdown, and the
trip state keeps following the filtered temperature, but every cap stays 0.

External hot
------------

``ext_hot_async`` passes through a two-flop synchronizer (reset value 0). The
synchronized input drives a hold counter, which is loaded with ``hot_hold``
in every cycle in which the synchronized input is high and counts down to 0
after it falls. External hot is active while the synchronized input is high
or the counter is not 0. ``temp.ext_hot`` is this state, registered, and the
hot term of the cap is registered with it.

If ``ext_hot_async`` is driven high synchronously in cycle t and held, the
synchronizer samples it at the ends of cycles t and t+1, and ``temp.ext_hot``
and the hot term of the cap follow from cycle t+3. If it is driven low in
cycle u after being high for two cycles or more, ``temp.ext_hot`` stays high
through cycle u+2+``hot_hold`` and is low from cycle u+3+``hot_hold``. The
state is thus active for the input's high time plus ``hot_hold`` cycles,
delayed by three cycles. An input that changes asynchronously can be seen one
cycle later than this, because the first flop may resolve either way. To be
sure of detection, you must hold the input high for at least two cycles.

``status.ext_hot_set`` is high for one cycle, the first cycle in which
``temp.ext_hot`` is high after being low. If the input rises again while the
hold counter is still running, the state has not ended and there is no new
pulse.

Reset
-----

Reset clears every filter state and its first-sample flag, the trip states,
the hold counter, the synchronizer and every status pulse, and takes no
sample. A power-on reset (``warm_rst`` low) also clears ``crit_shutdown`` and
sets every cap to 15. A reset of the block alone (``warm_rst`` high) keeps
``crit_shutdown``, because the die temperature outlasts such a reset, and
sets every cap to 0 while it is high and to 15 otherwise. The kept shutdown
does not depend on ``crit_limit``, which the reset returns to 0x3FF. The
first cycle after reset already compares and filters normally.

Summary of timing
-----------------

=========================================  =================================
Event in cycle t                           First cycle of the effect
=========================================  =================================
``temp_valid[c]`` sample                   ``temp.temp[c]`` at t+1
``temp.temp[c]`` or ``trip_limit`` change  ``temp.trip[c]``, ``cap.cap[c]``, ``trip_set[c]`` at t+1
sample at or above ``crit_limit``          ``crit_shutdown``, ``temp.critical``, ``critical_set`` at t+1, caps 0 at t+2
``ext_hot_async`` rises (synchronous)      ``temp.ext_hot``, ``ext_hot_set``, hot cap at t+3
``ext_hot_async`` falls (synchronous)      ``temp.ext_hot`` low at t+3+``hot_hold``
``trip_level`` or ``hot_level`` change     ``cap.cap`` at t+1
=========================================  =================================

Verification
------------

Every test below runs in ``make test``, and each testbench test runs in
both builds (names ending in ``_large`` and ``_small``). The unit testbench in
``dv/unit/therm`` drives the ports and the configuration fields cycle by cycle
and compares, in every cycle, each core's filtered temperature, trip state,
``trip_set`` pulse and cap, and the external hot, critical and status outputs
with the reference model in ``dv/model/msk_thermal_model.py``.

=======================  ===============================================================
Test                     Stimulus
=======================  ===============================================================
``therm_model_checks``   the model against hand-worked cases of the timing above
``therm_filter``         random samples at every shift, first samples and sparse strobes
``therm_trip``           trip entry and exit, level changes and limit writes at a crossing
``therm_critical``       the critical latch until reset, with cooler samples after it
``therm_critical_warm``  the latch, its caps and ``critical_set`` through resets of the block
                         alone, then cleared by a power-on reset
``therm_hot``            external hot pulses, holds and rises again during the hold
``therm_hot_async``      the hot input moved off the clock edge, one cycle late accepted
``therm_reset``          reset in mid-traffic with samples, trips, holds and critical, both kinds
``therm_random_s1``,     random traffic on every input, two seeds
``therm_random_s2``
=======================  ===============================================================
