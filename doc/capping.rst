Capping loop
============

The capping loop (``msk_capping_loop``) runs one PI controller per limit every
control period of 450 cycles. There are ``NUM_SCOPES = 1 + NUM_RAILS +
NUM_CORES`` controllers, one for package power, one for the current of each
rail and one for the temperature of each core. Each controller turns the error
between its limit and its measurement into a power budget for its scope. The
allocator then splits the package grant among the cores and holds every core
inside its rail budget and its thermal budget, so the tightest limit wins.

All controllers share one pipeline. One controller enters it per cycle, so the
results of a period are ready a fixed number of cycles after the period
starts. Budgets are in units of 2^-16 W and gains are UQ8.8.

Ports
-----

==========  =============================  ========================================================================================================
Port        Modport                        Use
==========  =============================  ========================================================================================================
``clk``     --                             clock
``rst_n``   --                             synchronous reset, active low
``cfg``     ``msk_cfg_if.cap``             enable, limits, gains, output ranges, policy and hybrid trim settings
``est``     ``msk_est_if.consumer``        ``pkg_power`` and ``rail_current`` of the committed bank
``temp``    ``msk_temp_if.consumer``       filtered temperature ``temp`` per core
``budget``  ``msk_budget_if.capping``      results, ``valid``, the latched predictor terms and the trim out, allocator flags and predictor terms in
``rail``    ``msk_railstate_if.consumer``  ``margin`` of every rail, for the hybrid set point
``status``  ``msk_status_if.cap``          ``period_tick``
==========  =============================  ========================================================================================================

Configuration
-------------

=================  =====  ======================================================
Field              Bits   Use
=================  =====  ======================================================
``loop_en``        1      runs the period timer and the controllers
``pkg_limit``      30     package power limit, 2^-16 W
``rail_limit[r]``  27     current limit of rail r, 2^-16 A
``therm_limit``    10     core temperature limit, 0.25 C codes
``kp_pkg``         16     package proportional gain, UQ8.8, W per W
``ki_pkg``         16     package integral gain per period, UQ8.8, W per W
``kp_rail``        16     rail proportional gain, UQ8.8, W per A
``ki_rail``        16     rail integral gain per period, UQ8.8, W per A
``kp_therm``       16     thermal proportional gain, UQ8.8, W per C
``ki_therm``       16     thermal integral gain per period, UQ8.8, W per C
``pkg_max``        30     top of the package grant, 2^-16 W
``rail_max``       30     top of every rail budget, 2^-16 W
``core_max``       24     top of every core thermal budget, 2^-16 W
``policy``         3      allocation policy, 5 (hybrid) trims the package set point
``pol_gain``       16     hybrid trim per rail code of shortfall, UQ8.8, W per code
``pol_guard``      16     rail margin the hybrid trim keeps, signed rail codes
=================  =====  ======================================================

Results
-------

======================  =====  ===================================================
Signal                  Bits   Meaning
======================  =====  ===================================================
``pkg_grant``           30     package budget, 0 to ``pkg_max``
``rail_budget[r]``      30     power budget of rail r, 0 to ``rail_max``
``thermal_budget[c]``   24     power budget of core c, 0 to ``core_max``
``valid``               1      one-cycle pulse, every result of the period is ready
``pkg_trim``            30     hybrid set-point trim in force, 2^-16 W
======================  =====  ===================================================

Period timing
-------------

The period timer runs while ``loop_en`` is 1 and is cleared while it is 0.
If ``loop_en`` rises in cycle n, the first period starts in cycle n+1, and
every further period starts 450 cycles after the one before. The start cycle
is marked by ``status.period_tick``. It is never high while ``loop_en`` is 0.

Everything a period uses is latched at the end of its start cycle:
``est.pkg_power``, ``est.rail_current``, ``temp.temp``, the allocator flags,
the predictor terms, the rail margins of the period that ends (see *Hybrid
set point*) and every configuration field above. A change to any of them
after the start cycle acts from the next period.

Scope 0 is the package, scope ``1 + r`` is rail r and scope
``1 + NUM_RAILS + c`` is core c. Controllers enter the pipeline one per cycle
from cycle T+1, where T is the start cycle: the rails in order, then the
cores, and the package last, in cycle ``T + NUM_SCOPES``. The package goes
last because its set point carries the hybrid trim, which takes a few cycles
after the start. Results are written into the result registers as they leave
the pipeline, and ``budget.valid`` is high in cycle ``T + NUM_SCOPES + 10``,
together with the first cycle of the new package grant.

