Budget allocator
================

The budget allocator turns the capping loop's budgets into a target level and
a budget for every core, once per control period. Six policies are built and
selected at run time (``CTRL.POLICY``). Equal share follows the Greedy policy
of *Power Emulation and DVFS for Smart-Card Multiprocessors*, section 5.3.4,
made per core and water-filled. Priority follows the Priority policy of
section 5.3.6, Power and Gradient the PM Power and PM Gradient policies of
section 5.3.4, and Hybrid the Greedy Voltage/Power policy of section 5.3.7.
Demand-weighted shares are this design's own.

Every policy turns the package grant into a share for each core above the
core's floor price. From there every policy runs the same passes: each share
is clamped by the core's thermal budget and its rail's budget, each budget is
mapped to the highest level whose predicted price fits, each rail's voltage
is set as high as the budgets of its cores can pay for, a fill pass spends
what the rounding down left, and a trim pass can accept one rail voltage lift
that the fill pass could not afford by lowering other cores.

Every core on a rail runs at the rail's voltage, which is the minimum voltage
of the highest level on the rail. Prices are therefore always taken at a rail
voltage, never at a core's own level alone. The price of an allocation is the
sum of every core's price at its chosen level and its rail's resulting
voltage, floor cores included, which is what the estimator then measures at
those levels. A raise that lifts a rail pays the lift of every core on it, so
the allocation's price fits the grant unless the floors alone do not. The
allocator works in two parts.
Grant-independent work starts when the estimate bank commits: activity per
unit frequency, the per-level voltage tables, and a demand pass that prices
every core at its ceiling, its floor and its present level and ranks the
cores. The grant-dependent passes start on ``budget.valid`` and end with a
one-cycle ``target.valid``.

Interfaces
----------

=====================  ==============  ===========================================================
Interface              Modport         Signals used
=====================  ==============  ===========================================================
``msk_cfg_if``         ``alloc``       ``level_freq``, ``leak_grid``, ``op_vmin``, ``wake_activity``, ``min_activity``, ``sw_floor``, ``sw_ceiling``, ``policy``, ``pol_count``, ``pol_class``
``msk_est_if``         ``consumer``    ``window_done``, ``activity``, ``act_unit``, ``power``, ``level``, ``favg``, ``gated``, ``rail_scale``, ``rail_vavg``, ``rail_recip``
``msk_temp_if``        ``consumer``    ``temp``
``msk_budget_if``      ``allocator``   capping result in, floored, saturated and moves flags, priced sums and predictor out
``msk_opstate_if``     ``consumer``    ``committed``, ``ceiling``, ``core_fault``, ``rail_fault``
``msk_cap_if`` (x3)    ``consumer``    thermal, droop and idle caps
``msk_target_if``      ``allocator``   ``valid``, ``level``, ``budget``, ``reason``
``msk_status_if``      ``alloc``       ``targets_valid`` (same strobe as ``target.valid``)
=====================  ==============  ===========================================================

``cfg.loop_en`` is not used. The idle interface is connected and not used.

Policies
--------

==========  ===================  ==========================================================================================================
``POLICY``  Name                 Share of the package remainder
==========  ===================  ==========================================================================================================
0           Equal share          water-filled: cores below the water level get their demand, the others the level
1           Priority classes     classes served in order of ``pol_class`` (class 0 first) up to their demand, water-filled within the class that runs out
2           Power                present levels held, ``pol_count`` lowest-power cores raised one level, or the highest-power cores cut one level
3           Gradient             as Power, ranked by the change of each core's power between windows, ties by power
4           Demand-weighted      in proportion to each core's demand
5           Hybrid               as equal share, and the capping loop trims the package set point (see the chapter *Capping loop*)
==========  ===================  ==========================================================================================================

The policy is latched with the capping result, so a write to ``CTRL.POLICY``
takes effect from the next ``budget.valid``. An allocation runs under the one
policy it latched, because a capping result that arrives during an allocation
restarts it (see *A capping result during an allocation*). ``pol_count`` is
latched at ``budget.valid`` too. ``pol_class`` is read by the demand pass (below), so a
class change acts on the first allocation that uses a demand bank started
after the write.

Algorithm
---------

This section fixes every result to the bit. Shifts are floor shifts of
non-negative values, ``>>>`` is an arithmetic (floor) shift of a signed value,
``sat(x, n)`` is ``min(x, 2^n - 1)``, ``pos(x)`` is ``max(x, 0)`` and
``r(c) = c / 8`` is the rail of core ``c``. Levels run from 0 to 15.

Grant-independent work
~~~~~~~~~~~~~~~~~~~~~~

On every ``est.window_done`` the allocator computes, from the committed bank
and the configuration in that cycle:

.. code-block:: none

   a[c]    = wake_activity                               if gated[c] or activity[c] < min_activity
           = act_unit[c]                                 otherwise
   v[k]    = op_vmin[k] * 200                            rail codes, k = 0..15
   s[k]    = (v[k] * v[k]) >> 16                         UQ2.14, (v / Vref)^2
   vl[k]   = min(max(v[k], 0x4000), 0xBFFF) - 0x4000
   vi[k]   = vl[k][14:12],  vf[k] = vl[k][11:0]
   wk[c]   = gated[c] or activity[c] < min_activity      priced at wake activity
   pwp[c]  = pw[c],  then  pw[c] = power[c]              window power, previous and latest

``a[c]`` is the core's activity term per core clock per PMU cycle (2^-16 W at
Vref). It is the estimator's ``act_unit``, the window's activity term over
the core's average frequency in that window (see the chapter *Power
estimator*), so a core whose level changed in mid-window or over the close is
priced at what the estimator measured per clock, and not at the frequency of
its level in the closing cycle. ``wake_activity`` is given in the unit of
``a[c]``, and ``min_activity`` is compared with the raw activity term.
``wake_activity``, ``min_activity``, ``level_freq``, the leakage grid and
``op_vmin`` are copied in the ``window_done`` cycle, and the commit work
uses only these copies. The commit work can wait behind an allocation and
start after a register write or a table swap, which then acts on the next
commit. The tables that the commit work forms replace those in use as it
runs and are used until the next commit work.
Before the first commit every table is zero, and ``pw`` and ``pwp`` are zero.
An allocation that starts before the first commit after reset gives every core
its floor ``fl[c]`` with a budget of 0 and reason ``LIMIT_NONE``, and clears
every flag, because zero prices would send every core to its ceiling.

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

The predictor also prices a core at a frequency ``f`` in place of a level.
``P(c, f, k)`` is ``P(c, l, k)`` with ``f`` taken for ``level_freq[l]``, so
only the dynamic term changes. The frequency enters the pipeline where the
level's frequency is read, and the price takes the same 8 cycles.


Limits of each core
~~~~~~~~~~~~~~~~~~~

Caps, software floors and ceilings are latched at ``budget.valid``, with the
grant, the rail budgets, the thermal budgets, the temperatures, the policy and
``N = min(pol_count, NUM_CORES)``. The rail floors ``kf`` and ``kn`` and the
active flags ``act`` are formed from these latches in the allocation's first
cycle. Every ``budget.valid`` latches, and one that arrives during an
allocation also restarts it, so every allocation reads the limits of one
capping result.

.. code-block:: none

   flt[c]  = core_fault[c] or rail_fault[r(c)]                         (opstate)
   ce[c]   = ceiling[c] if flt[c],  else min(sw_ceiling[c], thermal_cap[c], droop_cap[c], idle_cap[c])
   fl[c]   = ceiling[c] if flt[c],  else min(sw_floor[c], ce[c])         caps win over floors
   kf[r]   = max over the rail's cores of fl[c]
   kn[r]   = max over the rail's cores of (ceiling[c] if flt[c], else committed[c])
   kh[r]   = max over the rail's cores of ce[c]
   ko[r]   = max(kf[r], min(kn[r], kh[r]))   Power and Gradient, shares from the present levels
           = kf[r]                           otherwise
   act[c]  = ce[c] > fl[c]

``kf[r]`` is the voltage the rail must keep whatever the allocation, and
``ko[r]`` the voltage that the own-voltage search takes as the rail's. Under
Power and Gradient, whose shares are the prices of the present levels and
their one-level moves (the raise, the cut and the band, not the fallback to
equal share), it is the voltage of the committed levels (opstate) latched at
``budget.valid``, lowered to the highest ceiling of the rail, because no
allocation can keep the rail above that. ``ko`` is taken when the shares are
ready, so it follows the branch of the policy. A core
whose clock generator or rail has faulted is pinned at its tracked level
(opstate ``ceiling``), because the device may really be there. It is priced
there and takes no share.


Demand pass
~~~~~~~~~~~

After every commit the demand pass prices each core five times, with the
commit's ``a`` and tables and with the temperatures, limits and rail floors
latched at the last ``budget.valid`` (all zero before the first one). ``lc[c]``
and ``kc[r]`` are the predictor's committed level and committed rail level
(below).

