Power estimator
===============

The power estimator turns each core's activity over a 256-cycle window into
power, current, an activity term, the activity term per unit frequency and
leakage. The method is the linear power model of *Power Emulation and DVFS for
Smart-Card Multiprocessors*, section 2.1.2, with coefficients fitted by least
squares, extended by a voltage scale and a leakage table.

Arithmetic
----------

This section fixes every result to the bit. All shifts are floor shifts of
non-negative values unless marked signed, where ``>>>`` is an arithmetic
shift (floor). ``sat(x, n)`` is ``min(x, 2^n - 1)``.

Per window, per core ``c`` on rail ``r = c / 8`` and event ``e``:

- ``count[c][e]`` is the sum of the core's activity samples over the window
  (12 bits).
- ``powered[c]`` is the number of cycles of the window in which
  ``idle.powered[c]`` was high, 0 to 256.
- ``vsum[r]`` is the sum of the rail's voltage in force over the window's
  256 cycles and ``v2sum[r]`` the sum of its squares. The voltage in force is
  the sequencer's modelled regulator output in rail codes, which ramps during
  a slew.
- ``T[c]`` is the core's filtered temperature in the closing cycle.
- ``fsum[c]`` is the sum over the window's cycles of the core's frequency in
  force, ``level_freq[level]`` for the level that the sequencer reports in
  force (``opstate.level``) in a cycle in which the core is powered and its
  clock runs (``core_clk_en`` high), and 0 in a cycle in which it is
  power-gated or clock-gated. The table is the one active in that cycle (24
  bits, UQ4.12 clocks per PMU cycle summed over cycles).
- ``wsum[c]`` is the same sum with the clock-gated cycles counted at the
  level in force. Only power-gated cycles add 0.

The tables are those of the bank active in the cycle after the closing edge,
except the level frequencies summed into ``fsum`` and ``wsum``.

.. code-block:: none

   Vavg[r]  = vsum[r] >> 8
   S[r]     = sat(v2sum[r] >> 24, 16)                 UQ2.14, (Vavg/Vref)^2 averaged
   A[c]     = (sum_e coef[e] * count[c][e]) >> 8      24 bits, 2^-16 W at Vref
   Pdyn[c]  = sat((A[c] * S[r]) >> 14, 24)

   vl       = min(max(Vavg[r], 0x4000), 0xBFFF) - 0x4000
   vi, vf   = vl[14:12], vl[11:0]
   ti, tf   = T[c][9:7], T[c][6:0]
   Lij      = grid[(vi + i) * 9 + (ti + j)]            i, j in {0, 1}
   La       = L00 + (((L10 - L00) * vf) >>> 12)        signed
   Lb       = L01 + (((L11 - L01) * vf) >>> 12)        signed
   Lvt      = La  + (((Lb  - La)  * tf) >>> 7)         signed, 2^-12 W
   w[c]     = powered[c] + (((256 - powered[c]) * ret_frac) >> 8)
   leak[c]  = (Lvt * w[c]) >> 4                        2^-16 W

   P[c]     = sat(Pdyn[c] + leak[c], 24)
   R[r]     = floor(41943040000 / max(Vavg[r], 10000))  UQ3.20 per volt
   I[c]     = sat((P[c] * R[r]) >> 20, 24)

   Favg[c]  = fsum[c] >> 8                            UQ4.12
   Fw[c]    = wsum[c] >> 8                            UQ4.12
   Q[c]     = floor(2^27 / max(Favg[c], 2048))        UQ2.15, 17 bits
   U[c]     = sat((A[c] * Q[c]) >> 15, 24)            2^-16 W at Vref per clock

   rail_power[r]   = sum over the rail's cores of P[c]
   rail_current[r] = sum over the rail's cores of I[c]
   pkg_power       = sum over all cores of P[c]

The bank also carries, per core, ``level``, the core's acknowledged level
(``opstate.level``) in the closing cycle, ``gated``, which is 1 when
``powered[c]`` is below 256, and ``favg``, which is ``Fw[c]``. The
allocator's predictor prices the window at ``favg``.