======  ==============  ====================================  ====================
Build   ``NUM_SCOPES``  ``budget.valid`` after the start      Share of the period
======  ==============  ====================================  ====================
Large   73              83 cycles                             18%
Small   19              29 cycles                             6%
======  ==============  ====================================  ====================

Between the start cycle and ``budget.valid`` the results change one scope at a
time. Outside that stretch they are stable. The allocator latches them on
``budget.valid``, and its own 200 cycles end at most 283 cycles after the
start, well inside the period.

If ``loop_en`` falls, the evaluation in flight is dropped and no
``budget.valid`` follows. ``budget.valid`` is never high while ``loop_en``
is 0. Results that had already left the pipeline keep their new values and
the others keep their old ones, so you must not use the results of a period
that ended without ``budget.valid``. After reset every result is 0.

Measurements and errors
-----------------------

Let ``d_pkg`` and ``d_rail[r]`` be ``budget.pkg_pred_delta`` and
``budget.rail_pred_delta[r]`` as latched at the start, or 0 if
``budget.pred_valid`` has not been high in any cycle from the rise of
``loop_en`` up to and including the start cycle. The errors are signed
integers:

.. code-block:: none

   e_pkg     = (pkg_limit - trim) - (pkg_power    + d_pkg)          2^-16 W
   e_rail[r] = rail_limit[r]  - (rail_current[r] + d_rail[r])      2^-16 A
   e_core[c] = therm_limit    - temp[c]                            0.25 C

``trim`` is 0 except under the hybrid policy (see *Hybrid set point*). The
error of every scope fits in 32 bits signed, so no error saturates.

A period therefore uses the deltas of the last predictor update in or before
its start cycle, which belong to the latest commit whose predictor had
finished by then (see *Schedule and latency* in the chapter *Budget
allocator* for when that is). The loop shows the latched ``d_pkg`` and
``d_rail[r]`` on ``budget.pkg_used_delta`` and ``budget.rail_used_delta[r]``
until the next start, and the register block keeps those of each period from
its ``budget.valid`` on, so you can read them in ``CAP_PKG_DELTA`` and
``CAP_RAIL_DELTA[r]`` next to the grant and rail budgets they produced.

Hybrid set point
----------------

Under the hybrid policy (``policy`` = 5) the package controller works on a
set point below ``pkg_limit``, lowered when a rail's voltage margin runs short.
The loop reads ``rail.margin`` of every rail in every cycle and keeps each
rail's smallest margin since the last start. In a start cycle it latches these
minimums, which cover every cycle of the period that ends (from its start
cycle to the cycle before the new start), and starts them again from the
margins of the start cycle. With ``mg`` the smallest latched minimum and the
guard ``pol_guard`` both taken as signed rail codes (two's complement, -32768
to 32767 for the guard):

.. code-block:: none

   shortfall = max(pol_guard - mg, 0)                          rail codes
   trim      = min(pkg_limit, (pol_gain * shortfall) << 8)     2^-16 W
   set point = pkg_limit - trim

``pol_gain``, ``pol_guard`` and ``pkg_limit`` are the values latched at the
same start. The trim is 0 under every other policy and in the first period
after ``loop_en`` rises, which has no whole period of margins behind it. A
rail that dips below the guard anywhere in a period therefore lowers the next
period's set point in proportion to the deepest shortfall, and the set point
returns to ``pkg_limit`` once every rail has stayed at or above the guard for
a whole period. For example, with a gain of 0.25 W per code (64) and a guard
of 400 codes (10 mV), a dip to 240 codes lowers the next set point by 40 W.

The margin is measured against the table voltage of the rail's fastest core,
and the regulator sits at that voltage, so the drop across the supply
resistance keeps the margin below 0 under every load. A guard of 0 or above
would trim the set point in every period. Set the guard to the static drop
that you accept, as a negative code, so the trim acts only on a droop deeper
than that drop. For example, a guard of -400 codes (-10 mV, ``0xFE70``)
leaves the set point at ``pkg_limit`` while every rail stays within 10 mV of
its table voltage and trims it for a dip to -560 codes as the 400-code guard
does for a dip to 240.

