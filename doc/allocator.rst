Budget allocator
================

The budget allocator turns the capping loop's budgets into a target level and
a budget for every core, once per control period. Only the equal-share policy
(``POLICY_EQUAL``) is built. It follows the Greedy policy of *Power Emulation
and DVFS for Smart-Card Multiprocessors*, section 5.3.4, made per core: the
package grant above the cores' floor prices is shared equally among the cores
that can still be raised, each share is clamped by the core's thermal budget
and its rail's budget, and each budget is mapped to the highest level whose
predicted price fits.

Every core on a rail runs at the rail's voltage, which is the minimum voltage
of the highest level on the rail. Prices are therefore always taken at a rail
voltage, never at a core's own level alone. The allocator works in two parts.
Grant-independent work (activity per unit frequency and the per-level voltage
tables) starts when the estimate bank commits. The grant-dependent passes start
on ``budget.valid`` and end with a one-cycle ``target.valid``.

Interfaces
----------

=====================  ==============  ===========================================================
Interface              Modport         Signals used
=====================  ==============  ===========================================================
``msk_cfg_if``         ``alloc``       ``level_freq``, ``level_freq_inv``, ``leak_grid``, ``op_vmin``, ``wake_activity``, ``min_activity``, ``sw_floor``, ``sw_ceiling``
``msk_est_if``         ``consumer``    ``window_done``, ``activity``, ``level``, ``gated``, ``rail_recip``
``msk_temp_if``        ``consumer``    ``temp``
``msk_budget_if``      ``allocator``   capping result in, floored and saturated flags and predictor out
``msk_opstate_if``     ``consumer``    ``committed``, ``ceiling``, ``core_fault``, ``rail_fault``
``msk_cap_if`` (x3)    ``consumer``    thermal, droop and idle caps
``msk_target_if``      ``allocator``   ``valid``, ``level``, ``budget``, ``reason``
``msk_status_if``      ``alloc``       ``targets_valid`` (same strobe as ``target.valid``)
=====================  ==============  ===========================================================

``cfg.policy`` and ``cfg.loop_en`` are not used. The register block refuses
every policy other than ``POLICY_EQUAL``. The idle interface is connected for
the later policies and is not used by this one.

Algorithm
---------

This section fixes every result to the bit. Shifts are floor shifts of
non-negative values, ``>>>`` is an arithmetic (floor) shift of a signed value,
``sat(x, n)`` is ``min(x, 2^n - 1)`` and ``r(c) = c / 8`` is the rail of core
``c``. Levels run from 0 to 15.

Grant-independent work
~~~~~~~~~~~~~~~~~~~~~~

On every ``est.window_done`` the allocator computes, from the committed bank
and the configuration in that cycle:

.. code-block:: none

   a[c]    = wake_activity                               if gated[c] or activity[c] < min_activity
           = sat((activity[c] * level_freq_inv[level[c]]) >> 15, 24)   otherwise
   v[k]    = op_vmin[k] * 200                            rail codes, k = 0..15
   s[k]    = (v[k] * v[k]) >> 16                         UQ2.14, (v / Vref)^2
   vl[k]   = min(max(v[k], 0x4000), 0xBFFF) - 0x4000
   vi[k]   = vl[k][14:12],  vf[k] = vl[k][11:0]

``a[c]`` is the core's activity term per core clock per PMU cycle (2^-16 W at
Vref). ``wake_activity`` is given in that same unit, and ``min_activity`` is
compared with the raw activity term. ``level_freq``, the leakage grid and the
voltage tables are copied at the same time and used until the next commit.
Before the first commit every table is zero, so every price is zero.

Price
~~~~~

The price of core ``c`` at level ``l`` on a rail at the voltage of level ``k``
(``k >= l``), with ``T`` the core's temperature latched at ``budget.valid``:

.. code-block:: none

   fs      = (level_freq[l] * s[k]) >> 14                UQ6.12
   dyn     = (a[c] * fs) >> 12
   ti, tf  = T[9:7], T[6:0]
   Lij     = leak_grid[(vi[k] + i) * 9 + (ti + j)]       i, j in {0, 1}
   La      = L00 + (((L10 - L00) * vf[k]) >>> 12)
   Lb      = L01 + (((L11 - L01) * vf[k]) >>> 12)
   Lvt     = La  + (((Lb  - La)  * tf) >>> 7)
   P(c, l, k) = sat(dyn + (Lvt << 4), 24)                2^-16 W