.. code-block:: none

   K(l)    = max(l, kf[r])
   J(l)    = max(l, kf[r], kc[r])                         at the rail's present voltage
   b[c]    = min(max(lc[c], fl[c]), ce[c])                present level within the limits
   bu[c]   = min(b[c] + 1, ce[c]),   bd[c] = max(b[c] - 1, fl[c])    (b - 1 taken as 0 at 0)
   kt[r]   = max over the rail's cores of ce[c]           highest ceiling of the rail
   dm[c]   = P(c, ce[c], K(kt[r])) if act[c],  else P(c, fl[c], kf[r])      demand
   cd[c]   = ce[c]                                        ceiling the demand is priced at
   fd[c]   = P(c, fl[c], kf[r])                           floor price
   qh[c]   = P(c, b[c], J(b[c])),  qu[c] = P(c, bu[c], J(bu[c])),  qd[c] = P(c, bd[c], J(bd[c]))
   ua[c]   = act[c] and b[c] < ce[c]                      can be raised
   da[c]   = act[c] and b[c] > fl[c]                      can be cut

   h[c]    = pos(dm[c] - fd[c])                           demand above the floor
   hh[c]   = pos(qh[c] - fd[c]),  hu[c] = pos(qu[c] - fd[c]),  hd[c] = pos(qd[c] - fd[c])
   cu[c]   = pos(hu[c] - hh[c])                           cost of a raise
   sv[c]   = pos(hh[c] - hd[c])                           saving of a cut
   gr[c]   = pw[c] - pwp[c]                               signed, 25 bits
   cl[c]   = pol_class[c]                                 read when the pass starts

The demand values are 24 bits. They are only used to split the grant, and
every rule on budgets below holds whatever they are. The demand is priced at
the effective ceiling ``ce[c]``, which includes the thermal, droop and idle
caps, so a capped core asks for no more than it can draw and the rest of the
grant goes to the other cores. The demand is priced at the voltage of the
highest ceiling of the rail, because a core held low by its own ceiling runs
at the voltage that a faster core of the rail sets. Priced at its own
ceiling's voltage, such a core was given a share below its price at the
rail's voltage, and the plan drew more than the grant
(``top_mixed_rail_small``, 21.19 W against a 19.87 W grant). An inactive core
(a faulted core included) is priced at its floor, so its demand is 0.

The bank keeps ``cd[c]``, the ceiling that the demand was priced at. A core
whose ceiling has risen since then is marked at the allocation and takes the
water level (see *Ceiling changes between periods*).

Demand scan
~~~~~~~~~~~

The scan turns the demand pass into keys that need one compare per core after
the grant. Four orders rank the cores, each by a key compared left to right,
with ``gr`` compared as a signed value and ``not`` giving 1 for false:

===================  ===============================================
Order                Key of core ``c``, ascending
===================  ===============================================
power raise          ``(not ua[c], pw[c], c)``
power cut            ``(da[c], pw[c], c)``
gradient raise       ``(not ua[c], gr[c], pw[c], c)``
gradient cut         ``(da[c], gr[c], pw[c], c)``
===================  ===============================================

Cores that can be raised come first in a raise order, lowest power first.
Cores that can be cut come last in a cut order, highest power last.

.. code-block:: none

   mn(j, c)   = min(h[j], h[c])
   ek[c]      = sum over all j of mn(j, c)                                  equal key
   qk[c]      = sum over j with cl[j] < cl[c] of h[j]
              + sum over j with cl[j] = cl[c] of mn(j, c)                   priority key
   rk[c]      = sum over j on rail r(c) of mn(j, c)                         rail key
   np[c]      = count of j before c in the power raise order
   nq[c]      = count of j before c in the power cut order
   ng[c]      = count of j before c in the gradient raise order
   nh[c]      = count of j before c in the gradient cut order
   uk[c]      = sum of cu[j] over j = c or before c in the power raise order
   gk[c]      = sum of cu[j] over j = c or before c in the gradient raise order
   vq[c]      = sum of sv[j] over j after c in the power cut order
   vh[c]      = sum of sv[j] over j after c in the gradient cut order
   H          = sum of h,   HH = sum of hh
   HR[r]      = sum of hh over the rail's cores                             held rail sum
   nl[c]      = ua[c] and J(bu[c]) = J(b[c])                                raise lifts no rail
   mc         = min of cu[c] over cores with nl[c],  2^24 - 1 if none       cheapest such raise
   y          = recip(H)

Keys and sums are 30 bits, ``HR`` is 27 bits and ``mc`` 24 bits. The key of a core grows with its demand (within its
class, for ``qk``), so the cores whose key is at most a remainder are exactly
the cores below the water level of that remainder.

``recip(H)`` is a table seed and two Newton steps. For ``H > 0``, with
``n = floor(log2(H))``:

.. code-block:: none

   m   = H << (29 - n)                         30 bits, bit 29 set
   x   = (m >> 14) + 1                         17 bits
   y0  = floor(2^22 / (33 + m[28:24]))         32-entry table
   p   = ((x * y) >> 16) + 1,   y' = (y * (2^17 - p)) >> 16      applied twice
   recip(H) = (y2, n),   recip(0) = (0, 0)

Both rounding steps round toward a smaller ``y``, so ``y2 <= 2^46 / m`` for
every ``m``, which an exhaustive run over the 2^15 values of ``m >> 14``
confirms (``alloc_cases`` in ``make test``). ``y2`` is within 6 codes of that
bound.

The scan runs on its own hardware after the demand pass and writes a shadow
bank: ``h``, ``hh``, ``hu``, ``sv``, ``ua``, ``da``, ``cl``, ``cd``, every
key and rank, ``H``, ``HH``, ``HR``, ``mc`` and ``recip(H)``. The shadow bank becomes the bank in force
in the first cycle, once the scan has ended, in which ``budget.valid`` is low
and no allocation is pending or running. An allocation reads only the bank in
force, so it uses the bank in force in the cycle of its ``budget.valid``.
After reset the bank in force is zero, which gives every core a share of 0
until the first scan ends.

Floor prices
~~~~~~~~~~~~

.. code-block:: none

   fp[c]   = P(c, fl[c], kf[r])
   F       = sum of fp over all cores;      F[r] = sum of fp over the rail
   R       = G - F;                          Q[r] = RB[r] - F[r]
   q(x, m) = (x * recip[m]) >> 17,  recip[m] = floor(2^17 / m),  q(x, 0) = 0

``G`` is ``budget.pkg_grant``, ``RB[r]`` is ``budget.rail_budget[r]`` and
``TB[c]`` is ``budget.thermal_budget[c]``. The package is floored when
``F > G`` and a rail when ``F[r] > RB[r]``.

Shares
~~~~~~

Each policy gives every core a share ``sh[c]`` of the package remainder
``R``. An inactive core (``act[c]`` low) gets a share of 0 under every
policy. Every share rule below keeps the sum of the shares at or below ``R``.
``ce`` is latched at ``budget.valid`` and ``cd`` comes from the bank in
force:

.. code-block:: none

   cr[c]   = act[c] and ce[c] > cd[c] and POLICY is 0 or 5      ceiling rose since the demand pass

Equal share and Hybrid water-fill the demands:

.. code-block:: none

   sat[c]  = ek[c] <= R  and not cr[c]
   S       = sum of h[c] over active cores with sat[c]
   n       = count of active cores without sat[c]
   wl      = q(R - S, n)
   sh[c]   = h[c] if sat[c],  else wl if cr[c],  else min(h[c], wl)

A core with ``cr`` takes the water level whatever its stale demand says. The
sum still fits ``R``, because ``S`` is at most the key of the largest
``sat`` core, which is at most ``R``, and at most ``n`` cores share ``R - S``.

Priority water-fills the class that runs out, and gives later classes
nothing:

.. code-block:: none

   sat[c]  = qk[c] <= R
   p*      = lowest cl[c] over active cores without sat[c]  (none if every active core has sat)
   S       = sum of h[c] over active cores with sat[c]
   n       = count of active cores without sat[c] and with cl[c] = p*
   wl      = q(R - S, n)
   sh[c]   = h[c] if sat[c],  else min(h[c], wl) if cl[c] = p*,  else 0

Demand-weighted scales every demand by one ratio. With ``recip(H) = (y, n)``:

.. code-block:: none

   rho     = (min(R, H) * y) >> (n + 1)              UQ1.16, at most 2^16
   sh[c]   = (h[c] * rho) >> 16

Power and Gradient hold the present levels and move at most ``N`` cores. Power
uses ``np``, ``nq``, ``uk`` and ``vq``, Gradient uses ``ng``, ``nh``, ``gk`` and ``vh`` in
their place. Both move no core while every budget holds at the present levels
and the unspent grant is below the cheapest raise that lifts no rail:

.. code-block:: none

   band    = HH <= R  and  R - HH < mc
             and  HR[r] <= Q[r] for every rail
             and  (hh[c] = 0  or  fp[c] + hh[c] <= TB[c]) for every core
   raise:  if HH <= R
             ru[c]  = ua[c]  and  np[c] < N  and  uk[c] <= R - HH  and  not band
             sh[c]  = hu[c] if ru[c], else hh[c]
   cut:    if HH > R
             cut[c] = da[c]  and  nq[c] >= NUM_CORES - N  and  vq[c] < HH - R
             TS     = sum of sv[c] over cut cores
             sh[c]  = hh[c] - sv[c] if cut[c], else hh[c]         if HH - TS <= R
             sh[c]  = the equal share above                        otherwise

The raised cores are the first ones in the order whose raises still fit, so
``N`` is an upper bound. The cut takes the cores from the top of the cut
order, highest power first, only until their savings cover the excess of
the held prices over the remainder, so ``N`` is an upper bound there too.
Cutting all ``N`` at once turned an excess of a few tenths of a watt into a
cut of every core by one level when ``N`` is near ``NUM_CORES``, and the
next raise put them back, a limit cycle of 5% to 15% of the package. A cut
that still leaves the held cores above the remainder falls back to equal
share for that period.

Inside the band every share is ``hh[c]``, and the fill and trim passes still
run on the levels that it gives. A band of one level step would be wider than
the 1% settling band, because one rail lift is about 3.5% of the package in
the small build, so the band ends at the cheapest raise that lifts no rail. A
core held at level 0 of a rail costs nothing to test (``hh = 0``), and every
exceeded package, rail or thermal budget ends the band, so that the cut or
the clamp of the budget moves the cores.

Rail water level and core budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each rail's remainder is water-filled among its cores, under every policy:

.. code-block:: none

   rs[c]   = rk[c] <= Q[r]  and not cr[c]
   S[r]    = sum of h[c] over active cores of the rail with rs[c]
   n[r]    = count of active cores of the rail without rs[c]
   wr[r]   = q(Q[r] - S[r], n[r])
   rw[c]   = h[c] if rs[c], else wr[r] if cr[c], else min(h[c], wr[r])
   rh[c]   = max(rw[c], hh[c]) if act[c], else 0          Power and Gradient inside the band
           = rw[c] if act[c], else 0                      otherwise

   pkg limit   Lp[c] = fp[c] + sh[c]                      if F <= G
                     = min(fp[c], G >> log2(NUM_CORES))    if F > G
   rail limit  Lr[c] = fp[c] + rh[c]                      if F[r] <= RB[r]
                     = min(fp[c], RB[r] >> 3)              if F[r] > RB[r]
   B[c]        = min(sat(Lp[c], 24), sat(Lr[c], 24), TB[c])

Inside the band no rail share is below the held share. The water level
fills on demand, and a core held above the rail's water level would
otherwise be cut below its present level while every budget holds. The sum
of ``rh`` over a rail can then exceed ``Q[r]``, but every share is ``hh[c]``
inside the band, so ``B[c] <= fp[c] + hh[c]``, and the band holds only while
``HR[r] <= Q[r]``, so the rail's budgets still fit ``RB[r]``. A core whose
water level is at or above its held share keeps the package as its binding
limit. Outside the band every policy takes ``rw``.

The binding limit of ``B[c]`` is the smallest of ``TB``, ``Lr`` and ``Lp``, and
a tie goes to the narrower scope (thermal, then rail, then package).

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
   ``price(l) = P(c, l, max(l, ko[r]))``.
2. Planned voltage: ``kp[r] = max(kf[r], max of m[c] over the rail's cores
   that set it)``. A core sets its rail's voltage unless it is priced at
   ``wake_activity`` (``wk[c]``, gated or below ``min_activity`` in its last
   window). Where every core of the rail is priced at ``wake_activity``, they
   all set it.
3. Rail voltage: ``k[r]`` is the same search over rail levels, with ``lo =
   kf[r]``, ``hi = kp[r]``, and a candidate ``k`` taken when the rail fits
   it:

   .. code-block:: none

      tf[c]    = fp[c] > TB[c]                   thermally floored
      BR[r]    = sum over the rail of max(B[c], fp[c])
      E        = pos(G - sum over all rails of BR) >> log2(NUM_RAILS)
      A[r]     = min(E, pos(RB[r] - BR[r]))
      a        = min(m[c], k)
      pick(c, k) = (a, P(c, a, k))              if P(c, a, k) <= B[c] or a <= fl[c]
                 = (a - 1, P(c, a - 1, k))      otherwise
      fits(k)  = sum over the rail of the prices of pick(c, k) <= BR[r] + A[r]
                 and  the price of pick(c, k) <= TB[c] for every core of the rail without tf[c]

4. Levels: ``l[c]`` is the level of ``pick(c, k[r])`` if ``k[r] > kf[r]``,
   and ``min(m[c], kf[r])`` otherwise.

The search returns the highest fitting level when prices rise with level,
which holds when ``level_freq``, ``op_vmin`` and the leakage grid's voltage axis
are non-decreasing. With such tables, a core that set ``kp[r]`` has
``m[c] >= k[r]`` and fits its budget there, so it takes ``l[c] = k[r]``
and the rail's voltage is
``k[r]``, and every core is priced at the voltage its rail will have.

Under Power and Gradient the own-voltage search prices a level below the
rail's present voltage at that voltage, as the shares were priced. Priced at
the floors' voltage, a core below the top of its rail could afford a level
above its present one, and at ``min(m[c], k[r])`` it then took more than its
budget at the rail's voltage, which pulled the rail and its top core down, so
Power and Gradient inside their band moved cores although every share was the
present price. The water-filled shares are not prices of the present levels,
and with the present voltage a rail that must come down was priced at its old
voltage, every core fell to a low level, and Power's fallback to equal share
then dropped the package to about 60% of the grant in the small build's
settling test. A core that no longer fits
its budget once the rail is lifted is priced one level lower in ``pick``, so a
busy core below the top of its rail gives up one level before the whole rail
gives up one. With ``l[c] = min(m[c], k[r])`` alone, four cores of the small
build's unit case with raised ceilings held the rail one level low, and 96.4%
of the grant was priced. A core that needs more than one level of fallback
holds the rail down, and the other cores of the rail with it (see *Spending
of the grant*).

A thermally floored core (``tf[c]``) has ``B[c] < fp[c]``, so its own search
ends at ``fl[c]``, and ``pick`` keeps it there at every rail voltage. It is
exempt from the thermal clause of ``fits``, because its price is above
``TB[c]`` at any voltage. Without the exemption one hot core pinned its rail
at ``kf[r]`` and every other core of the rail at ``min(m[c], kf[r])`` for as
long as it stayed hot. The core's own ``thermal_floored`` flag reports it,
and the rail's other cores pay for its price at the lifted voltage through
the sum clause, as they pay for a floor core.

The rail voltage search is where a lift is paid. The cores of a rail each
searched their level with their own budget at their own voltage, and a lift
raises the price of every other core of the rail. The rail is therefore lifted
only as far as the sum of its cores' budgets, with an equal part ``A[r]`` of
the grant that no budget took, still pays for all of them at the new voltage.
The core that lifts the rail pays for the others out of what it leaves of its
own budget and out of ``A[r]``. The unspent part matters where every active
core got its whole demand: a demand is the core's own price at its ceiling,
so it carries no lift of the other cores, and inactive cores have no share at
all. ``k = kf[r]`` always fits, because there every core's price is at most
``max(B[c], fp[c])``, and at most ``TB[c]`` unless ``tf[c]``.

``BR[r]`` counts each core at ``max(B[c], fp[c])``, because a core whose
budget is below its floor price (a thermally floored core, or every core of a
floored rail) still costs ``fp[c]`` at ``kf[r]``. Counted at ``B[c]``, the
difference looked like unspent grant and went into ``A[r]`` of every rail,
which priced the package above ``G`` with ``pkg_floored`` clear. While the
package is not floored, ``max(B[c], fp[c]) <= fp[c] + sh[c]``, so the sum of
``BR`` is at most ``F + R = G``, and the sum of ``BR[r] + A[r]`` over all
rails is at most ``G``. While a rail is not floored, ``BR[r] + A[r] <=
RB[r]``. The allocation's price after this step therefore fits the grant
unless the floors alone do not (``pkg_floored``), fits every rail budget that
its floors fit, and fits every thermal budget that its floor price fits. The
fill and trim passes keep it so. A core that is priced above its own ``B[c]``
because another core lifted its rail is paid for by the other cores of the
rail.

A core whose level sets its rail's voltage keeps it, and
the other cores of the rail are then priced at that voltage. An idle core can
afford a high level at its own voltage, because its activity is small, and it
would then lift the rail and make every busy core of the rail pay for the
voltage, which is why idle cores follow the rail instead.


Fill pass
~~~~~~~~~