The trim has a short pipeline of its own after the start: one level of the
minimum over the rails per cycle (3 levels in the large build, 1 in the
small), the shortfall, the product, and the clamp. The product takes two
cycles. In the first, the partial products of the 16-bit gain and the 17-bit
shortfall are reduced by full adders to a sum and a carry word. In the
second, the two words are added by a carry-select adder of three segments.
The clamp subtracts the shifted product from the limit and selects on the
borrow, so it gives the trim and the set point in the same cycle.

===============================================  ======================================
Step                                             Cycle
===============================================  ======================================
Rail minimums latched                            end of T
``budget.pkg_trim`` and ``CAP_PKG_TRIM`` change  ``T + 5 + log2(NUM_RAILS)``, T+8 large, T+6 small
Package enters the pipeline                      ``T + NUM_SCOPES``, T+73 large, T+19 small
``budget.valid``                                 ``T + NUM_SCOPES + 10``, as without the trim
===============================================  ======================================

``budget.pkg_trim`` holds the trim of a period from its change cycle to the
same cycle of the next period, and it reads 0 from the cycle after
``loop_en`` falls. The schedule of the loop did not grow for the trim, because
the package is issued last.

The tests ``cap_hybrid_large`` and ``cap_hybrid_small`` (``make test``) run
60 periods per build from cases written by ``dv/unit/cap/gen_hybrid_cases.py``.
Each period sets the policy, gain, guard and limit in its start cycle only and
changes the rail margins in chosen cycles, among them the start cycle and the
last cycle of a period. The test compares ``budget.pkg_trim`` in every cycle
and the package grant of every period with the control-path model
(``hybrid_trim`` and ``CappingLoop`` in ``dv/model/msk_control_model.py``).
The cases include a margin exactly at the guard, negative guards with the
margin at them and one code below, the lowest guard against the deepest
margin, shifted products at, just above and just below the limit, the
deepest margin with the largest gain and guard, each of policies 0 to 4, and
restarts of the loop. ``cap_random_*``
runs policies 0 to 4 with random gains, guards and margins and checks that
the trim stays 0.

PI arithmetic
-------------

Each scope s keeps an integrator ``I[s]`` in budget units and two flags from
its previous output, ``high[s]`` (the output sum was at or above its max) and
``low[s]`` (the output sum was at or below 0). ``max`` is ``pkg_max``,
``rail_max`` or ``core_max`` of the scope. ``kp`` and ``ki`` are the scope's
gains. ``>>>`` is an arithmetic shift (floor).