The leakage term is the estimator's interpolation with the rail voltage
``v[k]`` and a fully powered core, so a core priced at the levels and voltage
of its last window costs what the estimator measured, apart from rounding.

Limits of each core
~~~~~~~~~~~~~~~~~~~

Caps, software floors and ceilings are latched at ``budget.valid``, with the
grant, the rail budgets, the thermal budgets and the temperatures.

.. code-block:: none

   ce[c]   = min(sw_ceiling[c], thermal_cap[c], droop_cap[c], idle_cap[c])
   fl[c]   = min(sw_floor[c], ce[c])                     caps win over floors
   flt[c]  = ceiling[c] if core_fault[c] or rail_fault[r(c)], else 0    (opstate)
   kf[r]   = max over the rail's cores of max(fl[c], flt[c])
   act[c]  = ce[c] > fl[c]

``kf[r]`` is the voltage the rail must keep whatever the allocation. A faulted
core or rail is charged the voltage of its tracked level, because the device
may really be there.

Floor prices and budgets
~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: none

   fp[c]   = P(c, fl[c], kf[r])
   F       = sum of fp over all cores;      F[r] = sum of fp over the rail
   n       = count of act over all cores;   n[r] = count of act over the rail
   q(x, m) = (x * recip[m]) >> 17,  recip[m] = floor(2^17 / m),  q(x, 0) = 0

   pkg limit   Lp[c] = fp[c] + (act[c] ? q(G - F, n) : 0)             if F <= G
                     = min(fp[c], G >> log2(NUM_CORES))                if F > G
   rail limit  Lr[c] = fp[c] + (act[c] ? q(RB[r] - F[r], n[r]) : 0)   if F[r] <= RB[r]
                     = min(fp[c], RB[r] >> 3)                          if F[r] > RB[r]
   B[c]        = min(sat(Lp[c], 24), sat(Lr[c], 24), TB[c])

``G`` is ``budget.pkg_grant``, ``RB[r]`` is ``budget.rail_budget[r]`` and
``TB[c]`` is ``budget.thermal_budget[c]``. Because ``recip`` rounds down, the
shares of a scope never add up to more than its remainder. The binding limit
of ``B[c]`` is the smallest of ``TB``, ``Lr`` and ``Lp``, and a tie goes to the
narrower scope (thermal, then rail, then package).

Levels
~~~~~~

Each core's level is found twice by the same two-step search, once at its own
voltage and once at its rail's planned voltage. Each step prices three
candidates at once. For a bound ``hi`` and a price function ``price(l)``:

.. code-block:: none

   lo = fl[c]
   for stride in 4, 1:
       next = lo
       for j in 1, 2, 3:
           if lo + stride * j <= hi and price(lo + stride * j) <= B[c]:
               next = lo + stride * j
       lo = next
   result lo

1. Own voltage: ``m[c]`` is the search with ``hi = ce[c]`` and
   ``price(l) = P(c, l, max(l, kf[r]))``.
2. Rail voltage: ``k[r] = max(kf[r], max over the rail of m[c])``.
3. Rail level: ``l[c]`` is the search with ``hi = min(ce[c], k[r])`` and
   ``price(l) = P(c, l, k[r])``.

The search returns the highest fitting level when prices rise with level,
which holds when ``level_freq``, ``op_vmin`` and the leakage grid's voltage axis
are non-decreasing. A core whose level sets its rail's voltage keeps it, and
the other cores of the rail are then priced at that voltage.

Fill pass
~~~~~~~~~

The fill pass spends what the rounding down left. It runs ``FILL_ROUNDS`` = 2
rounds, and each round raises a core by at most one level. A raise can lift its
rail's voltage, and it is then charged the voltage step on every core of the
rail. The levels start at ``L[c] = l[c]`` and the rail voltages at ``K[r] =
k[r]``. Each round computes:

.. code-block:: none

   p[c]    = P(c, L[c], K[r])
   pu[c]   = P(c, L'[c], max(L'[c], K[r])),    L'[c] = min(L[c] + 1, 15)
   pv[c]   = P(c, L[c], min(K[r] + 1, 15))
   du[c]   = max(pu[c] - p[c], 0),   dv[c] = max(pv[c] - p[c], 0)
   V[r]    = sum over the rail of dv

   lift[c] = L[c] == K[r]
   up[c]   = L[c] < ce[c] and pu[c] <= TB[c]
   free[r] = some core of the rail has up and not lift
   vok[r]  = every core of the rail has pv <= TB
   el[c]   = up[c] and (not lift[c] or (vok[r] and not free[r]))
   d[c]    = du[c] + V[r] - dv[c]     if lift[c]
           = du[c]                    otherwise

   RR[r]   = RB[r] - sum over the rail of p                 signed
   RP      = G - sum over all cores of p                    signed

The charge ``d[c]`` of a lifting raise is the core's own increase plus the
voltage step of every other core of its rail. A rail is lifted only when none
of its cores can be raised below its voltage, and at most one core of the rail
is raised in that round. The cores are then taken in rotating order. The start
index ``rot`` is 0 after reset and advances by one after every allocation,
modulo ``NUM_CORES``. It is the same in every round.

.. code-block:: none

   rail order:     the rail's cores j = 8r + ((rot + i) mod 8), i = 0..7
   ra[c]   = el[c] and (sum of d[j] over el cores of the rail up to and including c
                        in rail order) <= RR[r]
             and, where lift[c], c is the first el core of the rail in rail order
   package order:  c = (rot + i) mod NUM_CORES, i = 0..NUM_CORES-1
   acc[c]  = ra[c] and (sum of d[j] over ra cores up to and including c
                        in package order) <= RP

A core is taken only while the running sums still fit, so a raise that does
not fit stops the run for the cores after it in that order. The round ends
with:

.. code-block:: none

   lifted[r] = some core of the rail has acc and lift
   pn[c]     = pu[c] if acc[c],  else pv[c] if lifted[r],  else p[c]
   L[c]      = L[c] + acc[c]
   K[r]      = K[r] + lifted[r]

``pn[c]`` is the price of the core at its new level and rail voltage, so the
next round's ``p`` equals it. After the last round, ``level[c] = L[c]`` and
``pf[c] = pn[c]``. ``p0[c]`` is ``p[c]`` of the first round.

Budgets out
~~~~~~~~~~~

.. code-block:: none

   w[c]    = min(pf[c], B[c] + max(pf[c] - p0[c], 0), TB[c])      (24-bit saturating add)
   fb[c]   = min(TB[c], G >> log2(NUM_CORES), RB[r] >> 3)
   budget[c] = w[c]                 if sum of w <= G and sum of w over the rail <= RB[r]
             = min(w[c], fb[c])     otherwise

The last step is the output guard. It holds the budget rules for any input,
and with the equal-share budgets above it never falls back unless a scope is
floored.

Reasons and flags
~~~~~~~~~~~~~~~~~

========================  =========================================================
Output                    Value
========================  =========================================================
``reason[c]``             ``LIMIT_NONE`` if ``level[c] == ce[c]``, else ``LIMIT_FLOOR``
                          if ``level[c] == fl[c]`` and ``pf[c] > B[c]``, else the
                          binding limit of ``B[c]``
``pkg_floored``           ``F > G``
``rail_floored[r]``       ``F[r] > RB[r]``
``thermal_floored[c]``    ``fp[c] > TB[c]``
``pkg_saturated``         every core has ``level == ce`` and ``sum of pf <= G``
``rail_saturated[r]``     every core of the rail has ``level == ce`` and ``sum of pf over the rail <= RB[r]``
``thermal_saturated[c]``  ``level[c] == ce[c]`` and ``pf[c] <= TB[c]``
========================  =========================================================

The flags change in the cycle of ``target.valid`` and hold until the next one,
so a flag stays raised for as long as its condition lasts.

Predictor
~~~~~~~~~