``U[c]`` is published as ``act_unit``. It is the window's dynamic energy at
Vref over the core's average frequency in the window, in 2^-16 W per core
clock per PMU cycle, the unit in which the allocator prices a level. A level
change in mid-window or over the close is weighted by the cycles that each
level was in force, so a core that changed level late in a window gets about
its steady value, and never the value that the closing cycle's level alone
would give. Power-gated and clock-gated cycles add no frequency and no
activity, so ``U`` of a core gated for part of the window is its energy per
clock while it ran, and the allocator prices it at that energy per clock
whatever level it sat at while its clock was off. A core gated for the whole
window has ``A = 0`` and so ``U = 0``. For example, with the unit-case table
(1.0 + 0.9 l clocks per cycle), a core that runs 56 cycles at level 12 and is
then clock-gated for 200 cycles gets ``Favg`` of 56/256 of 11.8 clocks and
``U`` equal to its energy per clock at level 12, whether the sequencer lowered
it to the wake level or not. The
clamp at 2048 (half a clock per PMU cycle) keeps ``Q`` within 17 bits and
acts only on a core that ran its clock for less than about half of the window at one clock per
cycle, or whose table frequencies are below that.

``favg`` is kept apart from ``Favg`` for the allocator's predictor, which
prices the window at ``U * favg`` and the committed level at
``U * level_freq``. Both products then assume the clock duty of the window.
A core that holds level 2 of the unit-case table (2.8 clocks per cycle) and
stops its clock for the second half of every window has ``Favg`` of 1.4 and
``favg`` of 2.8, so its delta is 0. Priced at ``Favg``, the window would be
``U * 1.4``, and the core would keep a delta equal to its whole measured
dynamic power in every window. Power-gated cycles add nothing to ``favg``, so a
core that wakes from power gating is predicted at its full power.

``Lvt`` always lies between the smallest and largest of the four corner
entries, so it is a non-negative 16-bit value. The grid's voltage axis has
points at 0x4000 + 4096 k rail codes (0.4096 V plus 0.1024 V steps, k = 0 to 8)
and its temperature axis points at codes 128 k (-40 C plus 32 C steps). The
entry for voltage point ``k`` and temperature point ``m`` is ``grid[9k + m]``.

The dynamic term of a power-gated core is never forced to zero. Its activity
samples are zero while it is gated, so its counts already carry the part of
the window in which it ran. Its leakage is scaled by the powered cycles, plus
the retention fraction of leakage for the gated cycles.

The float64 form of the estimate replaces every floor shift, saturation and
interpolation rounding by exact arithmetic, with S as the window mean of
(V/Vref)^2, the bilinear interpolation done in reals, I = P / Vavg and
U = A / (fsum / 2^20). The accuracy target is 0.25% of full scale (256 W for
power, 256 A for current) between the two. ``U`` must be within 0.1% of its
float64 value plus 3 codes, which covers the floors of ``Favg``, ``Q``, ``A``
and the product, for every window in which ``Favg`` is at least 2048 and
``U`` does not saturate.

Voltage averaging error
-----------------------

A level or voltage change in mid-window is charged for the part of the window
it covers, because S is the window average of the square of the voltage in
force. The product of averages remains. The dynamic power of a window is the
mean over its cycles of ``a(t) s(t)``, with ``a`` the activity term rate and
``s = (V/Vref)^2``, while the estimate is ``mean(a) mean(s)``. For one change
in the window, with rates a1 and a2 and scales s1 and s2 over fractions x and
1 - x of the window, the difference is exactly
``x (1 - x) (a1 - a2) (s1 - s2)``. Because x (1 - x) is at most 1/4, the
specification's bound on the dynamic term's error is
``0.25 max(a1, a2) |s1 - s2|``, in addition to the rounding of the
fixed-point form. During a slew, s varies linearly in V over part of the
window and the same bound holds with s1 and s2 the scales at the window's
first and last cycles.

Window counters
---------------

The window counter is an 8-bit counter that runs freely from reset, and
``window_close`` is a flop that is high while the counter reads 255. Each core
has a 12-bit counter per event and a 9-bit powered-cycle counter. Both add the
current cycle's sample, so on the closing edge the snapshot is loaded with the
count plus the closing cycle's sample and the counters restart from zero. The
core's filtered temperature and ``opstate.level`` are captured in the same
snapshot. The snapshot holds until the next closing edge, which is after the
estimate has been committed.