.. code-block:: none

   package and rails:   p = (kp * e) >>> 8          step = (ki * e) >>> 8
   cores:               p = (kp * e) << 6           step = (ki * e) << 6

   block_up   = saturated[s] or high[s]
   block_down = floored[s]   or low[s]
   step'      = 0     if step > 0 and block_up
              = 0     if step < 0 and block_down
              = step  otherwise

   top[s] = max                                   if kp = 0 and ki = 0
          = min(priced[s], max)                   if saturated[s]
          = max(I[s], r)                          if s is the package, moved[s], I[s] < max,
                                                     r < max and e > r >> 3
          = min(max(I[s], priced[s]), max)        if s is a rail or a core and moved[s]
          = min(max(I[s], priced[s] + (priced[s] >> 3)), max)
                                                  if s is a rail and kp != 0
          = max                                   otherwise
   I[s]   = max                                   if kp = 0 and ki = 0
          = top[s]                                if saturated[s] and step >= 0
          = min(max(I[s] + step', 0), top[s])     otherwise
   u      = p + I[s]                                 with the new I[s]
   out[s] = min(max(u, 0), max)
   high[s] = (u >= max)
   low[s]  = (u <= 0)

``saturated[s]`` and ``floored[s]`` are the allocator's flags for the scope
(``budget.pkg_saturated``, ``rail_saturated[r]``, ``thermal_saturated[c]``
and the matching ``*_floored``). ``moved[s]`` is the allocator's flag that the
scope's own budget refused no raise under Power or Gradient
(``budget.pkg_moves_used``, ``rail_moves_used[r]`` and
``thermal_moves_used[c]``). ``priced[s]`` is what the same allocation priced
for the scope (``budget.pkg_priced``, ``rail_priced[r]`` and
``thermal_priced[c]``), all as latched at the start. ``r`` is the package set
point (the package limit less the hybrid trim), and ``I[s]`` is the
integrator before the step.

The products are exact. The shift of 6 for cores follows from the units: an
error of one code is 0.25 C, a gain code is 2^-8 W/C and a budget code is
2^-16 W, so the product is scaled by 0.25 x 2^-8 x 2^16 = 2^6. A thermal gain
of 1.0 (256) thus gives 1 W per degree.

Anti-windup
-----------

The integrator is held inside ``[0, top[s]]``, whose bounds this section
explains, and an integration step is dropped only when it would push the
scope further into saturation. Upward
steps are dropped while the previous output was at max or while the
allocator reports the scope saturated (nothing left to spend). Downward steps
are dropped while the previous output was at 0 or while the allocator reports
the scope floored. A floored scope still integrates upward, and a scope at
max still integrates downward.

While the allocator reports a scope saturated and its step is not negative,
the integrator is set to what the allocator priced for the scope in that
allocation, bounded by max. That is the sum of the final prices for the
package, the rail's sum for rail r and the core's final price for the
thermal scope of core c. The allocator publishes these sums with its flags.
The integrator thus follows the priced sum within one period, down when the
cores draw less than it holds and up when new tables or a raised ceiling
raise the price. A negative step while saturated integrates down from the
lower of the integrator and the priced sum, and a scope that leaves
saturation integrates up from where it was left. The rule sets the
integrator only, so ``kp`` times the error can still raise the output above
the priced sum.

A scope whose ``ki`` is 0 follows the same rule with a step of 0. While it is
saturated its integrator is set to the priced sum and its output is ``p`` plus
that sum. Otherwise the integrator keeps its value, clamped to ``top[s]``.
Only a scope with both gains 0 has no control at all, and its integrator is
held at max whatever the flags.

The priced sum matters most after the loop is enabled. Every integrator
starts at its max (``CAP_PKG_MAX`` for the package). While the cores sit at
their ceilings the package is saturated, and its integrator goes to the
priced sum in the first period instead of coming down by ``(ki * e) >>> 8``
per period from far above what the cores can draw. A mass wake would
otherwise meet a grant well above the limit.

The tests of the rule, in both builds, are listed below. Their expected
outputs are computed from the gains and errors by the formulas above.

=========================  ==================================================================
Test                       Sequence and check
=========================  ==================================================================
``cap_windup_priced_*``    Package, rail 0 and core 0 wound up to max with ``kp`` = 0, then
                           saturated at 60 W, 12 W and 3 W. Each output falls to its priced
                           sum, follows the package's sum up to 90 W and rises once the flag
                           clears. Fails on a copy without the priced-sum bound.
``cap_zero_gain_*``        Every gain 0 and every scope saturated at a priced sum of 0, then
                           raised sums, released flags, limits below the measurements and a
                           lowered and raised max. Every output stays at its max.
``cap_windup_release_*``   ``kp`` = 0, saturated at 0, then at low priced sums, then
                           released. The output is the priced sum, then rises from it by
                           ``step`` per period.
``cap_windup_follow_*``    Nonzero gains, saturated at 0, then at priced sums that rise,
                           rise again and fall. The output is ``p`` plus each priced sum in
                           the period it applies.
``cap_windup_kp_only_*``   Nonzero ``kp`` and ``ki`` = 0, saturated at low priced sums (12 W
                           for the package), then released. The output is ``p`` plus the
                           priced sum in both phases, never max.
``cap_windup_moves_*``     The package's moves flag set more than an eighth below the set
                           point, first with ``kp`` = 0 and then with ``kp`` = 0.125. An
                           integrator above the set point is held, one below it falls on a
                           negative error and rises to the set point and no further, and
                           with ``kp`` = 0.125 the grant is ``p`` above it. With ``kp`` = 0
                           again the integrator rises past the set point once the flag
                           clears. After a restart with ``kp`` = 0, rail 0 and core 0 run
                           with their flags set, and each integrator above its priced sum is
                           held, falls past it on a negative error, rises to it and no
                           further, and rises past it once the flag clears. The package,
                           flagged within an eighth of its set point, and rail 1 and core 1
                           without the flag integrate as usual. After a further restart
                           with ``kp`` 0.125 on the rails and 0.0625 on the cores and the
                           flags clear, a rail above its priced sum plus an eighth is held,
                           falls past that bound on a negative error and rises to it and no
                           further, while a core rises past it. Fails on a copy without the
                           rail and core bound and on one whose package runs the ordinary
                           rule within an eighth of its set point.
``cap_random_*``           Random gains, flags and priced sums, every scope compared with the
                           testbench's own model of the step in every period.
=========================  ==================================================================

The allocator reports a scope saturated when every core of it sits at its
effective ceiling, which includes the thermal, droop and idle caps (see
*Reasons and flags* in the chapter *Budget allocator*). A power-gated core
(idle cap 0) and a core held at the wake level count, but a core that is
only priced at wake activity below its ceiling does not, because it can
still take more. The proportional term still follows the error in saturated
periods.

Power and Gradient raise a core by at most one level in the shares and one
in the fill pass, so while the cores climb after a mass wake no core is at
its ceiling, and every budget outruns what the cores can take. The
allocator then reports the scope's moves used up (``moved[s]``): the
package, a rail or a core whose own budget refused no raise of the fill
round. While the flag of a rail or a core is set, its integrator may rise
to the scope's priced sum and no further, and it is never pulled down to
it. The flag never bounds a downward step.

A rail with a nonzero ``kp`` whose moves flag is clear and which is not
saturated may rise to its priced sum plus an eighth of it, under every
policy, and is never pulled down to that lead bound. The flag is clear when
the rail's budget refused a raise or bound a core, which also happens in the
allocations right after a mass wake, where the budget is still the priced
sum of the gated cores and the water level binds a busy core. The error of
such a period lags the climbing cores or carries the price drop of one
allocation that gave up a rail lift, so the ordinary step would take the
integrator above what the cores can take. The lead bound leaves the lift to
the proportional term. The budget is at most ``p`` plus the higher of the
integrator before the step and the priced sum plus an eighth, and a lift
that fits under the limit leaves an error that pays for the part of it above
an eighth when ``kp / V`` is at least that part's share of the lift (``V``
the rail voltage). A lift that costs more than that waits, and the rail
rests below its limit by up to one lift. A rail limit is a current, so a
rail has no set point in the units of its budget, and the priced sum is the
only bound that it can take.

Rails with ``kp = 0`` and thermal scopes have no lead bound and run by the
moves bound and the ordinary rule alone. With ``kp = 0`` the budget is the
integrator alone, so a rail or a core whose next lift costs more than an
eighth of its price would never take that lift, and one rail lift costs
12% to 20% of a rail on the testbench's op-point table (see RV5-2 and
RV5-3 in the *Design review*, section "Review of the rail lead bound").