The fill pass spends what the rounding down left. It is one round, which
raises a core by at most one level. A raise can lift its rail's voltage, and
it is then charged the voltage step on every core of the rail. The levels
start at ``L[c] = l[c]`` and the rail voltages at ``K[r] = k[r]`` (the rail
voltage of the search). The round
computes:

.. code-block:: none

   p[c]    = P(c, L[c], K[r])
   pu[c]   = P(c, L'[c], max(L'[c], K[r])),    L'[c] = min(L[c] + 1, 15)
   pv[c]   = P(c, L[c], min(K[r] + 1, 15))
   du[c]   = max(pu[c] - p[c], 0),   dv[c] = max(pv[c] - p[c], 0)
   V[r]    = sum over the rail of dv

   lift[c] = L[c] == K[r]
   up[c]   = L[c] < ce[c] and pu[c] <= TB[c]
   free[r] = some core of the rail has up and not lift
   vok[r]  = every core of the rail has pv <= TB or tf
   el[c]   = up[c] and (not lift[c] or (vok[r] and not free[r]))

   RR[r]   = RB[r] - sum over the rail of p                 signed
   RP      = G - sum over all cores of p                    signed

A rail is lifted only when none of its cores can be raised below its voltage,
so the ``el`` cores of a rail either all lift or none does. A thermally
floored core does not stop a lift, as in the rail voltage search. The cores are
taken in rotating order. The start index ``rot`` is 0 after reset and advances
by one, modulo ``NUM_CORES``, after every 16th allocation, so ``rot = (n >> 4)
mod NUM_CORES`` for the allocation that follows ``n`` allocations since reset.
Equal cores then keep their levels and rail lifts from one period to the next,
and the lead still moves to every core in turn. The rail order visits a rail's
cores in the package order.

.. code-block:: none

   package order:  c = (rot + i) mod NUM_CORES, i = 0..NUM_CORES-1
   rail order:     j = 8r + ((s + i) mod 8), i = 0..7,   s = rot mod 8 on rail r(rot), else 0
   payer[c] = el[c] and lift[c] and no el core of the rail comes before c in rail order
   d[c]    = du[c] + V[r] - dv[c]     if payer[c]
           = pos(pu[c] - pv[c])       if lift[c] and not payer[c]
           = du[c]                    otherwise
   ra[c]   = el[c] and (sum of d[j] over el cores of the rail up to and including c
                        in rail order) <= RR[r]
   acc[c]  = ra[c] and (sum of d[j] over ra cores up to and including c
                        in package order) <= RP

The payer of a rail is charged its own increase plus the voltage step of every
other core of the rail. Each further core of that rail is charged its raise at
the new voltage. Because the payer comes first in both orders and every charge
is non-negative, a rail's further cores are taken only if its payer is.

A core is taken only while the running sums still fit, so a raise that does
not fit stops the run for the cores after it in that order. The round ends
with:

.. code-block:: none

   lifted[r] = the payer of the rail has acc
   pn[c]     = pu[c] if acc[c],  else pv[c] if lifted[r],  else p[c]
   L[c]      = L[c] + acc[c]
   K[r]      = K[r] + lifted[r]

``pn[c]`` is the price of the core at its new level and rail voltage.
``p0[c]`` is ``p[c]`` of the round.


Trim pass
~~~~~~~~~

Where the cheapest raise left lifts a rail's voltage and costs more than the
remainder, the trim pass accepts that lift and lowers other cores by one level
until every budget holds again. It keeps the result only if it spends more of
the grant than the fill pass alone. The candidate is the first core ``c*`` in
package order with ``ra[c*]`` and ``payer[c*]`` and without ``acc[c*]``. Its
rail ``r*`` was not changed by the fill round, because none of its cores was
taken, so ``p``, ``pu`` and ``pv`` of its cores still hold. Only the
candidate is raised. Without a candidate the pass leaves everything as it is.

The levels and rail voltages below are those after the fill round. The pass
prices every core twice and computes:

.. code-block:: none

   pl[c]   = P(c, L[c] - 1, K[r])                        lowered at the rail's voltage
   pm[c]   = P(c, L[c] - 1, min(K[r] + 1, 15))           lowered at the lifted voltage
   low[c]  = c != c* and L[c] > fl[c] and not acc[c]
   sv'[c]  = pos(pv[c] - pm[c])      if r(c) = r*
           = pos(pn[c] - pl[c])      otherwise
   X       = sum over all cores of pn + d[c*] - G        signed
   order:  c = (rot + i) mod NUM_CORES, i = 0..NUM_CORES-1
   tk[c]   = low[c] and (sum of sv'[j] over low cores before c in order) < X
   T       = sum of sv'[c] over tk cores
   keep    = T >= X  and  T < d[c*]

A level of 0 is priced as ``L[c] - 1 = 0``, and such a core is never
``low``. A core that the fill round raised is not lowered again, because its
rail may have been lifted for it. If ``keep`` holds, the pass ends with:

.. code-block:: none

   L[c*]   = L[c*] + 1,   K[r*] = K[r*] + 1,   pn[c*] = pu[c*]
   L[c]    = L[c] - 1  for tk cores
   pn[c]   = pm[c] if tk[c],  else pv[c]         for the other cores of r*
   pn[c]   = pl[c] if tk[c],  else pn[c]         for the cores of other rails

The lifted rail's sum grows by ``d[c*]`` at most, which fits its remainder
because ``ra[c*]`` holds, and its thermal budgets fit because ``el[c*]``
holds. The exception is a thermally floored core on ``r*``, which is priced
above its thermal budget at its floor already and may stay above it at the
lifted voltage, as in the fill round. The package sum grows by ``d[c*] - T``,
which is at most ``G`` minus the sum before the pass. A lowered core keeps the voltage of its rail, so its
price is an upper bound. After the pass, ``level[c] = L[c]`` and ``pf[c] =
pn[c]``.

Budgets out
~~~~~~~~~~~

.. code-block:: none

   w[c]    = min(pf[c], B[c] + pos(pf[c] - p0[c]), TB[c])      (24-bit saturating add)
   fb[c]   = min(TB[c], G >> log2(NUM_CORES), RB[r] >> 3)
   budget[c] = w[c]                 if sum of w <= G and sum of w over the rail <= RB[r]
             = min(w[c], fb[c])     otherwise

The last step is the output guard. It holds the budget rules for any input,
and with the shares above it never falls back unless a scope is floored.

Reasons and flags
~~~~~~~~~~~~~~~~~

==========================  =========================================================
Output                      Value
==========================  =========================================================
``reason[c]``               ``LIMIT_NONE`` if ``level[c] == ce[c]``, else ``LIMIT_FLOOR``
                            if ``level[c] == fl[c]`` and ``pf[c] > B[c]``, else the
                            binding limit of ``B[c]``
``pkg_floored``             ``F > G``
``rail_floored[r]``         ``F[r] > RB[r]``
``thermal_floored[c]``      ``fp[c] > TB[c]``
``pkg_saturated``           every core has ``full`` and ``sum of pf <= G``
``rail_saturated[r]``       every core of the rail has ``full`` and ``sum of pf over the rail <= RB[r]``
``thermal_saturated[c]``    ``full[c]`` and ``pf[c] <= TB[c]``
``pkg_moves_used``          ``mu``
``rail_moves_used[r]``      ``mr[r]``
``thermal_moves_used[c]``   ``mt[c]``
``pkg_priced``              ``sum of pf``
``rail_priced[r]``          ``sum of pf over the rail``
``thermal_priced[c]``       ``pf[c]``
==========================  =========================================================

.. code-block:: none

   full[c] = level[c] == ce[c]
   mu      = POLICY is 2 or 3  and  acc[c] for every core with ra[c]
   mr[r]   = POLICY is 2 or 3  and  ra[c] for every core of the rail with el[c]
             and  reason[c] is not LIMIT_RAIL for every core of the rail
   mt[c]   = POLICY is 2 or 3  and  not (L[c] < ce[c] and pu[c] > TB[c])
             and  reason[c] is not LIMIT_THERMAL

A saturated flag tells the capping loop that its scope has nothing left to
spend. It stops the loop integrating upward, and it holds the scope's
integrator at or below the matching priced sum (see *Anti-windup* in the
chapter *Capping loop*). A scope has nothing left to spend when every core
of it is at its effective ceiling. A core at its effective ceiling cannot
take more.
That includes a core held below its software ceiling by a thermal, droop or
idle cap, a power-gated core (its idle cap is 0) and a core held at the wake
level.

A core priced at wake activity (``wk``, gated in part or below
``min_activity`` in its last window) is full only at its ceiling. Its raw
activity falls with its frequency, so light cores held at level 0 stay below
``min_activity`` although they could take a higher level. Counting them as
full raised ``pkg_saturated`` far below the ceilings, and with ``kp_pkg = 0``
and a limit between the power at level 0 and at level 1 the grant then
settled just above the floor sum and never rose again, even for a limit of
100 W.

The moves flags tell the capping loop that Power or Gradient, not the
scope's own budget, held the scope's cores back. Those policies raise at
most ``N`` cores by one level in the shares, and the fill round raises each
core by at most one more. ``mu`` holds when the package remainder refused no
raise of the fill round, ``mr[r]`` when the rail's remainder refused none of
its cores and bound none of their budgets, and ``mt[c]`` when the core's
thermal budget neither refused its raise nor bound its budget. ``L[c]`` and
``pu[c]`` are the levels and prices of the fill round. A rail's budget also
binds through its water level, which can hold a busy core below its present
level while every raise of the fill round fits, so the binding limit counts
as well. The package's share under these policies is the price of the
present levels, so its binding limit says nothing, and ``mu`` reads the fill
round alone.
A flag is also raised near a limit when the only raises left need a rail
lift that waits for other cores of the rail. How the flags and the priced
sums bound each integrator, so that no budget winds up while the cores
climb one level at a time after a mass wake, is given in *Anti-windup* in
the chapter *Capping loop*.

The floored flags are judged with every core of the scope at its floor and
each rail at its floors' own voltage ``kf[r]``, never at the voltage that the
allocation chooses. A core left at its floor on a rail whose voltage another
core lifts is priced above its own budget, and its reason is ``LIMIT_FLOOR``,
but the lift was paid for by the rail's other cores and no floored flag is
raised. A flag would stop the package controller integrating downward,
although a lower grant is what lowers the voltage that another core sets.

The flags and priced sums change in the cycle of ``target.valid`` and hold
until the next one, so a flag stays raised for as long as its condition
lasts. An allocation on zero tables publishes every flag and priced sum as 0.

Price against the estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~

``pkg_priced`` is the price of the levels that the allocation gives, at the
voltages their rails will have, so it is what the estimator measures in a
window in which those levels held. Take a window in which every core held its
allocated level and every rail its voltage for all 256 cycles, every core was
powered and clocked throughout, no core was priced at wake activity, and each
core's activity per clock and temperature moved the core's price by less than
1.5% since the window the prices were taken from. Its ``pkg_power`` differs from ``pkg_priced`` of that allocation by no more than
2% of ``pkg_priced`` plus, for every core, 4 codes and the price of 3 codes
of ``act_unit`` at the core's level and rail voltage (``(3 x fs) >> 12``
codes). The bound is relative to the priced sum, so it holds as well in a
floored period and under a grant above ``PKG_LIMIT``, where ``pkg_priced``
is above the cap. In
a settled period ``pkg_priced`` is close to ``PKG_LIMIT``, and the settling
tests of the testbench check the difference against 2% of ``PKG_LIMIT``. The
difference has four parts:

* The change of each core's activity per clock between the window that the
  prices were taken from and the measured window. It is 0 under a steady load
  and scales every part of the price that the load sets.
* The change of each core's temperature between the latch at ``budget.valid``
  and the measured window, through the leakage term.
* The rounding of ``act_unit`` (0.1% of its value plus 3 codes, see the chapter
  *Power estimator*) and of the price, at most 4 codes per core. The 0.1%
  falls within the 2%, and the codes are the per-core term of the bound.
* The difference between ``s[k]`` and the window's ``S``. Both come from the
  same rail code once the voltage holds, and differ by at most one code of
  UQ2.14.

A window in which a level or voltage changed, a core priced at wake activity,
and a core gated or clock-gated in part of the window are outside the bound.
Their difference is the one stated in the estimator chapter for a change in
mid-window, or the difference between ``wake_activity`` and the core's real
activity.

A rail whose cores the trim pass lowered is also outside the bound. A lowered
core keeps the price of its rail's old voltage (see the trim pass), but when
every core at the top of that rail is lowered the sequencer lowers the rail by
one level, so the window measures less than the price. On the large build one
such rail is about 1% of the cap below its price, and two such rails put a
held window 2% of the cap or more below it. Pricing such a rail at its
lowered voltage is not built.

Ceiling changes between periods
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The demand pass runs after an estimate commit with the limits latched at the
last ``budget.valid``, so the bank in force at an allocation was priced with
the ceilings of an earlier allocation. The pass cannot wait for the capping
result, because the demand pass and the scan together take 95 cycles in the
large build and the allocation itself 168, which would not fit 200 cycles.
A ceiling change between two allocations therefore reaches the demand one
allocation late. The rules above limit what the lag costs:

* A core whose ceiling rose (a cap lifted or ``sw_ceiling`` raised) has
  ``cr``, so under equal share and Hybrid it takes the water level of the
  package and of its rail in the first allocation after the rise. Its level
  search runs to its new ceiling with the latched ``ce``.
* A core whose ceiling fell is searched up to its new ceiling, so it never
  runs above it. Its share, priced at the old ceiling, is unspent for one
  allocation, and because the core is at its ceiling it counts as ``full``,
  so the loop does not integrate upward on it.

Priority, Demand-weighted, Power and Gradient leave ``cr`` at 0. Under them
a raised ceiling is used from the second allocation after the rise, and for
one allocation the core stays at or below its old ceiling while its share
goes to the other cores. Power and Gradient move a core by one level per
allocation anyway, and Demand-weighted scales the old demand by the same
ratio as every other demand. Under Priority the water level was tried and
dropped. A raised core in class 0 made its own class the one that runs out,
so the cores of class 1 got nothing, and only 20.22 W of a 32 W grant was
priced in the small build's unit case (44.64 W of 128 W in the large one).

Under equal share and Hybrid a ``cr`` core takes the water level whatever
it can use. In the small build with a grant of 32 W, four busy cores and
twelve cores woken from gating to a wake level of 2, the first allocation
after the wake prices about 17.8 W, because the twelve woken cores hold
water-level shares that their wake level cannot draw. This is not fixed. The
fix would price each ``cr`` core at its new ceiling in the floor-price pass
and fill the water level a second time from what those cores leave, which
needs a second water level after the first (an adder tree, a count and a
reciprocal multiply). The gap lasts one allocation, because a demand pass
follows every commit and there is at least one commit between two capping
results, so the next allocation uses a bank priced at the new ceilings. The
capping loop takes one upward step on the gap, which is at most ``ki_pkg``
times the unspent grant.

The unit cases with a raised ceiling (``alloc_large``, ``alloc_small``) raise
the software ceiling of four cores from 6 to 15 between two allocations
under equal share, Hybrid and Priority. They fail unless the first
allocation after the raise prices at least 99% of the grant, and under equal
share and Hybrid unless a raised core rises above level 6. The woken-core
cases (``wake_first`` and ``wake_after_gating``, one busy core in four, the
others gated at an idle cap of 0 and then woken to a wake level of 2, with a
grant of 1.2 W per core) are compared with the model as every other
allocation, and ``alloc_cases`` prints the priced sum of the first and the
second allocation after the wake.

Predictor
~~~~~~~~~

After every commit, once ``a`` is ready, the allocator prices the change from
the window's levels to the committed targets, with the temperatures latched at
the last ``budget.valid``. The target term is the price of *Price*. The window
term is priced at the core's window frequency and at its rail's scale and
average voltage from the estimate bank:

.. code-block:: none

   lw[c]   = est.level[c],   fw[c] = est.favg[c]
   lc[c]   = ceiling[c] if core_fault[c] or rail_fault[r(c)], else committed[c]
   kc[r]   = max over the rail of lc
   S[r]    = est.rail_scale[r],   Vavg[r] = est.rail_vavg[r]
   vlw[r]  = min(max(Vavg[r], 0x4000), 0xBFFF) - 0x4000
   viw[r]  = vlw[r][14:12],  vfw[r] = vlw[r][11:0]

   fsw     = (fw[c] * S[r]) >> 14
   dynw    = (a[c] * fsw) >> 12
   Lij     = leak_grid[(viw[r] + i) * 9 + (ti + j)]     i, j in {0, 1}
   La      = L00 + (((L10 - L00) * vfw[r]) >>> 12)
   Lb      = L01 + (((L11 - L01) * vfw[r]) >>> 12)
   Lvt     = La  + (((Lb  - La)  * tf) >>> 7)
   W(c)    = sat(dynw + (Lvt << 4), 24)                 2^-16 W

   D[r]    = sum over the rail of (P(c, lc[c], kc[r]) - W(c))
   pkg_pred_delta     = sum over rails of D[r]
   rail_pred_delta[r] = sign(D[r]) * sat((|D[r]| * rail_recip[r]) >> 20, 27)     2^-16 A

``ti`` and ``tf`` are taken from the latched temperature as in *Price*.
The predictor takes ``lc`` in its first cycle and forms ``kc`` from that
set, so every rail is priced at the levels of one cycle. A run that a
capping result stops takes them again when it restarts. ``pred_valid`` is a
one-cycle strobe in the cycle the deltas change.