The voltage in force is registered before it is squared, and the square has a
pipeline stage of its own. The sum of voltages therefore trails the window by
one cycle and the sum of squares by two, and each is closed by a delayed copy
of ``window_close``. Both pipeline registers are reset to zero, so the first
window after reset counts exactly its own 256 cycles. The square stage keeps
its result as a sum row and a carry row, and the next stage folds both rows
into the running sum with one level of full adders and a 40-bit carry-select
add. Note that ``v2sum`` is
always below 2^40, so ``S`` is the top 16 bits of the sum and its saturation
never acts.

The frequency sums are built in the same way. Each cycle, the frequency of
the core's level in force is looked up in the active table and registered
twice, once as zero while the core is power-gated or ``core_clk_en`` is low
(for ``fsum``) and once as zero only while it is power-gated (for
``wsum``). Each register is added into a per-core 24-bit sum one cycle later,
and the sums are closed by the same delayed copy of ``window_close`` as
``vsum``. The registers are reset to zero. Each sum is at most 256 times
0xFFFF, so 24 bits hold it and ``Favg`` and ``Fw`` are its top 16 bits.

The frequency of each cycle comes from the table active in that cycle, not
from the bank active after the close that serves the rest of the estimate.
When you swap the tables at a close, ``A`` of that window uses the new
coefficients and ``Favg`` and ``favg`` the old level frequencies, and the
allocator then prices ``U`` with the new frequencies. A core that stays at level ``l`` is
therefore priced at ``U * fn[l]`` where the window measured ``U * fo[l]``,
with ``fo`` and ``fn`` the old and new frequencies of the level. The price is
off by the ratio ``fn[l] / fo[l]`` for that one window, about 10% high after
a swap that raises every frequency by 10%, and the predictor's term for the
core is off by the same amount. The next window is summed with the new table
and the error is gone.

The one-window error still reaches the package loop. A predicted power ``e``
too high in one period moves the grant down by ``kp * e`` for that period,
and leaves ``ki * e`` in the integrator, which decays by about the loop's
``rho`` per period (0.72 to 0.78 with the recommended gains of the chapter
*Capping loop*). After a swap that raises every frequency by 10%, ``e`` can
be 10% of the package's dynamic power, the grant falls by up to 3.75% of it,
and the package can stay more than 1% below its limit for about four periods.
A sum kept for each bank would remove the error and is not built, because a
swap is rare.
``est_bank`` measures the error. For every core that held one level ``l``
through a window, it divides the price ``U * fn[l] >> 12`` by the window's
``A`` and prints the largest ratio of the windows that closed on a swap and of
the others. The test fails unless the ratio is ``fn[l] / fo[l]`` in the first
and 1 in the others, each within the rounding of ``U``.

Schedule
--------

Cycle numbers below count from the closing cycle (cycle 0) and do not depend
on the data. ``make test`` measures the last row in ``est_smoke_large`` and
``est_smoke_small``, which print the cycles from every close to
``window_done``. The other rows were read from simulation of the same tests,
and no test checks them.

==========================================================  ===========  ===========
Step                                                        Large build  Small build
==========================================================  ===========  ===========
Snapshot valid                                              1            1
``Vavg`` and ``Favg`` valid, dividers and leakage start     2            2
Leakage results written, one core per cycle                 13 to 76     13 to 28
Lanes step through the snapshot                             3 to 130     11 to 26
Frequency reciprocals ``Q`` valid                           20           20
Cores enter the core pipeline                               21 to 140    21 to 36
Reciprocals ``R`` valid                                     26           26
``U`` of the last core stored                               144          40
Current of the last core                                    149          45
Rail and package sums resolved                              151          47
``window_done`` high, new bank visible                      152          48
==========================================================  ===========  ===========

The lanes start as early as the reciprocals allow. The first core reaches the
reciprocal stage ``NUM_EVENTS + 8`` cycles after the lanes start, and the
dividers finish 26 cycles after the close, so the lanes wait 2 cycles in the
large build and 10 cycles in the small build.

Multiply lanes
--------------