The package's set point is in the units of its budget. While the package's
flag is set and the package is more than an eighth below its set point, its
integrator may rise to the set point and no further, so that the grant does
not slow the climb. The grant is then at most ``p`` plus the higher of the
integrator before the step and the set point. Within that eighth the package
runs by the ordinary rule, because near the cap the flag is also raised when
the only raise left is a rail lift that waits for other cores, and Power
then alternates between a cut and a raise (design review MS-3). The flags
are those of the allocation before the start, so after ``POLICY`` changes
they act for one period under the new policy.

The bounds hold an integrator only while it climbs. One that a scope
carried up to its max while another limit bound, or that started at max
after the enable, stays there until its own error turns negative.

When a package limit below the sum of the floor powers is raised again, the
first period after the raise integrates upward even with ``kp_pkg = 0``,
because the floored flag blocks only downward steps. The output then rises by
``(ki_pkg * e) >>> 8`` per period until the error is gone or max is reached.

Recovery from the floor
-----------------------

The bound on leaving the floor follows from one controller step. For a scope
whose error ``e`` is positive and which is not blocked upward, the new
integrator is never below the old one (clamped to max), and it rises by at
least one code whenever ``step >= 1`` and the old integrator is below
``top[s]``, whatever the floored flag says. ``top[s]`` is max unless the scope
is saturated, its moves are used up or it is a rail with ``kp != 0``. The same holds downward, with the old
integrator clamped to ``top[s]``, for a negative error, a nonzero ``ki`` and a
scope not blocked downward. With ``kp = 0`` and a package limit raised
to ``L`` above a measurement ``M``, the grant therefore rises by at least
``(ki_pkg * (L - M)) >>> 8`` codes in every period until it reaches the
measurement or max. From an integrator ``I0`` at the floor, the package leaves
the floor sum ``F`` within ``1 + ceil((F - I0) / ((ki_pkg * (L - M)) >>> 8))``
periods, for example within 2 periods for ``ki_pkg = 0.125`` (32), a floor gap
of 1 W and an error of 20 W. The first period can be lost to a ``high`` flag
left by an output at max before the cap was lowered.