``W`` is what the estimator measured for the window, in the price's
arithmetic. ``a`` is the window's energy per clock, ``fw`` the window's
frequency and ``S`` the mean of (V/Vref)^2 over the window, so a core that
was raised late in its window is not charged the whole window at its new
level, and a rail that slewed across the window is priced at the voltage it
had. The leakage is interpolated at ``Vavg``, as the estimator does.

``fw`` is the estimator's ``favg``, the window's mean of the level frequency
over the cycles in which the core was powered. A cycle with the core's clock
stopped counts at the level in force, while ``a`` counts only the cycles in
which the clock ran. Both terms therefore carry the same duty, and a core that
holds its level and stops its clock for the same part of every window has a
delta of 0. For a core that kept one level through a fully powered window and
a rail that stayed at the table voltage of ``kc``, ``W`` equals
``P(c, lw, kc)`` to the bit, so ``D`` is 0 when the commit keeps the levels. A
core that was power-gated for part of the window has a lower ``fw``, and its
window term is lower by the same ratio, so a core that has just woken is
predicted at its full power.

Schedule and latency
--------------------

The price pipelines serve one job at a time: the commit work, an allocation,
the predictor or the demand pass. A pending commit is served first, then a
pending allocation, then the predictor, then the demand pass. The allocator
picks a job in an idle cycle and starts it in the next one. The commit work
sets both the predictor and the demand pass pending. A capping result that
arrives in any cycle of the predictor or the demand pass, its last cycle
included, stops it, and the job starts again after the allocation with the
temperatures and limits that the allocation latched. A commit does not stop
the demand pass. An allocation therefore uses ``a`` from the latest commit
that arrived before it started, and the demand bank in force in the cycle of
its ``budget.valid``.

The demand pass starts only while the scan is not busy and no scan start is
pending. Like the predictor, it takes ``lc`` (a faulted core at its ceiling)
in its first cycle and forms ``kc`` from that set. It takes ``pol_class`` in
the same cycle, forms the levels and rail voltages of its five prices in the
next three cycles, and issues every rail twice from its fifth cycle. The scan
starts in the cycle after the pass's last cycle, when every price, ``pw``,
``pwp``, ``cl``, ``ua`` and ``da`` is final. The shadow bank is held while a
capping result is pending, in the cycle of ``budget.valid`` and while an
allocation runs.

Prices come from 24 price pipelines (three candidates for each of the eight
cores of one rail) with a latency of 8 cycles. Each pass over the cores issues
one rail per cycle. The kind and rail of each issue are planned a cycle ahead,
and every lane holds its own copy of them, so the level selects in front of
the pipelines start from registers. The trim prices are taken at the levels and rail voltages
before the fill round and are issued right behind the fill prices, so the trim
pricing costs no cycle. They are the prices the trim pass needs, because a
core that can be lowered was not raised by the fill round, and on a rail that
the round lifted its ``pl`` is the price one voltage level up, which is its
``pm`` from before the round. The sums over cores are pipelined adder trees
with one adder level per cycle, and the fill and trim passes use pipelined
prefix sums, so no cycle holds more than one carry-propagate add, one multiply
or one compare-select. The fill round registers the rail sums of ``dv`` one
cycle before they align with the package total, and ``du[c] - dv[c]`` of every
core, so a payer's charge is one add of two registers. The trim pass forms
``d[c*] - G`` while its prefix sums run, so ``X`` is one add once the package
sum arrives. The rail voltage search adds the eight prices of each
candidate on a three-level adder tree behind the pricers and compares the sum
with ``BR[r] + A[r]`` in the next cycle. Each rail is issued twice per step,
at ``a`` and in the next cycle at the level ``pick`` falls back to, and the
choice between the two takes one cycle before the adder tree, so each step
takes ``2 x NUM_RAILS`` issue cycles and 14 cycles from a rail's first issue
to its result. ``BR`` and its total are summed on the floor-price tree during
the own-voltage search, and ``A`` takes the first cycles of the rail voltage
search. The levels of ``pick`` are kept with each candidate taken and become
``l[c]`` in the last cycle of the fine step. The scan handles one core per cycle with its own
``NUM_CORES`` minimum units and adder trees, and forms ``HR`` and ``mc`` one
core per cycle.

Each job has a fixed length, counted from its first cycle to its last:

==============================================================  ===========  ===========
Job                                                             Large build  Small build
==============================================================  ===========  ===========
Commit work, ``NUM_RAILS + 3``                                  11 cycles    5 cycles
Predictor, ``NUM_RAILS + 8 + log2(NUM_CORES) + 6``              28 cycles    20 cycles
Demand pass, ``2 x NUM_RAILS + 12``                             28 cycles    16 cycles
Scan, from its start to the complete shadow bank                67 cycles    19 cycles
Allocation, steps below                                         168 cycles   126 cycles
==============================================================  ===========  ===========

An allocation runs these steps. ``S`` is the share step's fixed latency from
capture to result, 10 cycles.

==============================================================  ======================================  =====  =====
Step                                                            Cycles                                  Large  Small
==============================================================  ======================================  =====  =====
Latch of the rail floors and active cores                       1                                       1      1
Floor prices                                                    ``NUM_RAILS + 8``                       16     10
Floor sums and shares                                           ``log2(NUM_CORES) + S + 1``             17     15
Own-voltage search, two steps                                   ``9 + NUM_RAILS + 8``                   25     19
Planned voltage                                                 1                                       1      1
Rail voltage search, two steps, and the levels                  ``max(2 x NUM_RAILS, 14)``              45     31
                                                                ``+ 2 x NUM_RAILS + 13``
Fill and trim pricing                                           ``NUM_RAILS + 8``                       16     10
Fill selection                                                  ``2 x log2(NUM_CORES) + 10``            22     18
Trim selection                                                  ``log2(NUM_CORES) + 6``                 12     10
Reasons, saturation and the output guard                        ``log2(NUM_CORES) + 7``                 13     11
Total                                                                                                   168    126
==============================================================  ======================================  =====  =====

``target.valid`` follows the last cycle of the output guard. With the
allocator idle, the allocation starts two cycles after ``budget.valid``, so
``target.valid`` comes 170 cycles (large build) or 128 cycles (small build)
after it. The longest wait is a commit in the cycle of ``budget.valid``,
because the commit work then runs first, and it adds ``NUM_RAILS + 4``
cycles. A running predictor or demand pass adds nothing, because it stops,
and none starts in the cycle of ``budget.valid``.

The latency is measured in the unit testbench by ``make test`` under all six
policies, in ``alloc_large``, ``alloc_small``, ``alloc_overlap_large``,
``alloc_overlap_small``, ``alloc_random_large`` and ``alloc_random_small``.
Every allocation's latency is checked to the cycle against this schedule. The
overlap tests place capping results in every phase of the work that follows a
commit, from the commit's own cycle to the end of the scan.

===============================================  ===========  ===========
Case                                             Large build  Small build
===============================================  ===========  ===========
Allocator idle at ``budget.valid``               170 cycles   128 cycles
Longest seen, commit in the same cycle           182 cycles   134 cycles
Specification                                    200 cycles   200 cycles
===============================================  ===========  ===========

The latency is the same under every policy, because every step has a fixed
length.

A capping result during an allocation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The capping loop sends its results 450 cycles apart, so normally an
allocation ends long before the next ``budget.valid``. A result can come
sooner after you clear and set ``LOOP_EN`` again, because the first period
after the enable gives its ``budget.valid`` 84 cycles (large build) or 30
cycles (small build) after the enable, whatever the allocator is doing.

A ``budget.valid`` that arrives during an allocation, from its first cycle up
to the cycle before the output guard ends, abandons that allocation. The
abandoned allocation publishes nothing: no ``target.valid`` follows it, and
the targets, budgets and flags of the last published allocation stay in
force. The new result is latched in its own cycle, as every result is, and a
new allocation starts on it. A result that arrives in the cycle in which the
output guard ends does not abandon the allocation, which publishes its
targets in the next cycle, and the new allocation starts as from idle. A
result that arrives while an allocation is pending but has not started
replaces the pending one, so only the newest result is allocated.

The restarted allocation waits until the price pipelines have drained, so
that no price of an abandoned pass reaches the new level search. It starts 8
cycles (the price latency) after the ``budget.valid`` in place of 2, and
``target.valid`` comes 176 cycles (large build) or 134 cycles (small build)
after the result. A commit served in that wait comes first. The longest case
is a commit 6 cycles after the result, just before the restart would begin,
which gives 188 cycles (large build) or 140 cycles (small build).

===============================================  ===========  ===========
Case                                             Large build  Small build
===============================================  ===========  ===========
Result during an allocation                      176 cycles   134 cycles
Longest, commit 6 cycles after the result        188 cycles   140 cycles
Specification                                    200 cycles   200 cycles
===============================================  ===========  ===========