After every commit, once ``a`` is ready, the allocator prices the change from
the window's levels to the committed targets, with the temperatures latched at
the last ``budget.valid``:

.. code-block:: none

   lw[c]   = est.level[c]
   lc[c]   = ceiling[c] if core_fault[c] or rail_fault[r(c)], else committed[c]
   kw[r], kc[r] = max over the rail of lw, lc
   D[r]    = sum over the rail of (P(c, lc[c], kc[r]) - P(c, lw[c], kw[r]))
   pkg_pred_delta     = sum over rails of D[r]
   rail_pred_delta[r] = sign(D[r]) * sat((|D[r]| * rail_recip[r]) >> 20, 27)     2^-16 A

``pred_valid`` is a one-cycle strobe in the cycle the deltas change.

Schedule and latency
--------------------

The allocator runs one job at a time: the commit work (``NUM_RAILS`` + 3
cycles), an allocation, or the predictor. A pending commit is served first,
then a pending allocation, then the predictor. An allocation therefore uses
``a`` from the latest commit that arrived before it started. A capping result
that arrives while the predictor runs stops it, and the predictor starts again
after the allocation, with the temperatures that the allocation latched.

Prices come from 24 price pipelines (three candidates for each of the eight
cores of one rail) with a latency of 8 cycles. Each pass over the cores issues
one rail per cycle. The sums over cores are pipelined adder trees with one
adder level per cycle, and the fill pass uses pipelined prefix sums, so no
cycle holds more than one carry-propagate add or one compare-select. A fill
round is one pricing pass and one selection.

The latency from ``budget.valid`` to ``target.valid``, measured in the unit
testbench by ``make test`` (``alloc_large`` and ``alloc_small``), is given
below.

===============================================  ===========  ===========
Case                                             Large build  Small build
===============================================  ===========  ===========
Allocator idle at ``budget.valid``               172 cycles   130 cycles
Longest seen, commit work or predictor running   183 cycles   135 cycles
Requirement                                      200 cycles   200 cycles
===============================================  ===========  ===========

A new ``budget.valid`` must not arrive before the previous ``target.valid``.
The control period of 450 cycles guarantees this, and the bound checker
asserts it.

The predictor's deltas for a commit are published by ``pred_valid`` at most
241 cycles (large build) or 177 cycles (small build) after the commit's
``est.window_done``. The steps of the schedule that set this bound are given
below.

================================================================  ===========  ===========
Step                                                              Large build  Small build
================================================================  ===========  ===========
Commit work, ``NUM_RAILS + 3``                                    11 cycles    5 cycles
Allocation, from its first cycle to its last                      169 cycles   127 cycles
Predictor run, ``NUM_RAILS + 8 + log2(NUM_CORES) + 6``            28 cycles    20 cycles
``pred_valid`` after ``window_done``, allocator idle              42 cycles    28 cycles
Bound on ``pred_valid`` after ``window_done``                     241 cycles   177 cycles
================================================================  ===========  ===========

These step lengths reproduce every ``pred_valid`` of the top-level tests to
the cycle (see below).

With the allocator idle, the commit work starts two cycles after
``window_done``, the predictor one cycle after the commit work, and
``pred_valid`` follows the predictor's last cycle. The longest case is a
capping result in the last cycle of the predictor run. The run is dropped,
the allocation starts two cycles after ``budget.valid``, and the predictor
runs again one cycle after the allocation, so ``pred_valid`` comes
``5 + (NUM_RAILS + 3) + 2 x 28 + 169`` cycles after ``window_done`` in the
large build (``5 + 5 + 2 x 20 + 127`` in the small one). A commit that
arrives as an allocation starts waits for it, and its deltas come after 211
or 155 cycles.
No second capping result can stop the predictor again, because results are
450 cycles apart while the loop runs, and the bound is shorter than the 256
cycles between commits, so every commit's deltas are published before the
next commit. If you clear and set ``LOOP_EN`` again, the first result after
the enable can come sooner than 450 cycles after the last one, and each
such result can add one allocation to the bound.