The step rule is proved for ``msk_cap_pi`` by k-induction at depth 10
(``cap_recover`` in ``make formal``), with every operand free and thermal
operands limited to temperature codes as the loop issues them. The moves
flag, ``in_package``, ``in_thermal`` and ``kp`` are free as well, so the
proof covers the moves bound of the package, the rails and the cores and
the lead bound of the rails. It checks that every new integrator lies
within ``[0, top[s]]``, that it takes the value of the rule of *PI
arithmetic* wherever the rule sets or holds it, and that a step toward the
range is never blocked. The bound checker ``msk_cap_pi_chk`` asserts the
same rules in every simulation.

On the harness as it was before the lead bound was added, the proof failed
on a copy with the blocking rule of the planted fault of the design review
(a step dropped whenever the scope is saturated or floored), on a copy
without the priced-sum bound, on a copy that only clamps a saturated
integrator to its priced sum, on a copy without the moves bound of rails
and cores and on a copy whose package runs the ordinary rule within an
eighth of its set point.

The bound over several periods is proved for one controller by ``cap_floor``
in ``make formal``. Its harness keeps the integrator and the ``high`` and
``low`` flags of one package or rail scope as the loop does and feeds
``msk_cap_pi`` one step at a time, one step standing for one period, so any
state that free steps reach can be the start. From then on every step has
an error of at least ``E``, a ``ki`` of at least ``ki_min``, no saturated
flag, a max above a level ``F`` and a priced sum of at least ``F``, while
``kp``, the floored flag and the choice of package or rail stay free. The
moves flag is held clear, so a rail with a nonzero ``kp`` is bounded by its
lead bound. A ghost counter of these steps shows that the output rises
above ``F`` within ``K = 1 + ceil((F + 1) / S)`` steps, where
``S = (ki_min * E) >>> 8``. The extra step is the one that a ``high`` flag
left by an output at max can block. Task ``positive`` proves ``K = 2`` for
leaving 0 (``ki_min`` 1, ``E`` 256 codes, ``F`` 0) and task ``gap`` proves
``K = 4`` (``ki_min`` 32, ``E`` 2048 codes, ``F`` 767 codes), both by
k-induction at depth 12 with smtbmc and bitwuzla. Their cover tasks reach
``K - 1`` steps still at or below ``F``, so neither bound can be lowered.
Thermal scopes and the loop's scope order and period timer are not part of
the proof.

Loop model
----------

The package loop can be designed from three facts, which hold while the
package is neither saturated nor floored.

Gain. The allocator spends the grant ``u`` on levels whose price is what the
estimator then measures at those levels (see *Price* in the chapter *Budget
allocator*). The price falls short of the grant by less than the cheapest
raise left, so the gain from grant to measured power is 1. A core that
stops its clock for part of every window is the exception. It is priced at
its energy per clock with the clock running (see the chapter *Power
estimator*), so its share of the gain is its clock duty, and the integrator
makes up the difference.