Results closer together than the allocation's latency would abandon every
allocation, and no targets would be published. The capping loop never sends
them that close, and you can cause at most one early result with each rise of
``LOOP_EN``. The bound checker asserts that no allocation runs in the cycle
after a ``budget.valid``, and that ``target.valid`` comes within 200 cycles of
the newest result.

The predictor's deltas for a commit are published by ``pred_valid`` at most
240 cycles (large build) or 176 cycles (small build) after the commit's
``est.window_done``, which is below the 256 cycles between commits, so every
commit's deltas are published before the next commit. With the allocator
idle, ``pred_valid`` comes 42 cycles (large build) or 28 cycles (small build)
after ``window_done``. The longest case is a capping result in the last cycle
of the predictor. The run is dropped, the allocation starts two cycles later,
and the predictor runs again one cycle after the allocation, so ``pred_valid``
comes ``5 + 11 + 2 x 28 + 168`` cycles after ``window_done`` in the large
build and ``5 + 5 + 2 x 20 + 126`` in the small one. A commit that arrives as
an allocation starts waits for the allocation, and one that arrives during a
demand pass waits for the pass. Both cases stay below the bound.

These two bounds are derived from the job lengths above, and ``make test``
checks every ``pred_valid`` of the unit tests against this schedule to the
cycle. The bound holds for capping results that are at least 450 cycles
apart, as the capping loop issues them. Stepping the schedule over every
offset of a 450-cycle result train against the 256-cycle commit train gives
the same 240 and 176 cycles, and the same longest latencies as the table
above. If you clear and set ``LOOP_EN`` again, the first result after the
enable can come sooner, and each such result can add one allocation, or an
abandoned allocation and its restart, to the bound. The unit
tests drive capping results closer together than the loop does, and in
``alloc_random_large`` a commit that waited for a demand pass and then lost
its predictor run to a capping result had its deltas later than the bound
(230 cycles after it before the rail voltage search was added).

Spending of the grant
---------------------

The table gives the sum of the final prices ``pf`` against the grant in six
unit cases, from the reference model, as ``alloc_cases`` prints them in
``make test``. All but the last run under equal share. Every core has a
thermal budget of 3.5 W, except in the equal cores at level 8, which have no
thermal or rail limit.

==========================================================  ======================  ======================
Case                                                        Large build             Small build
==========================================================  ======================  ======================
Equal activity, grant 2 W per core                          127.854 W of 128 W      31.845 W of 32 W
One busy core per rail, the others at low activity          46.833 W of 128 W       11.695 W of 32 W
One busy core per rail, the others gated                    108.847 W of 128 W      27.162 W of 32 W
Equal cores at level 8, grant 2.035 W per core              130.139 W of 130.240 W  32.556 W of 32.560 W
Four cores capped at level 3, grant 2 W per core            127.946 W of 128 W      31.852 W of 32 W
As above under Priority, the capped cores in class 0        127.788 W of 128 W      31.843 W of 32 W
==========================================================  ======================  ======================

With the demand at the software ceiling, as the model stood before the
capped demand, ``alloc_cases`` priced 27.99 W (equal share) and 15.42 W
(Priority) in the two capped cases of the small build, and 127.92 W and
116.32 W in the large build, and it fails on three of the four. Review cases
RD-2 and RD-1 measured 29.69 W and 20.02 W of 32 W on their own inputs.

With one busy core per rail, cores whose activity is low but above
``min_activity`` afford level 15 at their own voltage and plan their rail at
level 15. The rail voltage search stops where the busy core, at its own level
or one below, still fits its thermal budget of 3.5 W, and the light cores are
held to that voltage. Their demands are not served and they are not ``full``,
so the package integrator winds up toward its maximum while most of the grant
stays unspent. An allocation that fits every budget exists (each rail at
level 15, the busy core at level 5, the light cores at 15, 55.3 W in the
large build), but ``pick`` lets the busy core fall only one level. This is
not fixed. The fix lets ``pick`` fall to the highest level at or below ``a``
that fits ``B[c]`` at voltage ``k``, which is a search over up to 16 levels
for every core and candidate voltage. Two search steps of three prices in
each step of the rail voltage search add about ``4 x NUM_RAILS`` cycles per
step, and the large build's longest latency of 188 cycles leaves 12. Gated
cores are priced at ``wake_activity`` and do not set
the rail's voltage, so the busy cores spend most of the grant. With equal
cores at level 8, the fill round lifts one rail and the trim pass lifts
another by lowering other cores one level, which brings the small build within
0.004 W of the grant.

Verification
------------

The unit tests in ``dv/unit/alloc`` drive the allocator's interfaces directly
and compare every target, budget, reason, flag and predictor delta with the
control-path reference model (``dv/model/msk_control_model.py``), which
implements this chapter for every policy. The model also runs the job order of
the schedule section cycle by cycle, so it knows which commit, which latched
limits and which demand bank each allocation uses, and in which cycle each
``target.valid`` and ``pred_valid`` must come. ``alloc_cases`` writes the
events of every test and the expected values from the model. The testbench
fails on any value or cycle that differs from the model, on a missing or extra
``target.valid`` or ``pred_valid``, and on a latency above 200 cycles. It
prints the longest latency of each policy.

=========================================  ======================================================
Test                                       Content
=========================================  ======================================================
``alloc_cases``                            Checks ``recip`` against ``2^46 / m`` over the 2^15
                                           values of ``m >> 14``, and writes the tests below. It
                                           fails if a directed case misses the branch it is
                                           written for or a model result breaks a budget or
                                           level rule.
``alloc_large``, ``alloc_small``           The directed cases below
``alloc_overlap_large``, ``_small``        A capping result at 20 offsets after a commit, from
                                           the commit's own cycle through the commit work, the
                                           predictor, the demand pass, the scan and the cycles
                                           around the bank swap, and in the commit's own cycle
                                           under every policy. Another allocation follows each,
                                           with the bank that the restarted work leaves.
``alloc_random_large``, ``_small``         40 random input sets with two allocations each, with
                                           random policy, count, classes, limits, faults and
                                           timing of the capping results
``alloc_reset_large``, ``_small``          The outputs for 100 cycles after reset, two
                                           allocations before the first commit, and the first
                                           allocation with a bank
``alloc_race_large``, ``_small``           A second capping result, with another grant and
                                           policy, in every step of a running allocation, in
                                           the cycle in which its guard ends and in the next
                                           one, during a pending allocation, and with a commit
                                           0 to 7 cycles after it
``alloc_sampling_large``, ``_small``       The commit work's configuration written from 4 cycles
                                           before ``window_done`` to 11 cycles after it, and
                                           while the commit work waits behind an allocation.
                                           The committed levels, ceilings and faults changed
                                           one cycle before, in and one cycle after the first
                                           cycle of a predictor run and of a demand pass
=========================================  ======================================================

Each directed case runs two commits and two allocations, so that the second
allocation uses a bank priced with its own limits, and both are checked. The
cases are equal and unequal load, one busy core per rail with the others at
low activity or gated, every core gated, equal cores at level 8 (where the
small build needs the trim pass), an ample grant, random caps, floors and
ceilings, a grant, a rail budget and a thermal budget below the floors, core
and rail faults, and the faulted rail under the power policy. Priority runs
with three classes, where one class is served, one runs out and one gets
nothing, and with a single class. Power runs a raise with a count of 8, a
count of 0, a cut, a cut that falls back to equal share, a cut with a count
of 63, gated cores and a rail with one core held at level 12 and seven at
level 5. Gradient runs a raise and a cut after a change of the window powers.
Demand-weighted runs with the remainder below and above the demand sum, and
Hybrid as equal share. The policy is changed between allocations, in the
cycle of ``budget.valid`` and while an allocation is in flight, and the
classes are changed before a demand pass and during one.

The cut cases plan the grant from the model's bank. ``power_cut`` and
``gradient_cut`` rank half the cores and put the excess ``HH - R`` one code
above the savings of the first half of the ranked cores, so that the cut
stops one core past the middle of them. They fail unless fewer cores are cut
than ranked and the cut fits, and unless the same allocation with every
``vq`` and ``vh`` set to 0, which cuts every ranked core, gives other levels,
budgets or reasons. ``power_count_large`` leaves the last ranked core half
of its saving to cover, so that the excess needs every ranked core, and
fails unless all of them are cut. ``power_fallback`` ranks one core and puts
the excess a quarter of a watt above its saving, so that the cut falls back
to equal share.

The demand scan and the share step have unit tests of their own in
``dv/unit/alloc_scan`` and ``dv/unit/alloc_share``. Their vector generators
model the keys and the shares without the reference model.
``alloc_scan_large`` and ``alloc_scan_small`` compare every field of the
bank in every cycle in which a bank is in force, ``vq`` and ``vh`` among
them. The generator fails unless some scan gives ``vq`` and ``vh`` that
differ and some cut key above ``2^24 - 1``. ``alloc_share_large`` and
``alloc_share_small`` compare every budget, binding limit and flag over 732
and 932 cases. Besides random banks, they cut under Power and Gradient with
3 and ``NUM_CORES / 2`` ranked cores and open rail and thermal budgets. The
excess is put at the second ranked core's cut key, where the top core's
saving covers it exactly and the second core must be kept, one code above
that key, where the second core must be cut, inside the ranked savings, at
all of them, and one code past them, where the cut falls back to equal
share. The generator fails unless a kept and a cut core at these edges are
bound by the package, so that their budgets show the cut.