Lane ``k`` owns cores ``k * NUM_CORES / 8`` to ``(k + 1) * NUM_CORES / 8 - 1``.
All eight lanes step through their cores in the same order, one event per
cycle, with the event index as the inner loop. The coefficient of the current
event is read once into a register that every lane shares. A lane has three
stages: it selects the count from the snapshot, multiplies it by the
coefficient (16 x 12 bits, as two products by the halves of the count) and
adds the product into a 32-bit sum. The add reduces the sum and the two
products to two rows with one level of full adders and resolves them with a
carry-select adder of two 16-bit halves. After the core's last event the lane
places ``A = sum >> 8`` in its result register, which holds until the lane
finishes its next core ``NUM_EVENTS`` cycles later. The sum is cleared after
the last event and while the lane is idle, so the first event of a core adds
to zero and no select sits in front of the adder.

Core pipeline
-------------

One pipeline computes power and current for every core, one core per cycle.
When the lanes finish a core, their results are passed to it in lane order over
eight cycles. This is why a build must have at least 8 events per core. A core
enters the pipeline with index ``{lane, core in lane}``.

=====  ==========================================================================================
Stage  Work
=====  ==========================================================================================
0      register ``A``, select ``S`` of the core's rail and ``Q`` of the core
1      reduce the partial products of ``A * S`` (16 rows) and ``A * Q`` (17 rows) to two rows each
2      add the rows of each product (40 and 41 bits), shift ``A * S`` by 14 and ``A * Q`` by 15
3      saturate ``Pdyn`` and ``U`` to 24 bits and fetch the core's leakage
4      add the leakage
5      saturate ``P`` and select ``R`` of the rail
6      reduce the partial products of ``P * R`` (23 rows) to two rows
7      add the rows (47 bits) and shift by 20
8      saturate ``I`` to 24 bits
=====  ==========================================================================================

Each partial product is a copy of ``A`` or ``P`` gated by one bit of the
other operand. The carry-save tree of ``msk_csa_tree`` reduces the rows with
full adders alone, and the add of the next stage resolves them. The wide
adds of the core pipeline, the bank, the lanes and the sum of squares are
carry-select adders (``msk_est_split_add``) that add the two halves side by
side and pick the upper half by the carry out of the lower one, because the
synthesized adders ripple and a 32-bit ripple misses the cycle at the slow
corner.

``U`` is stored in the bank's work registers as it leaves stage 3. Power is
added to its rail and package sums as it leaves stage 5, and current to its
rail sum as it leaves stage 8. Each rail sum and the package sum are kept as a
sum row and a carry row, which one level of full adders updates with the new
result. A carry-select add resolves the rows into a register one cycle later,
so the rail sums are complete two cycles after the last current. ``U`` adds
no cycle to the estimate, because its multiply runs beside the one by ``S``
and its divider finishes before the first core enters the pipeline.

Leakage
-------

The leakage of every core is computed in a ten-stage pipeline that takes one
core per cycle, starting when ``Vavg`` is valid. It takes the cores in the
order in which the lanes finish them, so each core's leakage is stored before
the core pipeline reads it. The stages are listed below.

=====  ==========================================================================
Stage  Work
=====  ==========================================================================
1      clamp ``Vavg``, select ``T`` and the powered count
2      cell index
3      the four corner reads and ``(256 - powered) * ret_frac``
4      the voltage differences and ``w``
5      the partial products of both voltage products with their corner values,
       reduced to a sum and a carry row for ``La`` and for ``Lb``
6      add the rows of ``La`` and of ``Lb`` and shift by 12
7      the temperature difference ``Lb - La`` and the partial products of
       ``(Lb - La) * tf``, reduced to a sum and a carry row
8      add the rows, which gives the temperature product
9      the partial products of ``La * w`` and ``((Lb - La) * tf >>> 7) * w``,
       reduced to one sum and one carry row
10     add the rows, which gives ``Lvt * w``
=====  ==========================================================================

The sum of stage 9 equals ``Lvt * w`` because ``Lvt`` is ``La`` plus the
shifted temperature product and lies in 0 to 2^16 - 1, so the temperature
interpolation needs no add of its own. The rows of stages 5, 7 and 9 are kept
modulo 2^31, 2^25 and 2^25, which hold every signed total of the voltage
interpolation, every temperature product and every ``Lvt * w``. Every signed product fits in 18 x 18
bits.

Reciprocal
----------

Both reciprocals come from one restoring divider, ``msk_est_recip``, that
produces one quotient bit per cycle. It is placed once per rail for ``R`` and
once per core for ``Q`` with the parameters below.