Delay. The predictor adds to each estimate the change from the window's
levels to the targets committed since, priced in the same way, so
``pkg_power + d_pkg`` is the price of the latest committed targets. The
window's term is priced at the window's frequency, rail scale and average
voltage, because the rail slews after a core is lowered and before it is
raised, so the closing levels' table voltage is not the voltage of the
window. The window's frequency counts a cycle with the core's clock stopped
at the level in force, because the energy per clock counts only the cycles in
which the clock ran, and the target term must assume the same duty. The allocation of period n commits its targets within 200 cycles of
``budget.valid``, and they enter the measurement of the first period start
that follows a predictor run after that commit. In the small build this is
always the start of period n+1. In the large build it is period n+1 when an
estimate is committed between the allocation's commit and about 40 cycles
before the next start, and n+2 otherwise, so the delay alternates between
one and two periods. This holds only if the predictor delta is 0 in every
window through which the levels held and each rail stayed at its table
voltage, whatever part of the window a core's clock was stopped, so the first
such window after the last change clears it. A
standing delta is an offset on the measurement and holds the package off its
limit by the same amount. The test ``cap_pred_price`` (``make test``) drives
the allocator's price pipeline with 6,000 steady windows, each priced both as
a window and as its level, which must give the same price, and with 12,000
windows at any frequency, scale and voltage, which must match the price
formulas of the chapter *Budget allocator*. It then runs the estimator's
frequency sums over 200 pairs of windows in which eight cores hold a level
with their clocks stopped for a random part of each window (the first core
for the second half, at level 2), and prices each such core both as its
window and as its level, which must again give the same price.

Resolution. The price moves in steps of one level of one core. A raise that
leaves the rail's voltage where it is costs the frequency step alone, and one
that lifts the rail costs the voltage step of every core on it. With the
op-point table of the top-level testbench, a raise from level 13 to 14 costs
about 0.1 W when the rail already sits at level 14, and about 1 W when it
lifts a rail of eight cores. 1% of the cap is 0.30 W at the small build's
high settling cap (30.4 W) and 1.7 W at the large build's (168 W). A
rail lift alone is therefore more than 1% of the small build's cap, and the
loop holds 1% there through the raises that follow a lift at the frequency
step alone.

With ``y[n] = u[n - d]``, ``e[n] = L - y[n]`` and the PI law of *PI
arithmetic* with gains ``kp`` and ``ki`` as fractions (code / 256), the closed
loop has the characteristic polynomial

.. code-block:: none

   (z - 1) z^d + (kp + ki) z - kp

and it is stable when every root lies inside the unit circle. The largest
root magnitude ``rho`` sets the settling: an error shrinks by about ``rho``
per period, so a 30% step comes within 1% after about
``ln(0.033) / ln(rho)`` periods.

=====================  ==========  ==========  ==========  =====================
``kp``, ``ki``         rho, d = 1  rho, d = 2  rho, d = 3  30% step within 1%
=====================  ==========  ==========  ==========  =====================
0.125, 0.125           0.89        0.88        0.86        32 periods
0.125, 0.25            0.78        0.72        0.64        16 periods
0, 0.25                0.75        0.50        0.77        14 periods
0, 0.5                 0.50        0.71        0.94        11 periods, 6% over
=====================  ==========  ==========  ==========  =====================

The settling column comes from stepping the model with the delay drawn at
random from 1 and 2 in every period, 300 sequences, steps of +30% and -30%.
With ``kp`` at 0.125 the loop is stable for ``ki`` below 1.74 at a delay of
one period, below 0.98 at two and below 0.63 at three. A third period of delay
appears when the sequencer takes longer than about 200 cycles or the
predictor misses a commit.

Recommended gains
-----------------

The package gains below leave a factor of about 4 to the stability limit at
the model's delay of two periods and 2.5 at three, settle the model in 16
periods with no overshoot, and leave the rest of the 40 periods to the
estimator's noise and the price resolution. The proportional term adds
damping at the longer delays, where a pure integral gain of the same speed
would ring. The rail and thermal gains are those of the settling tests.

==================  ==============  ===============  ========================
Register            ``KP``          ``KI``           Value written
==================  ==============  ===============  ========================
``CAP_PKG_GAIN``    0.125 (0x0020)  0.25 (0x0040)    ``0x0040_0020``
``CAP_RAIL_GAIN``   0.25 (0x0040)   0.5 (0x0080)     ``0x0080_0040``
``CAP_THERM_GAIN``  0.25 (0x0040)   0.5 (0x0080)     ``0x0080_0040``
==================  ==============  ===============  ========================