``top_control`` in ``make test`` runs this schedule on the commits and
capping results of every top-level test it reads, fails on any
``pred_valid`` that the schedule does not give in the same cycle, and
reports the latest one after its commit. In the tests on its line that
latest ``pred_valid`` came 241 cycles (large build) and 177 cycles (small
build) after its commit, so both builds reach the bound.

Limitations
-----------

Two fill rounds fit the latency budget at the large build, so a core gains at
most two levels from the fill pass. With equally busy cores, the first round
lifts one core per rail and the second raises the other cores of a lifted rail
to the new voltage, while the package and rail budgets allow it.

A lifting raise is accepted only where its whole charge fits, so the last
voltage step of a rail can stay unspent. With sixteen equal cores at level 8
and a grant of 32.56 W in the small build, a lift of one rail costs about 3.5%
of the package. A final pass that takes one lift above the grant and then
lowers other cores, within their floors, until every budget holds again could
come nearer the grant. It needs at least one more pricing pass and selection
(about 40 cycles), which does not fit the 200 cycles at the large build, so it
is not built.

Budgets are shared equally, and the share of a core at its ceiling or at its
thermal budget is passed on only through the fill rounds, one level per round.
When a few busy cores share rails with many idle ones, much of the grant can
stay unspent, and the capping loop sees the lower power and raises the grant in
later periods. In the unit case with one busy core per rail, the busy cores
stop at their thermal budgets of 3.5 W. Without thermal budgets, each of them
would need about twelve more levels, and so twelve rounds, to spend the grant.

A core that sets its rail's voltage keeps it, even where a lower voltage would
let more of the rail's cores run faster. A core left at its floor on such a
rail can then be priced above its budget. Its reason is ``LIMIT_FLOOR``, but no
floored flag is raised, because the flags compare floor prices at the rail's
floor voltage.

Spending of the grant
---------------------

The table gives the sum of the final prices ``pf`` against the grant in three
of the unit cases, from the reference model, as ``alloc_cases`` prints them in
``make test``.

===============================================  ======================  ======================
Case                                             Large build             Small build
===============================================  ======================  ======================
Equal activity, grant 2 W per core               127.98 W of 128 W       31.85 W of 32 W
One busy core per rail, thermal budget 3.5 W     55.45 W of 128 W        13.81 W of 32 W
Equal cores at level 8, grant 2.035 W per core   130.24 W of 130.24 W    32.45 W of 32.56 W
===============================================  ======================  ======================

Verification
------------

The unit tests in ``dv/unit/alloc`` drive the interfaces directly and compare
every target, budget, reason, flag and predictor delta with a Python model
written from this chapter. The cases cover equal and unequal activity, a grant
below the floor sum, a rail budget and a thermal budget below the floor, idle
and gated cores, faulted cores and rails in the predictor, a busy core among
idle ones on each rail, the equal-core granularity case, random cases, and
capping results that arrive while the commit work or the predictor runs, and
a rail budget exactly at its floor sum, which is not floored. Both builds pass
bit-exactly. A reset test (``alloc_reset_small`` and ``alloc_reset_large``)
checks for 100 cycles after reset that ``target.valid`` stays low, that every
level and budget and the package and rail floored flags read 0, and that
every reason is ``LIMIT_NONE``.

The bound checker asserts on every ``target.valid`` that the budgets fit the
grant, every rail budget and every thermal budget, that every level lies
between its effective floor and ceiling, and that the latency stays within 200
cycles. It also asserts after every fill round that a rail whose voltage was
lifted has no other raise in that round.

The budget rules are also proved for the output guard on its own, with
unconstrained proposed budgets and limits, in ``dv/formal/alloc_budget.sby``
at the small build's sizes (16 cores, 2 rails). The proof is unbounded. It
closes by k-induction at depth 2 with the bitwuzla solver in under three
minutes in ``make formal``. A sum of 16 budgets in one solver step does not finish, so the
harness adds up the published budgets in a registered tree of its own after
the guard and carries the guard's decisions and a delayed copy of the clamped
sums alongside. Helper assertions tie each guard stage, each tree level and
each delayed copy to the inputs of the same allocation, and they are proved
together with the rules. The package and rail rules are therefore checked four
and three cycles after the vector is published. The harness reads guard
signals by hierarchical name, so it must follow a rename in the guard.