===============  =========================  ===================================
Parameter        ``R``, per rail            ``Q``, per core
===============  =========================  ===================================
``DIVISOR_W``    16 (``VRAIL_W``)           16 (``FREQ_W``)
``QUOTIENT_W``   23 (``RECIP_W``)           17
``DIVISOR_MIN``  10000                      2048
``DIVIDEND``     41943040000                2^27
===============  =========================  ===================================

Each rail's divider runs 23 cycles. It starts with the divisor
``max(Vavg, 10000)`` and the partial remainder ``41943040000 >> 23 = 5000``.
Because 5000 is below the smallest divisor, the quotient fits in 23 bits. The
23 dividend bits brought down are the low bits of 41943040000, which are all
zero.

Each core's divider runs 17 cycles. It starts in the same cycle with the
divisor ``max(Favg, 2048)`` and the partial remainder ``2^27 >> 17 = 1024``.
Because 1024 is below 2048, the quotient fits in 17 bits, and the 17 dividend
bits brought down are zero.

Result bank
-----------

The result bank is committed one cycle after the rail sums have been
resolved, which is three cycles after the current of the last core leaves the
core pipeline. Every field of the bank and ``window_done`` are loaded
on the same clock edge, so in the cycle in which ``window_done`` is high the
bank already holds the new window. The bank then holds until the next commit.

A reset during an estimate discards that estimate, so no ``window_done`` is
raised for its window and the bank reads zero until the first commit after
reset. The first window after reset starts in the first cycle with ``rst_n``
high.

Checks
------

The bound checker ``msk_power_estimator_chk`` is attached in simulation and
raises an error on any of the following.

==============================  =============================================================
Assertion                       Rule
==============================  =============================================================
``a_close_period``              ``window_close`` is high every 256 cycles
``a_done_after_close``          ``window_done`` is raised only for a closed, uncommitted window
``a_done_in_time``              ``window_done`` is raised within 160 cycles of the close
``a_done_before_next_close``    every window is committed before the next one closes
``a_done_single``               ``window_done`` is high for one cycle
``a_bank_stable``               no bank field changes in a cycle without ``window_done``
``a_lane_overrun``              a lane result is passed on before the lane overwrites it
``a_lanes_done``                the lanes have finished before the snapshot is reloaded
``a_recip_ready``               a reciprocal is read only after this window's division
``a_unit_recip_ready``          a frequency reciprocal is read only after this window's division
``a_leak_ready``                a core's leakage is read only after this window's value is stored
==============================  =============================================================

Verification
------------

Every test below runs in ``make test``, and each testbench test runs in
both builds (names ending in ``_large`` and ``_small``). The unit tests in
``dv/unit/est`` compare every window with the reference model in
``dv/model/msk_est_model.py``: the bank to the bit, power and current within
0.25% of full scale of the float64 form, ``act_unit`` within the bound given
for it above, and the dynamic term within the averaging bound above. The last two comparisons are left out for a window that
saturates or whose ``Vavg`` is below 10000. The model has no ``wsum``, so
``favg`` is compared to the bit with the sum of the level frequency over the
powered cycles that the vector generator forms itself. The smoke test in ``dv/unit/est_smoke`` checks the
same arithmetic against an independent model of its own.

=====================  ==================================================================
Test                   Stimulus
=====================  ==================================================================
``est_model_checks``   the model against values worked by hand, the averaging identity
                       and the float64 form
``est_dr01``           cores at 1 to 15 clocks per PMU cycle, sparse and dense events
``est_dr02``           level changes and voltage slews in mid-window and in the
                       closing cycles
``est_bank``           a different table bank for every window
``est_gating``         power-gated cores, clock-gated cores and cores gated part-way
                       through a window, and the first core of each rail held at
                       level 2 with its clock stopped for half of every window
``est_reset``          resets in mid-window, in mid-estimate and in a closing cycle
``est_corner``         clamps of the leakage axes and the reciprocal, and saturation
``est_random_s1``,     random levels, slews, gating, banks and rare resets, two seeds
``est_random_s2``
``est_smoke``          per-cycle random voltage, ramps, voltages outside the leakage grid
                       and below 10000, partly and fully gated cores, table changes on
                       closing edges, saturation and a reset during an estimate
=====================  ==================================================================

``make test`` measures 152 cycles from close to ``window_done`` in the large
build and 48 in the small build, as printed by ``est_smoke_large`` and
``est_smoke_small``.