The gains reset to 0, and with both gains 0 every integrator stays at its max
whatever the allocator's flags and priced sums, so the grant never leaves
``pkg_max``. Write the gains first, then the limits
(``CAP_PKG_LIMIT``, ``CAP_RAIL_LIMIT[r]``, ``CAP_THERM_LIMIT``) and the
output tops (``CAP_PKG_MAX``, ``CAP_RAIL_MAX``, ``CAP_CORE_MAX``), and set
``CTRL.LOOP_EN`` last. Set ``CAP_PKG_MAX`` close to the package's uncapped
power. The first period after the enable starts every integrator at its max.
A saturated scope's integrator then goes to its priced sum (see
*Anti-windup*), and any other comes down by only ``(ki_pkg * e) >>> 8`` per
period, for example about 2.25 W per period with ``ki_pkg = 0.25`` and the
package 9 W above its limit. A package limit below the sum of the floor
prices floors the cores and raises ``pkg_floored`` whatever the gains, and
the loop leaves the floor as *Recovery from the floor* states.

The settling tests (``top_settle_*``) run with these gains and print the
settling time, overshoot and final error of every step. The model holds only
while the allocation prices close to the grant. Power and Gradient move a
limited number of cores per period. While their moves are used up the
integrator is bounded as *Anti-windup* states, and once the grant limits the
moves the model applies again. An allocation whose price jumps by more than
1% of the cap between nearby grants adds a limit cycle that the model does
not cover, and a smaller ``ki`` then gives less overshoot.

Enable and start values
-----------------------

While ``loop_en`` is 0 the controllers do not run. In the first period after
``loop_en`` rises, every integrator starts at its scope's max (as latched at
that start) and ``high`` and ``low`` read 0, so the first periods never
starve the cores. An integrator that rises above max in that period is
clamped back to it. From the second period on, the integrators and flags of
the previous period are used. Note that a first period dropped because
``loop_en`` fell does not count, and the next enable starts from max again.

Loop delay
----------

A result takes effect in a committed estimate only after the steps below.
The numbers count from the start cycle T of the period that produced it.

=========================================  ===========================================
Step                                       Cycles
=========================================  ===========================================
Capping result (large build)               83
Allocation                                 at most 200
Sequencing                                 regulator slew and settle, clock relock
Rest of the window in which it acts        at most 255
The first whole window at the new level    256
Estimate commit after the window close     at most 160
=========================================  ===========================================

Without sequencing time this is 954 cycles, a little over two periods. An
estimate is measured at the first period start after its commit. With
sequencing under about 200 cycles, the window in which the change acts is
therefore measured two periods later, and the first whole window at the new
level three periods later. For the package and rail scopes, the allocator's predictor terms add
the change from the levels in force during the estimated window to the
targets already committed. The measurement then reflects the committed
targets from the next period on, and the delay drops out of the loop. The
thermal scopes have no predictor, because core temperatures change far more
slowly than a period.

Pipeline
--------

The stages below fix the timing of results, so they are listed for reference.
Each stage holds at most one carry-propagate add or one compare-select. The
32-bit adds of stages 1, 6 and 8 are split into two 16-bit halves that are
added side by side, and the carry out of the lower half selects the upper sum,
because a 32-bit ripple adder does not fit the cycle at the slow corner.
Stage 1 also adds an eighth of the priced sum to the priced sum for the
rail's lead bound, in a 31-bit add that is not split. Each multiply takes
one 8-bit quarter of the 32-bit error and one 8-bit half of a gain, so
every product is at most 9 x 9 bits. Stage 3 adds the four products
of each error half by two levels of full adders and one such split add.
Stage 5 saturates p and step to
the 31-bit signed range. This never changes a result, because max is below
2^30 and every clamp that follows is to [0, max].

Scope s enters in issue slot i, where rail r has slot r, core c has slot
``NUM_RAILS + c`` and the package has slot ``NUM_SCOPES - 1``.

=====  ===========================================================
Stage  Work in cycle ``T + 1 + i + stage`` for the scope of slot i
=====  ===========================================================
0      select the scope's latched operands, the set point for the package
1      error, integrator ceiling of the scope, the rail's priced sum
       plus an eighth
2      sixteen partial products, error quarters times gain halves,
       integrator and ceiling set to max if ``kp`` and ``ki`` are 0,
       the package's set-point ceiling, the rail's lead ceiling
3      add the partial products of each error half
4      join the halves, scale to budget units
5      saturate p and step, drop a blocked step, start a saturated
       scope with a step of at least 0 from its ceiling
6      add the step to the integrator
7      clamp the integrator
8      write the integrator back, add the proportional term
9      clamp the output, write the result and flags
=====  ===========================================================