The cases for review cases RD-1 and RD-2 cap four class-0 cores at level 3
with a thermal cap under Priority and equal share, with a grant of 2 W per
core. They fail unless the model prices at least 99% of the grant. A case
with every core gated, one with four busy cores held at a thermal cap and the
others gated at an idle cap of 0, and one with every core at the wake level
fail unless ``pkg_saturated`` is raised. A case with one busy core below its
ceiling among gated cores and one with light cores priced at wake activity
at level 0, far below their ceilings, with a grant just above the floor sum,
fail unless it is clear. The second fails on the model with ``wk`` in
``full``.

The price cases check that the allocation's price fits the grant. Every
allocation of every unit test fails in ``alloc_cases`` if the model's sum of
``pf`` exceeds ``G`` while the package is not floored, a rail's sum exceeds
``RB[r]`` while the rail is not floored, or ``pf[c]`` exceeds ``TB[c]`` for a
core that is not thermally floored. The
case ``priority_lift`` (review case RA-1) runs Priority with one class-0 core
per rail and the others in class 1 at their floors, so the class-0 cores lift
their rails and the floor cores are priced at the lifted voltage. It fails
unless some floor core is priced above its own budget, no floored flag is
raised and the price fits the grant. The case ``floor_true`` gives a grant
below the floor sum at the floors' voltage and fails unless ``pkg_floored`` is
raised (review case DR-17).

The band cases (review cases DR-15 and DR-16) run Power and Gradient on held
levels. ``band_inside`` sets the grant so that ``R - HH`` is one code below
``mc`` and fails unless the band holds and no level differs from the present
one. ``band_edge`` sets ``R - HH`` equal to ``mc`` and fails unless the band
is off. ``band_rail``
and ``band_thermal`` keep the grant inside the band and cut a rail budget or a
thermal budget below the held price, and fail unless a core of that scope
ends below its held level.

Three cases cover the rail voltage search's treatment of floors and the
band's rail shares. ``hot_core`` gives core 0 a thermal budget of a third of
its floor price among busy cores whose floors are all 0, and fails unless
the core is thermally floored, stays at its floor, and its rail is lifted
above ``kf`` (review case RV2-2). ``floored_slack`` holds every rail but the
first at its floors with every one of those cores thermally floored, and
gives the first rail one busy core over floor cores and a remainder of
2 W. It fails unless a core's budget is below its floor price, so that
``E`` counted at ``B[c]`` would be larger than at ``max(B[c], fp[c])``, and
the price check fails it if the package is priced above ``G`` (review case
RV2-3). With ``E`` counted at ``B[c]``, the model priced 0.27 W (large
build) and 0.20 W (small build) above the grant. ``band_rail_water`` runs
Power inside the band with one core of rail 0 held at level 12 over cores at
levels 4 to 7, and rail 0's remainder 1/64 W above its held sum. It fails
unless the band holds and no level moves (review case RV2-4). With the
water level as the rail share, the held core was cut in both builds.

The case ``trim_hot_rail`` runs equal cores at level 8 with core 1 of every
rail thermally floored, and a grant of 31.18 W (small build) or 127.6 W
(large build), so the trim pass lifts a rail that holds a floored core. It
fails unless the model keeps the trim on such a rail. The bound checker's
trim assertion must then hold with the floored core priced above its thermal
budget.

The case ``trim_hot_first`` runs the same cores with a grant of 34 W (small
build) or 136 W (large build). The first core of every rail order has a
software floor of 8 and a thermal budget of a third of its floor price, and
the other cores have a floor of 2. The floored core then sits at its rail's
voltage ahead of every other core of the rail, and only its thermal budget
keeps it from being the payer. The case fails unless the model keeps a trim
whose rail order starts with such a core. The trim assertion exempts a
floored core whatever its level, so a design that raised it would pass that
assertion, and the case catches it by its levels instead.

The moves cases run Power and Gradient and fail unless the model raises or
clears the moves flags that they are written for. ``power_moves_used`` and
``gradient_moves_used`` wake the cores at low levels under a large grant, so
that the fill round takes every raise. They need ``pkg_moves_used`` raised,
and the flag of some rail and of some core raised as well.
``power_package_refused`` leaves the fill round too little for its raises.
It needs ``pkg_moves_used`` clear while a rail flag and a core flag stay
raised. ``power_rail_refused`` and ``gradient_rail_refused`` cut rail 0 a
quarter of a watt below its held sum, so that rail 0 refuses a raise while
the package takes every other one. They need ``pkg_moves_used`` raised and
``rail_moves_used`` clear on one rail and raised on another.
``power_thermal_refused`` and ``gradient_thermal_refused`` set the thermal
budgets of cores 1 and 2 of every rail one code below the prices of their
raises in the fill round, as the model gives them. They need
``thermal_moves_used`` clear on some cores and raised on others, with
``pkg_moves_used`` and a rail flag raised. ``equal_fill_took_all`` runs the
rail cut under equal share and needs ``pkg_moves_used`` clear.

Two moves cases reach the binding-limit clause of ``mr`` and ``mt``.
``power_rail_bound`` holds core 0 at level 12 over cores at levels 4 to 7
under a large grant and gives rail 0 a budget 1/64 W above its held sum.
Rail 0's water level then binds core 0 below its held level while the rail
and the package take every raise of its cores in the fill round. The case
needs such a rail, with its flag clear and another rail's flag raised, and
``pkg_moves_used`` raised. ``power_thermal_bound`` adds thermal budgets at
the held prices of the other cores of rail 0. With core 0 held down the rail
runs at a lower voltage, so their raises in the fill round fit the thermal
budgets that bind them. The case needs such a core, with its flag clear and
other cores' flags raised. A design that read the fill round alone would
raise those flags, and the comparison with the model fails it.

The case for review case RE-1 gives the even cores a window that closed at
level 12 after 224 cycles at level 4, with ``Favg`` and ``act_unit`` of that
window, and commits level 4. Its predictor deltas are compared with the model
as every other update is. The case generator stops unless the model's delta
with the window priced at ``Favg`` differs from the delta with the window
priced at the closing level, so the case can tell the two rules apart.

The overlap tests fail unless all but two of their capping results get a
different allocation from the bank before and the bank after the swap, so a
wrong bank in force cannot go unseen. The reset test's last allocation is on
equal cores whose fill round depends on the rotation, which shows that the
allocations before the first commit advance it.

The results of the last run of these tests are given below,
summed over ``alloc``, ``alloc_overlap``, ``alloc_random``, ``alloc_reset``,
``alloc_rotation``, ``alloc_race`` and ``alloc_sampling`` of each build.

==================================================  ===========  ===========
Result                                              Large build  Small build
==================================================  ===========  ===========
Allocations compared with the model                 1549         781
Predictor updates compared with the model           385          386
Values or cycles that differ from the model         0            0
Longest latency of the other tests, every policy    182 cycles   134 cycles
Longest latency in ``alloc_race``                   188 cycles   140 cycles
==================================================  ===========  ===========

The exhaustive check finds no ``y2`` above ``2^46 / m``. The largest ``y2``
is 131,066, so it fits 17 bits, and ``y2`` is at most 6 codes below the bound.

The tests hold the estimate bank and the classes still while a job reads them,
apart from the one class change during a demand pass, so a change of those
inputs in the middle of the commit work or the predictor is not tested.
``alloc_sampling`` changes the configuration and the operating state around
the cycles in which the jobs take them. Its case generator fails unless moving
each change across that cycle changes the model's results. Capping results
come closer together than the capping loop sends them, and in ``alloc_race``
during an allocation. The race tests fail unless no ``target.valid`` follows
an abandoned allocation and the allocation of the newer result matches, value
for value and to the cycle, the model's allocation of that result alone.

The bound checker asserts on every ``target.valid`` that the budgets fit the
grant, every rail budget and every thermal budget, that every level lies
between its effective floor and ceiling, and that the latency stays within 200
cycles. After every kept trim it asserts that the prices fit the grant, the
lifted rail's budget and the thermal budget of every core on that rail that is
not thermally floored. It also asserts that the predictor prices one set of
committed levels through each run, and that every ``kc`` it prices is the
maximum of ``lc`` over the rail. It is bound in every unit test.

The budget rules are proved for the output guard with unconstrained proposed
budgets and limits in ``dv/formal/alloc_budget.sby`` at the small build's sizes
(16 cores, 2 rails), by k-induction at depth 2. Because the guard sits after
every policy and its inputs are unconstrained, the proof holds for every
policy.
