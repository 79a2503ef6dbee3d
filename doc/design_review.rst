Design review
=============

The plan was reviewed against the requirements before design work. Each
finding below was shown with a concrete failing case, and the plan was
changed before the RTL was written. A second review of the plan later added
the cases in the second table. The last two
columns name the tests or runs that cover each fix and their present result.

A test marked "passes" is in a ``testlist`` and is expected to pass in
``make test``. A test that fails stays in the suite and is listed in
``dv/known_issues.txt`` and in the known issues of the README. Proofs run in
``make formal`` and the timing run in ``make synth``.

Findings on the plan
--------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - DR-01
     - A one-bit activity sample per PMU cycle saturates once a core runs faster than the PMU. At 8 core clocks per cycle an event on one clock in eight reads the same as one on every clock, so the estimate can be off eightfold.
     - high
     - Each event is a 4-bit count of core clocks per PMU cycle, summed into 12-bit window counts. Coefficients are energy per event at Vref.
     - ``est_dr01_large``, ``est_dr01_small``
     - passes
   * - DR-02
     - An operating point sampled once at the window close charges a mid-window change to the whole window. A change at cycle 128 with a 1.3 times V²f ratio reads 13% high.
     - medium
     - Each rail accumulates the window average of (V/Vref)² every cycle from the voltage in force, slews included. The remaining product-of-averages error is bounded in the estimator chapter.
     - ``est_dr02_large``, ``est_dr02_small``
     - passes
   * - DR-03
     - Consumers read per-core results while the next window streams in, so a 200-cycle allocation mixes two windows and its budgets can exceed the grant.
     - medium
     - The result bank commits at once on ``window_done``, and the allocator latches its inputs when the capping result arrives.
     - ``top_budget_sum_large``, ``top_budget_sum_small``, overlap cases of ``alloc_large`` and ``alloc_small``. The allocator's bound checker checks the budget sums on every period of every test. ``top_budget_sum`` reads them over APB on every other period, and the large build leaves out a rotating pair of cores.
     - passes
   * - DR-04
     - Pricing each core at its own level's voltage ignores that every core of a rail runs at the rail's highest voltage. A rail planned at 19 W of 20 W draws about 31 W.
     - high
     - Cores are priced at the rail's resulting voltage, and a raise that lifts the rail is charged on every core of the rail.
     - ``top_mixed_rail_large``, ``top_mixed_rail_small``, mixed-rail case of ``alloc_large`` and ``alloc_small``, unequal-load steps of ``top_settle_large`` and ``top_settle_small``
     - mixed-rail tests pass, ``top_settle_large`` passes and ``top_settle_small`` fails (known issue)
   * - DR-05
     - A running sequence raised cores to a target that a newer, lower target had already replaced.
     - high
     - A new target trims the running sequence. Pending increases are lowered, decreases are issued at once and an unissued voltage decrease is replanned.
     - ``seq_cap_in_slew_large``, ``seq_cap_in_slew_small``, ``top_cap_in_slew_small``
     - passes
   * - DR-06
     - After a clock-generator timeout a late acknowledge was taken for the next request, a cap decrease, so the rail was lowered under a core still at the high level.
     - high
     - A timed-out request is dropped, the channel waits for acknowledge low, an acknowledge counts only while its own request is high, a stray acknowledge is a fault, and floors and ceilings stay at the worst case of every unconfirmed code.
     - ``seq_clk_late_ack_large``, ``seq_clk_late_ack_small``, ``seq_stray_ack_large``, ``seq_stray_ack_small``, ``top_clk_late_ack_small``, proofs ``seq_safety`` and ``seq_handshake``
     - tests pass, both proofs pass unbounded at 4 cores and at 16 cores on 2 rails
   * - DR-07
     - A reset of the block alone left the regulators and clock generators where they were while the block trusted its reset values.
     - high
     - After reset every rail floor is code 0 and every core ceiling level 15, and the first enable runs the initialization sequence.
     - ``seq_reset_mid_large``, ``seq_reset_mid_small``, ``top_reset_midseq_large``, ``top_reset_midseq_small``, and ``top_smoke_large`` and ``top_smoke_small`` for an APB access in the first cycle after reset
     - passes
   * - DR-08
     - With the cap below the sum of the floor prices, floor-level budgets sum above the grant, and a rail or thermal budget below its floor was undefined.
     - high
     - Budgets always fit the grant, the rail budgets and the thermal budgets, levels never go below floors, and a floored flag is raised per scope. A core at its floor on a rail whose voltage another core sets can still be priced above its budget without a flag (known issue).
     - ``top_floor_large``, ``top_floor_small``, floor cases of ``alloc_large`` and ``alloc_small`` (grant, rail budget and thermal budget below the floor), proof ``alloc_budget``
     - tests pass, ``alloc_budget`` is proved unbounded at the small build's sizes
   * - DR-09
     - Anti-windup that stopped integration whenever the output saturated left the loop floored for ever after a cap was lowered and raised again with Kp = 0.
     - high
     - Integration is blocked only in the direction that pushes further into saturation.
     - ``cap_windup_low_large``, ``cap_windup_low_small`` (recovery within 20 periods), ``cap_windup_high_large``, ``cap_windup_high_small``, ``top_floor_kp0_small``, proof ``cap_recover`` of the controller step (integration toward the range never blocked, floored or not) and its bound checker. Proof ``cap_floor`` bounds the steps to leave the floor for one package or rail controller over several periods, at two configurations.
     - tests pass, ``cap_recover`` proved by k-induction at depth 10, ``cap_floor`` at depth 12
   * - DR-10
     - Idle cores priced at near-zero activity were sent to the top level for free and then woke together far above the cap.
     - high
     - Gated or low-activity cores are priced at a programmable wake activity. A waking core is capped at the wake level until an active window has been estimated, and the ramp limiter charges every wake from its worst-case current table. While a scope is saturated its integrator is held at or below what the allocator priced for it, so the package grant does not sit far above what the cores can draw before a mass wake.
     - Wake-activity case of ``alloc_large`` and ``alloc_small``, ``cap_windup_priced_large`` and ``cap_windup_priced_small``, ``top_wake_all_large`` and ``top_wake_all_small`` for all cores waking at once
     - ``alloc`` and ``cap`` tests pass. With the loop on, package power never rises above the cap after the wake-level hold on either build. ``top_wake_all_small`` is within 1% inside 40 periods, ``top_wake_all_large`` only after 49 periods (known issue)
   * - DR-11
     - The loop sees its own action two to three periods late, which alone puts the 40-period settling target out of reach.
     - high
     - The package and rail measurements add the predicted change from the window's levels to the committed targets.
     - ``cap_pred_large``, ``cap_pred_small``, ``top_settle_large``, ``top_settle_small``
     - ``cap_pred`` passes, ``top_settle_large`` passes and ``top_settle_small`` fails (known issue)
   * - DR-12
     - The allocation as planned needed 250 to 330 cycles against 200.
     - medium
     - Grant-independent work is done when the estimate bank commits.
     - Latency checks in the allocator unit tests under all six policies and in ``top_latency_large``, and the allocator's bound checker on every period
     - passes under every policy, at most 188 cycles (large build) and 140 (small build)
   * - DR-13
     - Two compare-selects or adds per stage do not fit 2.222 ns.
     - medium
     - One carry-propagate add or one compare-select per stage, and carry-save trees for multi-operand sums.
     - ``make synth`` of the large build
     - fails, worst slack +3.4 ps by the layout estimate and -144.0 ps with ideal clocks on the final RTL (known issue)
   * - DR-14
     - A zero-order-hold rail model is exact only for held inputs, but the regulator output ramps.
     - medium
     - First-order-hold terms for the set-point slope and eight guard bits in the state.
     - ``rail_step``, ``rail_ramp`` and ``rail_resonance`` of both builds with ``rail_check_large`` and ``rail_check_small`` (every voltage against the SciPy simulation of the circuit, resonances with Q of 10 to 20)
     - passes, worst 0.056 mV against 1 mV
   * - DR-15
     - A dead band of one level step is wider than the 1% settling band. One rail lift is about 3.5% of the small build's package, so Power and Gradient held at a 2% shortfall and then swung between -2% and +1.5% of the cap.
     - high
     - Power and Gradient hold only while every budget holds and the unspent grant is below the cheapest raise that lifts no rail. The fill and trim passes still run.
     - ``alloc_share_large``, ``alloc_share_small`` (the band's edges on random banks), cases ``band_inside_power``, ``band_inside_gradient``, ``band_edge_power`` and ``band_edge_gradient`` of ``alloc_large`` and ``alloc_small``, and the settling tests of Power and Gradient
     - unit tests pass. ``top_settle_power_*`` and ``top_settle_gradient_*`` miss on 5 or 6 of their 6 steps (known issue)
   * - DR-16
     - A dead band judged on the package grant alone kept Power and Gradient from moving any core while a thermal budget fell 30% below a core's price or a rail budget was cut.
     - high
     - The band applies only while every package, rail and thermal budget holds at the present levels. Any exceeded budget ends it.
     - ``alloc_share_large``, ``alloc_share_small`` (band ended by a rail and by a thermal budget), cases ``band_rail`` and ``band_thermal`` of ``alloc_large`` and ``alloc_small``, and ``top_band_cut_power_*`` and ``top_band_cut_gradient_*`` (a thermal budget cut, then a rail budget cut after the levels have held over four allocations, each allocation after the cuts checked against every budget)
     - passes
   * - DR-17
     - Judging floors at the rail's resulting voltage raised the floored flag whenever another core's share lifted the rail, so downward integration stopped and the package settled above a lowered cap.
     - high
     - The allocation's price is taken at the rail's resulting voltage, and the rail voltage search lets a lift happen only where the rail's budgets pay for every core at the new voltage. The floored flag is judged with every core at its floor and each rail at its floors' voltage.
     - Cases ``priority_lift`` (a floor core priced above its own budget, no flag) and ``floor_true`` (flag) of ``alloc_large`` and ``alloc_small``, the price check on every unit allocation in ``alloc_cases``, and the estimate against the allocation's price in the settling tests
     - unit tests pass. ``top_settle_priority_large`` and ``top_settle_priority_small`` each miss 1 of 6 steps by settling in 45 or 46 periods (known issue)
   * - DR-18
     - After a reset of the block alone the ramp slots came out free and the buckets possibly full, so a second wake on a rail still drawing inrush from a wake granted just before the reset was granted in the first cycles. Throttled cores on a drooping rail were all released at once, and a refill of 0 as the safe reset value would stop every rail after one grant.
     - medium
     - Fixed. The ramp registers reset to ``MAX`` 1, ``TIME`` 0xFFFF, every ``RAMP_STEP`` 0xFFFFFF and ``RATE`` 1. Every reset empties the buckets, and a reset with ``warm_rst`` high holds all 15 slots of every rail for 65,535 cycles. A core throttled when a reset of the block alone starts stays throttled and is released by a granted release step. The ramp chapter gives W at the reset values (520,093,850 cycles), and no wake timeout includes the wait for a grant.
     - ``ramp_reset_large``, ``ramp_reset_small`` with ``ramp_check_large``, ``ramp_check_small`` (empty buckets after a power-on reset and a reset of the block alone, every slot busy for 65,535 cycles, no grant at the reset values, each cycle against the model), ``droop_warm_throttle``, the limiter checker's reset assertions, ``top_reset_ramp_large``, ``top_reset_ramp_small``
     - passes
   * - DR-19
     - A withdrawal arriving while the arbiter was deciding the request still produced the grant, charged the bucket and held the slot for the longest hold with nothing ramping.
     - low
     - Fixed. The last stage of the decision qualifies the winner with its request of the grant cycle, so a request dropped before its grant gets no grant, no charge, no slot and no pointer move. After a withdrawal the requester keeps its request low for two cycles. The grant now comes in the cycle of the charge, two cycles after the decision.
     - ``ramp_withdraw_large``, ``ramp_withdraw_small`` (a withdrawal before the decision, in the decision cycle, in the pick cycle and in the grant cycle, alone and beside a rival, then random withdrawals, each cycle against the model), the checker's ``no_grant_without_request``, ``charge_with_grant`` and ``withdrawal_rests`` assertions in every test
     - passes

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - R2-1
     - A reset of the block alone drives every power switch on at the same edge, so power-gated cores beside a running core close their switches together and the inrush pulls down the shared rail.
     - high
     - During reset each core's switch, isolation and clock enable follow its power-good input, and gated cores wake later through the ramp-limited sequence. This rule is kept for a power-on reset. A reset of the block alone now keeps every core as it is (case RV-1 below).
     - ``top_reset_gated_large``, ``top_reset_gated_small``
     - passes
   * - R2-2
     - A stuck clock generator or regulator never delivers the saving that the predictor subtracts, and the rail is priced at a voltage it never reaches, so the loop settles with real power far above the cap.
     - high
     - The predictor and the prices use the tracked level (the frequency ceiling) of a faulted core and the tracked voltage of a faulted rail in place of the committed target until the fault is cleared.
     - Faulted-core and faulted-rail case of ``alloc_large`` and ``alloc_small``
     - passes
   * - R2-3
     - A core gated part-way through a window has its dynamic and leakage terms zeroed at the close, so most of that window's energy is lost.
     - medium
     - The dynamic term is never zeroed, because a gated core's counts are already zero. Leakage is scaled by the powered cycles of the window plus the retention fraction of the gated cycles.
     - ``est_gating_large``, ``est_gating_small``
     - passes
   * - R2-4
     - A clock-gated core keeps its level, so a wake is charged at the wake level's current step while the core really steps at its old level.
     - high
     - The wake-level cap applies while a core is clock-gated, the clock is enabled only when the ceiling is within it, and a faulted clock channel charges the wake at the ceiling.
     - ``top_wake_clock_gated_large``, ``top_wake_clock_gated_small``
     - passes
   * - R2-5
     - In the small build under uniform load the smallest raise lifts a whole rail's voltage, about 3.5% of the package, so power sits 1.7% below or above a cap between two steps.
     - medium
     - The fill pass may now lift a rail's voltage. The pass that overspends by one lift and then lowers other cores does not fit the 200-cycle budget and is open.
     - Granularity case of ``alloc_large`` and ``alloc_small``, ``top_settle_small``
     - allocator case passes, ``top_settle_small`` fails (known issue)

Review of the rail model, droop response, ramp limiter, idle states and telemetry
---------------------------------------------------------------------------------

The specifications of these five units were reviewed against the
requirements by a reviewer who had no part in them, from the documents only.
The ramp limiter's cases were also run through a small cycle model of its
chapter. Cases marked open are in the known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - RV-1
     - A reset of the block alone while a core is in the middle of its own power-down, with the switch open and power good still high, closes the switch again at once without a ramp grant, and the core leaves reset active with its state lost. A reset between power good and the restore of a wake does the same.
     - high
     - Fixed. A new input, ``warm_rst``, marks a reset of the block alone. During such a reset every core keeps its switch, isolation, clock enable and state, a cut save or restore is run again after reset, and a cut clock wake asks for a new grant. A power-on reset still follows power good.
     - ``top_rv_reset_entry_large``, ``top_rv_reset_entry_small``, ``top_rv_reset_wake_large``, ``top_rv_reset_wake_small``, each with a read in the first cycle after reset
     - passes in both builds and fails with the old reset rule (small build)
   * - RV-2
     - Clock-gated cores all enable their clocks in the first reset cycle, because their power good is high.
     - medium
     - Fixed with RV-1. A clock-gated core stays clock-gated through a reset of the block alone and wakes only through a ramp grant.
     - ``top_rv_reset_clock_gated_large``, ``top_rv_reset_clock_gated_small``
     - passes in both builds and fails with the old reset rule (small build)
   * - RV-3
     - Small requests raised again at once by seven cores of a rail keep the bucket below a large wake step, so round-robin overtaking starves the wake for as long as they continue.
     - medium
     - Fixed. A request that has waited ``RAMP_AGE`` cycles is aged, and while a rail has an aged request only aged requests are granted, each on a full bucket. The ramp chapter states a bound W for every request (211 cycles at the reset values), which the bound checker asserts on every grant.
     - ``ramp_starve_large``, ``ramp_starve_small``, ``ramp_model_checks``, ``top_rv_ramp_starve_large``, ``top_rv_ramp_starve_small``
     - passes, the starved wake granted after 199 cycles in the unit tests and 158 at the top (both builds), never with the old rule
   * - RV-4
     - The ramp limiter grants at most once every three cycles per rail, against one grant per rail per cycle in the plan, so 24 requests take 74 cycles instead of about 28.
     - medium
     - Kept as the design. A grant cancels the two decisions behind it that did not see its charge, which keeps the token accounting exact at one compare-select per stage. The ramp chapter states the rate of one grant per rail every three cycles as the design, and both bounds at that rate.
     - ``ramp_burst_large``, ``ramp_burst_small`` (the bound, measured 73 cycles at ``MAX`` 8, ``TIME`` 0 and the largest ``SIZE`` and ``RATE``)
     - as specified
   * - RV-5
     - A frequency increase granted in the cycles after a droop escalation or a thermal trip is issued to the committed target, because the sequencer sees the new cap three cycles late.
     - medium
     - Fixed. The issued level is also limited by the droop and thermal caps as presented in the grant cycle, and the floor rule is checked on the uncapped level, which covers it. The sequencer chapter gives the rule, and the idle cap and software ceiling keep the slower path for the reasons it states.
     - ``seq_cap_at_grant_large``, ``seq_cap_at_grant_small`` (each cap lowered two, one and zero cycles before the grant), the checker's cap assertion in every test
     - passes
   * - RV-6
     - A release grant that arrives in the first quiet cycle after a new crossing drops throttle or raises the droop cap one cycle after the crossing.
     - medium
     - Fixed. A loud code at the port or a cycle that is not quiet withdraws a waiting request, which drops at once. The ramp limiter qualifies every grant with its request of the grant cycle (DR-19), so the withdrawn request is neither granted nor charged, and a new step is requested only after the release time.
     - ``droop_release_withdraw`` (crossings one to three cycles after the request, grants offered from the crossing cycle to nine cycles later), ``droop_random``, ``ramp_withdraw_large``, ``ramp_withdraw_small``, ``top_seq_withdraw_small``, ``top_seq_withdraw_large``
     - passes
   * - RV-7
     - A droop hold that keeps a voltage decrease waiting also holds back later frequency increases on that rail that need no more voltage.
     - medium
     - Fixed. While a droop hold keeps the decrease waiting, ``VOLT_DOWN`` ends without a request when a core wants an increase, and the next sequence computes the decrease again. The sequencer chapter shows why the order of the two does not matter to the safety rules.
     - ``seq_hold_raise_large``, ``seq_hold_raise_small``, ``top_seq_hold_raise_small``, ``top_seq_hold_raise_large``
     - passes
   * - RV-8
     - Enabled under load, the rail model starts from zero inductor current and rings for tens of microseconds before it follows the circuit within 1 mV.
     - medium
     - Open. The rail model chapter tells you to enable the model while its rail's estimated current is zero.
     - none
     - open
   * - RV-9
     - Setting ENABLE before the first APPLY has been taken steps rails with an all-zero coefficient set.
     - medium
     - Open. The rail model chapter tells you to set ENABLE only after APPLY_PENDING reads 0.
     - none
     - open
   * - RV-10
     - With a scale that has fraction bits, a rail's integer energy differs from the sum of its cores' integer energies by up to seven codes, because only the integer parts are read.
     - medium
     - Open. The 80-bit values agree to the bit; the fractions are not readable.
     - ``tel_random_large``, ``tel_random_small`` (the 80-bit sums, through their carries)
     - open
   * - RV-11
     - A crossing presented in the last reset cycle reaches stretch one cycle late.
     - low
     - Kept. The two-cycle rule is stated for cycles out of reset.
     - none
     - as specified
   * - RV-12
     - A core gated and woken inside a window that it spent active up to then clears its wake-level cap with that window's estimate, before a whole active window after the wake.
     - low
     - Fixed. The idle chapter now clears the hold only when the core has been active from the start of the estimated window up to its estimate, which the idle-state unit already did, and the testbench model follows it.
     - ``top_rv_wake_hold_large``, ``top_rv_wake_hold_small``
     - passes in both builds and fails with the old rule in the testbench model (small build)
   * - RV-13
     - A droop cap raise and the sequencer's following frequency increase are both charged the same current step.
     - low
     - Fixed. A cap raise carries equal levels, so it is charged nothing, and the clock raise that follows it is charged the step.
     - ``droop_cap_charge``, ``top_seq_droop_charge_small`` (the rail's tokens read around each step), ``top_seq_droop_charge_large``
     - passes
   * - RV-14
     - An unmapped word of the telemetry space was said to read 0 in one document and to end in PSLVERR in another.
     - low
     - Fixed. It ends in PSLVERR, as every other unmapped address.
     - ``regblock_large``, ``regblock_small``
     - passes
   * - RV-15
     - The telemetry chapter gave no outcome of the energy proof.
     - low
     - Fixed. The chapter states the proof's widths, depth and result.
     - proof ``tel_energy``
     - proved to depth 18 at reduced widths


Review of the reworked allocator
--------------------------------

The reworked allocator chapter (water-filled equal share, the five other
policies, one fill round and the trim pass, the demand pass and scan) and the
hybrid set point were reviewed against the requirements by a reviewer who had
no part in them, from the documents only. The reviewer ran the chapter's
formulas in small scripts on made-up price tables (1,500 random small-build
cases over every policy, and the cases below). The tests that cover each fix
are named when they are in a testlist.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - RA-1
     - Small build, one busy core and seven idle ones per rail, grant 8 W. The idle cores receive their whole demand, reach level 13 at their own voltage and lift the rail to it, and the busy cores, priced at that voltage, end at level 0 with the priced sum 0.4% over the grant. With the draft's floored-flag rule the package flag was raised, which stops the package controller integrating downward while the package is over its grant.
     - high
     - Fixed. Cores priced at wake activity no longer set their rail's voltage unless every core of the rail is. The rail voltage search lifts a rail only as far as its cores' budgets and its part of the unspent grant pay for every core at the new voltage, so the allocation's price fits the grant unless the floors alone do not. The floored flag is judged at the floors' voltage and is not raised by a lift.
     - ``alloc_large``, ``alloc_small`` (one busy core per rail, ``priority_lift``, and the price check on every allocation)
     - see the verification chapter
   * - RA-2
     - With one fill round, 16 equal cores at level 8 reach 1,332,576 or 1,456,860 and nothing up to 1,564,800, a 7.4% gap, because the other cores of a lifted rail cannot follow the lift in the same round.
     - high
     - Fixed. The first core of a lifted rail pays the lift, and each further core of that rail is charged its raise at the new voltage in the same round. The rail order follows the package order so that a rail's further cores are taken only with its payer.
     - ``alloc_small`` (equal cores at level 8), ``top_settle_small``
     - see the verification chapter
   * - RA-3
     - Equal cores, the trim pass lowers the core that the fill round had just raised to lift its rail, keeps the result, and the priced sum still charges the lifted voltage that no core uses any more.
     - medium
     - Fixed. The trim pass does not lower a core that the fill round raised.
     - ``alloc_small``
     - see the verification chapter
   * - RA-4
     - An allocation before the first commit after reset prices every level at 0 and sends every core to its ceiling.
     - high
     - Fixed. Such an allocation gives every core its floor, a budget of 0 and no flags.
     - ``alloc_reset_large``, ``alloc_reset_small``
     - see the verification chapter
   * - RA-5
     - Power policy, a rail with one core at level 12 and seven at level 5, count 0, grant well above the held demand. The held levels were priced at each core's own voltage, so the cores at 5 fell to 2 and then 1 under the rail's voltage.
     - high
     - Fixed. Held, raised and cut levels are priced at the rail's committed voltage.
     - ``alloc_large``, ``alloc_small`` (power policy, mixed rail)
     - see the verification chapter
   * - RA-6
     - Power policy, 16 of 64 cores power-gated and count 8. The ranks counted the gated cores, which have the lowest power, so no active core was raised.
     - medium
     - Fixed. Four orders rank the cores, with cores that can be raised first in the raise orders and cores that can be cut last in the cut orders.
     - ``alloc_large`` (power policy with gated cores)
     - see the verification chapter
   * - RA-7
     - A faulted core with tracked level 15 was priced at its floor frequency and given level 2, so with the core really at 15 the package ran 18.7% over the grant.
     - medium
     - Fixed. A faulted core is pinned at its tracked level, priced there, and takes no share.
     - ``alloc_large``, ``alloc_small`` (faults)
     - see the verification chapter
   * - RA-8
     - The draft's step list, each pricing pass run back to back, adds up to 205 cycles at the large build, 216 with commit work first.
     - medium
     - Fixed in the schedule. The search steps overlap rail by rail as in the present design, and the schedule section gives each step's length as measured.
     - ``alloc_large`` (latency per policy)
     - see the schedule section
   * - RA-9
     - The demand bank could swap in the cycle of ``budget.valid``, before the allocation is pending, and mix old keys with new demands.
     - medium
     - Fixed. The bank does not swap in a cycle with ``budget.valid`` high.
     - ``alloc_large``, ``alloc_small`` (results during the scan)
     - see the verification chapter
   * - RA-10
     - Cores capped to level 0 after the demand pass still count in the keys, so 6.2% of the remainder was left unshared.
     - low
     - Accepted. The fill and trim passes spend part of it, and the next demand pass uses the new caps.
     - none
     - accepted
   * - RA-11
     - The reciprocal was said to be within 3 codes of its bound, and it is up to 6 codes below it.
     - low
     - Fixed in the chapter.
     - ``alloc_cases`` (exhaustive check)
     - see the verification chapter
   * - RA-12
     - A count above the number of cores wrapped in the cut threshold and disabled every cut.
     - low
     - Fixed. The count is clamped to the number of cores when it is latched.
     - ``alloc_large`` (count above the core count)
     - see the verification chapter
   * - RA-13
     - The hybrid trim sampled the margin in the start cycle only, so a dip in the middle of every period went unseen, and it acted only below the table voltage.
     - medium
     - Fixed. The loop keeps the smallest margin over the whole period, and a guard margin sets where the trim starts.
     - ``cap_large``, ``cap_small`` (hybrid), ``top_hybrid``
     - see the verification chapter

A second rule for the rail voltage was reviewed the same way and not
adopted: cores whose own-voltage level reached their ceiling would no longer
set their rail's voltage. The reviewer ran both rules in a copy of the
reference model on the unit cases.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - RB-1
     - One busy core with a 3.5 W thermal budget and seven lightly loaded cores per rail, grant 2 W per core. The light cores drop out, the rail follows the busy core to level 8, and the priced sum falls from 55.416 W to 42.550 W of 128 W (large build). The 43% spent under the present rule comes from the thermal budgets, which allow at most about 57.7 W.
     - high
     - Rule not adopted.
     - none
     - not adopted
   * - RB-2
     - One core per rail with a 0.6 W thermal budget among cores with ample budgets, grant 20 W per core. The rail follows the hot core to level 3 and the priced sum falls from 244.358 W to 44.144 W.
     - high
     - Rule not adopted.
     - none
     - not adopted
   * - RB-3
     - Unequal loads with 3.5 W thermal budgets. The new rule spends less at 112 of 161 grants in a sweep of the small build, by up to 4%.
     - medium
     - Rule not adopted.
     - none
     - not adopted
   * - RB-4
     - Power policy, a held core at its ceiling of 12 among cores held at 5. It drops out, the rail falls to 7, and every core moves although the count allows 4.
     - medium
     - Rule not adopted.
     - none
     - not adopted
   * - RB-5
     - Spending falls as the grant rises (small build, 9.931 W at an 8.8 W grant, 5.007 W at 9.6 W), which would give the capping loop a negative gain over part of its range.
     - medium
     - Rule not adopted.
     - none
     - not adopted

The same review noted a fault of the present rule: at low grants a busy core
priced at its floor level at the voltage that lightly loaded cores set can
bring the priced sum above the grant (9.931 W at an 8.8 W grant, small
build). The output guard still holds every budget. It is listed in the known
issues of the README.

The rotation of the fill and trim passes was changed after the top-level
settling test showed package power alternating by about 5% between periods
with equal cores and a steady grant, because each allocation moved the start
index and with it the lifted rail and the lowered cores. The start index now
advances once every 16 allocations. The change was reviewed the same way.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - RC-1
     - The top-level check still advanced the start index after every period, so from the second allocation on it compared equal cores with the wrong rotation.
     - high
     - Fixed. The check takes the start index from the count of allocations since reset, as the chapter states.
     - ``top_control``
     - see the verification chapter
   * - RC-2
     - The unit tests made at most about 100 allocations, so the start index never passed 6, never reached another rail, and never wrapped. A copy of the model whose rotation wraps at 8 gave the same expected files.
     - high
     - Fixed. A new test runs equal cores over a whole turn of the rotation and 32 allocations past the wrap. A copy of the RTL whose rotation wraps at 8 fails it.
     - ``alloc_rotation_large``, ``alloc_rotation_small``
     - passes
   * - RC-3
     - The settling figure that motivated the change was measured with the start index held fixed. Each advance changes as much as one period did before (14 levels and 2 rail voltages in the large build at 2.035 W per core), so an advance inside the 50 measured periods can still leave the 1% band.
     - medium
     - Measured on the design as built by the settling tests.
     - ``top_settle_large``, ``top_settle_small``
     - see the README

The demand of the demand pass was then moved from the effective ceiling to
the software ceiling, after two top-level tests showed cores held at their
capped level for a period after an external-hot or droop cap was lifted. The
change was reviewed the same way, in the reference model.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - RD-1
     - Priority policy, small build, four class-0 cores thermally capped at level 3. Each capped core holds a 3.19 W share it cannot use, class 1 gets nothing, and 20.02 W of a 32 W grant is spent (31.93 W with the demand at the capped ceiling). In a simple integral loop the grant winds up while the cap lasts, and power is 45% over the limit in the period the cap is lifted.
     - high
     - Fixed. The demand is priced at the effective ceiling, and a core whose ceiling rose since its demand pass takes the water level under equal share and Hybrid.
     - Cases ``capped_priority`` and ``ceiling_raised_priority`` of ``alloc_large`` and ``alloc_small`` (at least 99% of the grant priced)
     - see the verification chapter
   * - RD-2
     - Equal share and the other water-filled policies lose the share of a core that stays capped: 29.69 W of 32 W with four cores capped at level 3 (31.86 W before), and 7.2% over the limit when the cap is lifted in the same simple loop.
     - medium
     - Fixed with RD-1.
     - Cases ``capped_equal``, ``ceiling_raised_equal`` and ``ceiling_raised_hybrid`` of ``alloc_large`` and ``alloc_small`` (at least 99% of the grant priced)
     - see the verification chapter
   * - RD-3
     - Inactive cores (a cap at or below the floor) added their demand to the demand sum and the keys, which lowered every demand-weighted share (20.68 W of 32 W with eight gated idle cores, 30.29 W before).
     - medium
     - Fixed. An inactive core is priced at its floor, so its demand is 0.
     - ``alloc_large``, ``alloc_small``
     - passes

Review of the activity, capping, ramp, idle and sequencer changes
-----------------------------------------------------------------

The estimator, allocator, capping loop, ramp limiter and sequencer chapters
were reviewed against the requirements for their changes to the activity per
clock, the saturated flags and ceiling rules, the ramp age rule, the reset of
the block alone, and the sequencer's droop and cap paths. The reviewer had no
part in these chapters and worked from the documents only. The allocator cases were worked in the
reference model at the small build, and the ramp cases in a cycle model of
the ramp chapter. The review found the precision of the activity per clock,
the age bound W, the reset of the block alone state by state, and the
sequencer's cap and droop paths sound.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - RE-1
     - The predictor priced the window's term at the closing level, while ``a`` is now the window's energy per clock at its average frequency. A core that ran at level 4 (4.6 clocks per cycle) was raised to level 12 (11.8) 32 cycles before the close, and the allocation committed level 4 again. With ``A = 5.5 e``, ``Favg = 5.5`` and ``a = e``, ``D = 4.6 e - 11.8 e = -7.2 e``, so the predicted power was ``5.5 e - 7.2 e = -1.7 e`` against a real ``4.6 e`` (2.14 e with the previous activity term). The error enters the Smith predictor of the package loop.
     - medium
     - Fixed. The estimator's bank carries ``Favg`` of every core, and the predictor prices the window's dynamic term at ``a x Favg x s[kw]``. The leakage term is unchanged. The price takes the frequency in place of the level's frequency at the same pipeline stage, so the predictor's length and bound are unchanged. The case now predicts ``4.6 e``. The small build's settling tests still miss their targets after the fix (known issues).
     - ``alloc_large``, ``alloc_small`` (late level change), ``est_smoke_large``, ``est_smoke_small`` (bank ``favg``), ``top_control_policies`` (every predictor term of the small build's policy settling runs)
     - passes
   * - RE-2
     - The estimator chapter said that a clock-gated core keeps its level, but its idle cap is the wake level, so the sequencer lowers it and its clock-gated cycles add the wake level's frequency to the sum. With the unit-case table, a core active for 56 cycles at level 12 and then clock-gated for 200 cycles at wake level 0 is priced at 0.77 of its energy per clock. With a wake level of 15 the core stays at level 12, is priced at 0.22 of it, and can wake at level 15 at up to 4.5 times its price. The activity rule before the change gave the same 0.22, so this is not a regression.
     - low
     - Fixed. A cycle with ``core_clk_en`` low adds 0 to the frequency sum, as a power-gated cycle does, so a clock-gated core is priced at its energy per clock while it ran, whatever level it sat at while its clock was off.
     - ``est_gating_large``, ``est_gating_small`` (clock-gated cores moved to a wake level), ``est_smoke_large``, ``est_smoke_small``
     - passes
   * - RE-3
     - The frequency sum takes the level frequencies of the table active in each cycle, while the rest of the estimate takes the bank active after the close. After a swap at a close to a bank whose level frequencies are 10% higher, every core is priced about 10% high for one window.
     - low
     - Documented and measured. The estimator chapter states the one-window error, a price off by ``fn[l] / fo[l]``, and ``est_bank`` measures the price at the new table over ``A`` of every core that held one level, in windows closed on a swap and in the others. A sum kept for each bank, with the one active after the close taken, is not built.
     - ``est_bank_large``, ``est_bank_small``
     - passes
   * - RE-4
     - The allocator no longer reads ``cfg.level_freq_inv``, but the interface chapter still described ``EST_FREQ.FREQ_INV`` as the reciprocal in use.
     - low
     - Fixed. The field is removed from the register description, the generated header, the register model and the interface chapter, and its lint waiver is dropped.
     - ``regmap_in_step``
     - passes
   * - RE-5
     - The predictor priced the window's term at the table voltage of the closing levels, but the rail slews after a core is lowered and before it is raised, so the window ran at another voltage. Power policy, small build, unequal load, step to 28.64 W: after the step the window's price fell short of the estimate by 1.10 W on average and by up to 4.1 W in single windows, the delta averaged +1.27 W, and the estimate stayed at about 27.5 W.
     - medium
     - Fixed. The window's term is priced at the window's rail scale and average voltage from the estimate bank, with its average frequency. A steady window prices exactly as its level, so the delta is 0 in every window through which the levels held and each rail stayed at its table voltage (none of 1,212 such windows in eight settling runs gave another delta). In the same test the estimate ends at 28.63 W against the cap of 28.64 W.
     - ``cap_pred_price`` (steady windows priced both ways, windows at any scale and voltage against the allocator chapter's formulas), ``top_settle_power_small`` (per-period terms)
     - passes
   * - RF-1
     - The saturated flags counted a core priced at wake activity as full. Its raw activity falls with its frequency, so light cores held at level 0, far below their ceilings, raised ``pkg_saturated``. With ``kp_pkg = 0`` and a limit between the power at level 0 and at level 1, the grant settled just above the floor sum, every upward step was dropped, and raising the limit to 100 W never lifted it.
     - high
     - Fixed. A core is full only at its effective ceiling. A gated core and a core held at the wake level still count through the idle cap.
     - Case ``unsaturated_light_at_floor`` of ``alloc_large`` and ``alloc_small``
     - passes
   * - RF-2
     - Every core whose ceiling rose since its demand pass (``cr``) takes the water level, whatever it can use. Small build, equal share, grant 32 W, four busy cores and twelve cores woken to wake level 2: the allocation prices 17.846 W with the busy cores at level 6, against 31.009 W with the busy cores at level 10 from a bank priced at the new caps. The package is not saturated, so the loop integrates upward on the 41% gap and overshoots once it is spent. A release of external hot gives a plain equal split in the same way.
     - medium
     - Not fixed, with the reason in the allocator chapter. The gap lasts one allocation, because the next allocation uses a bank priced at the new ceilings, and the loop takes one upward step on it.
     - Cases ``wake_first`` and ``wake_after_gating`` of ``alloc_large`` and ``alloc_small`` (compared with the model, priced sums printed)
     - open
   * - RF-3
     - The allocator chapter says that a core whose ceiling fell counts as full, so the loop does not integrate upward on it. Saturation is per scope, not per core. When the thermal cap of core 5 of 16 falls from 15 to 3, its share of about 3 W is unspent, and because the other 15 cores are below their ceilings the package still takes its upward step (0.125 x 2.5 W).
     - low
     - Open, wording. The sentence is to be reworded, or the windup of one period accepted and stated.
     - none
     - open
   * - RF-4
     - The capping chapter recommends the gains of the settling tests, which miss the 1% band within 40 periods, without saying what the gains achieve. Its example of about 1.2 W per period for ``ki_pkg`` 0.125 and a 9 W error should read about 1.1 W, because (32 x 9 W) >>> 8 is 1.125 W.
     - low
     - Fixed, wording. The capping chapter now derives the package gains from the loop's model (gain 1, a delay of one or two periods after the predictor, the price resolution against 1% of the cap), gives the stable range, recommends kp 0.125 and ki 0.25, and its example reads 2.25 W for ki 0.25. The settling tests run with these gains. Their remaining misses are held by the allocation's price against the grant, as the known issues state.
     - ``top_settle_large``, ``top_settle_small`` and the other ``top_settle_*`` tests (the settling figures)
     - see known issues
   * - RG-1
     - After a reset of the block alone the ramp limiter runs with the reset values of its registers while cores kept in ``RAMP_POWER`` or ``RAMP_CLOCK``, and cores with a remembered wake, raise their requests in the second cycle after reset. Large build, ``RAMP_CONCURRENT`` 1 and ``RAMP_TIME`` 200, all 64 cores woken at once (about 1,600 cycles of stagger per rail), and a reset of the block alone 50 cycles later, when one core per rail has been granted. The seven others of each rail are decided from 4 to 22 cycles after reset, with ``MAX`` 8, ``TIME`` 0 and every step 0 (the charged level is 15 before the initialization, and ``RAMP_STEP[15]`` is 0). They close their switches from 8 to 26 cycles after reset, 56 switches within 19 cycles (42 ns), charged nothing. Software cannot write the limit, the time and 16 steps again in that time. This is the inrush that R2-1 and RV-1 prevent.
     - high
     - Fixed as DR-18. The ramp registers reset to their slowest safe values, the buckets come out of every reset empty and a reset with ``warm_rst`` high holds every slot for 65,535 cycles, so no switch closes before the longest hold has passed and one largest step has refilled.
     - ``ramp_reset_large``, ``ramp_reset_small``, ``ramp_check_large``, ``ramp_check_small``, ``top_reset_ramp_large``, ``top_reset_ramp_small``
     - passes
   * - RG-2
     - The interface chapter said that reset leaves a powered core running. With ``warm_rst`` high, a clock-gated core keeps its clock off and a core in the middle of its entry stays isolated.
     - low
     - Fixed. The reset paragraph of the interface chapter gives that rule for a power-on reset and lists what a reset of the block alone keeps, as the idle chapter does.
     - ``top_rv_reset_entry_large``, ``top_rv_reset_entry_small``, ``top_rv_reset_clock_gated_large``, ``top_rv_reset_clock_gated_small``
     - see RV-1 and RV-2
   * - RG-3
     - The reset value 128 of ``RAMP_AGE`` is above B only for fast settings of the other ramp registers (``MAX`` 8, ``TIME`` 0, the largest ``SIZE`` and ``RATE``). With ``SIZE`` 16 A, ``RATE`` 1/256 A per cycle, steps of 1 A, ``MAX`` 8, ``TIME`` 0 and a burst of 24 requests, B is 6,192 cycles, and at ``AGE`` 128 the last grant comes about 5,900 cycles after the burst is raised, against about 2,065 without aging. This is still within B and W.
     - low
     - Documented. The ramp chapter already asked for ``AGE`` at or above B, and now gives the reason for the reset value and tells you to set ``AGE`` again when you change ``RATE``, ``SIZE`` or the steps. Granting an aged request as soon as its own step fits, oldest first, is not built.
     - none
     - documented
   * - RH-1
     - The initialization sends ``cfg.init_level`` to every core whatever the droop and thermal caps, and the caps lower a core only after the initialization. A thermal trip, external hot or droop escalation present during the initialization's full-range slew is therefore passed over. Voltage safety holds, because the rail is at its top code. RV-5 covers the increases of a running sequence only.
     - low
     - Fixed. The clock step of the initialization sends each core ``cfg.init_level`` lowered to its software ceiling and its thermal, droop and idle caps as ``committed`` sees them, and to the droop and thermal caps of the request's own cycle. A core whose cap falls during that step is lowered again as soon as its clock channel is ready. A cap that falls during the full-range slew is obeyed by the clock step, because no clock is set before it. The critical shutdown reaches the sequencer as a thermal cap of 0. The sequencer chapter gives the rule, and the bound checker asserts that every request of the initialization is at or below ``cfg.init_level`` and the droop and thermal caps of its cycle.
     - ``seq_init_caps_small``, ``seq_init_caps_large``
     - passes

Review of the ramp, droop, sequencer, allocator, capping and estimator changes
------------------------------------------------------------------------------

The ramp limiter, droop response, sequencer, allocator, capping loop and
estimator chapters were reviewed against the requirements for their changes to
the ramp limiter's reset values and withdrawal, the droop response through a
reset of the block alone, the sequencer's initialization under caps, the
allocator's rail voltage search and band, the capping loop's model and gains,
the signed hybrid guard, and the estimator's frequency sums. The reviewer had
no part in these chapters and worked from the documents only. The reviewer ran
the loop model's roots and a random-delay step response in a short script.
The cases that held were the ramp arithmetic at the reset values, withdrawal
in each cycle of a decision, repeated droop withdrawals, throttle through a
reset of the block alone, the initialization with a cap falling after issue,
the removal of ``FREQ_INV``, the allocator's latency sums, the monotone fits
of the rail voltage search, the band edges, the floored flag at ``kf``, the
loop model's roots and stability limits, the predictor's delay, the signed
guard's range and the table-swap ratio. The faults below were fixed in the
chapter and then in the RTL, except where the outcome says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - RV2-1
     - Small build, unit table f(l) = 1.0 + 0.9 l. A core above ``min_activity`` runs 128 cycles and is clock-gated 128 cycles in every window at wake level 2 (2.8 clocks per cycle), and its rail stays at the table voltage. ``Favg`` is 1.4 and ``U`` is its energy per clock E, so the window term is 1.4 E, what was measured, and the target term 2.8 E. The delta stands at 1.4 E, the core's whole dynamic power, in every window. Eight such cores at 0.1 W each hold the loop 0.8 W (2.6%) under a 30.4 W cap. Before clock-gated cycles were dropped from the sum, the delta was 0.
     - high
     - Fixed. The estimator keeps a second sum, ``wsum``, in which a clock-gated cycle counts at the level in force, and publishes its average as the bank's ``favg``. ``U`` still comes from the sum over clocked cycles, so the allocation's price is unchanged. The predictor's window term ``U x favg`` and target term ``U x level_freq`` then assume the same duty, and the case gives a delta of 0. Power-gated cycles add nothing to either sum, as before.
     - ``cap_pred_price`` (200 pairs of windows through the estimator's frequency sums, eight cores with stopped clocks, core 0 as in the case), ``est_gating_large``, ``est_gating_small`` (bank ``favg`` to the bit, core 0 of each rail as in the case), ``est_smoke_large``, ``est_smoke_small``
     - passes
   * - RV2-2
     - Rail 0 has all floors at 0. Core 0 is hot, with ``TB[0]`` 0.2 W below ``fp[0]`` 0.6 W, and cores 1 to 7 are busy with large budgets. Every rail voltage above 0 prices core 0 above its thermal budget, so ``fits`` fails, the rail stays at ``kf`` and the seven busy cores at level 0. In the fill pass ``vok`` is false because of core 0 and no core can be raised. One hot core holds its whole rail down for as long as it is hot.
     - high
     - Fixed. A thermally floored core (``fp > TB``) is exempt from the thermal clause of ``fits`` and from ``vok``. It stays at its floor and raises its own ``thermal_floored`` flag, and the rail's other cores pay for its price at the lifted voltage.
     - ``alloc_large``, ``alloc_small`` (``hot_core``)
     - see the verification chapter
   * - RV2-3
     - Small build, grant 24 W. Rail 1's cores are inactive with ``F[1]`` 10 W, and core 8 is thermally floored (``TB`` 0.5 W, ``fp`` 1.25 W). Rail 0 has ``F[0]`` 10 W. ``BR[1]`` is 9.25 W although rail 1 is priced at 10 W, so ``E`` is 0.375 W and the package is priced at 24.375 W with ``pkg_floored`` clear.
     - medium
     - Fixed. ``BR[r]`` sums ``max(B[c], fp[c])``, so ``E`` and ``A[r]`` count no floor price as unspent, and the price fits the grant unless the floors alone do not.
     - ``alloc_large``, ``alloc_small`` (``floored_slack``), price check of every allocation in ``alloc_cases``
     - see the verification chapter
   * - RV2-4
     - Power policy. A rail holds core A with ``hh`` 3 W and core B with ``hh`` 0.5 W, ``HR`` 3.5 W, ``Q`` 3.6 W, and the grant inside the band. The rail's water level fills on demand, 1.8 W, so A's rail limit is 2.8 W against its held price of 4 W, and A is cut although every budget holds.
     - medium
     - Fixed. Inside the band each active core's rail share is at least its held share ``hh``. Its budget stays at most ``fp + hh``, and the band holds only while ``HR[r] <= Q[r]``, so the rail's budgets fit.
     - ``alloc_large``, ``alloc_small`` (``band_rail_water``), ``alloc_share_large``, ``alloc_share_small`` (band holding shares above a rail's water level)
     - see the verification chapter
   * - RV2-5
     - One busy core per rail and light cores above ``min_activity``. An allocation with each rail at level 15, the busy core at 5 and the light cores at 15 fits every budget (55.3 W of 128 W). ``pick`` lets the busy core fall one level only, so its thermal budget fails at high rail voltages and the whole rail stays low, 46.8 W of 128 W. The light cores are not ``full``, so the package integrator winds up.
     - medium
     - Open. The chapter now says that the demands are not served and the integrator winds up. A fallback to the highest fitting level is a level search for every core and candidate voltage, about ``4 x NUM_RAILS`` cycles per rail search step, against 12 cycles left of 200 in the large build. Its longest latency is 188 cycles, for a commit 6 cycles after a capping result that abandons an allocation.
     - ``alloc_large``, ``alloc_small`` (one busy core per rail, priced sums in the spending table)
     - open
   * - RV2-6
     - The capping chapter and RE-5 say the window term is priced at the window's rail scale and average voltage, but the allocator chapter, the only formula, still priced it at the table voltage of the closing levels. A model written from the chapters reproduces the old standing delta (Power policy, small build, step to 28.64 W, 1.1 W mean shortfall).
     - medium
     - Fixed in the chapter. The allocator chapter's *Predictor* section gives the window term ``W(c)`` with ``S[r]`` and ``Vavg[r]`` from the estimate bank and the leakage interpolated at ``Vavg``, as the price pipeline computes it.
     - ``cap_pred_price`` (12,000 windows at any frequency, scale and voltage against the formula)
     - passes
   * - RV2-7
     - Rail 0 droops, and cores 0 to 7 are escalated to droop cap 3, at level 3 and throttled. A reset of the block alone set the droop cap to 15 and kept throttle. Once software set ``LOOP_EN``, the initialization sent level 10 to all eight cores in the same cycles, with no ramp grant, on a rail that may still be drooping.
     - medium
     - Fixed on the droop side. A reset of the block alone keeps each core's droop cap as it keeps throttle, and a power-on reset sets it to 15. After the reset the cap rises only through granted cap steps, one level each, after the throttle release. The sequencer side (initial levels under the caps) is in the sequencer chapter. On the sequencer side, together with RV2-8: The droop cap is kept through a reset of the block alone (droop chapter), so the escalated cores have a cap below 15 when the initialization starts. The voltage step sends them level 0, the clock step leaves them there, and the first sequence raises each one through the ramp limiter. Cores of the rail whose droop cap is 15 still get their initial level together in the clock step, as after a power-on reset. The sequencer chapter states this.
     - ``droop_warm_throttle`` and the droop checker (``cap_kept_warm``, ``cap_opened_cold``), ``seq_init_caps_small``, ``seq_init_caps_large``, ``seq_init_volt_caps_small``, ``seq_init_volt_caps_large``, the bound checker (``init_request_zero``), ``top_droop_warm_cap_large``, ``top_droop_warm_cap_small`` (caps of three escalated cores kept through a reset of the block alone, the initialization at most at each cap, one granted step at a time after the throttle release, 15 after a power-on reset)
     - passes
   * - RV2-8
     - First enable, rail 0's regulator never acknowledges, so ``vreg_timeout`` holds the rail in its voltage step until software clears the fault. Core 0 trips (thermal cap lowered, or 0 for a critical sample). No clock request was issued in the voltage step, so the core kept its frequency from before the reset for as long as the fault stood, and for the full-range slew (about 40,000 cycles) without a fault.
     - medium
     - Fixed. In the voltage step a core whose caps (software ceiling, thermal, droop and idle, and the droop and thermal caps of the present cycle) are below its ``last_req`` (15 after reset) is sent level 0 as soon as its clock channel is ready, also while the rail or the core is faulted. Level 0 is safe at any voltage the rail can be at, because every code the sequencer sends is at least ``op_vmin[0]``. The cap itself is not sent, because the core may run below it on a rail below ``op_vmin`` of the cap. Such a core is not sent its initial level in the clock step and is raised by the first sequence through the ramp limiter. The bound checker's rail model now starts at ``op_vmin[0]`` on the first acknowledge instead of 0, and it asserts that a request issued before ``vfloor`` reaches ``op_vmin[15]`` is for level 0.
     - ``seq_init_volt_caps_small``, ``seq_init_volt_caps_large`` (a regulator that never acknowledges, caps at the enable, a thermal trip and a software ceiling during the fault), ``seq_init_caps_small``, ``seq_init_caps_large``, the bound checker (``init_request_zero``) and the safety proof's helpers
     - passes in the unit tests, ``seq_safety``, ``seq_handshake`` and ``seq_cover`` pass on this RTL
   * - RV2-9
     - A release request is high and the limiter's grant comes in cycle t, the cycle in which a crossing first reaches ``droop_code``. The request was dropped only at the end of t, so the grant in t took effect: throttle fell for a cycle, or the cap rose by one, and the step was charged.
     - low
     - The exception is stated. The droop chapter (Withdrawal) gives the one-cycle case: a grant in the cycle in which a crossing first reaches ``droop_code`` takes effect, because the code is registered at the port and the crossing withdraws the request one edge later. Throttle and stretch are then raised again within the two-cycle bound. The unit shows its registered request to the limiter only in a quiet cycle of the registered code, so every grant takes effect and a level write still withdraws in its first cycle. A combinational withdrawal by the port code was tried first and put the ``droop_code`` input through the limiter's grant qualification to its slot registers, which failed the full synthesis of the large build by -306.6 ps with ideal clocks.
     - ``droop_release_withdraw`` (a grant in the crossing cycle is taken, grants in each of the nine cycles after it get no effect), ``droop_random``, the droop checker (``request_quiet``, ``throttle_grant_effect``, ``cap_grant_effect``, ``request_withdrawn``), ``top_seq_withdraw_small``, ``top_seq_withdraw_large``, ``top_droop_latency_small``, ``top_droop_escalate_small``
     - passes in the unit tests and at the top level, both builds of ``top_seq_withdraw``
   * - RV2-10
     - Every ``RAMP_STEP`` entry reset to 0xFFFFFF, so a frequency increase (``full`` 0) cost ``max(STEP[to] - STEP[from], 0)`` = 0. After a power-on reset a sequencer increase raised in cycle a was granted in cycle a+4, against the chapter's first grant no earlier than J cycles after reset.
     - low
     - Fixed. ``RAMP_STEP[l]`` resets to 0x0FFFFF + 0x100000 l, rising to 0xFFFFFF at level 15, so J, F, G, E, W and B at the reset values are unchanged, an increase costs 0x100000 a level and a wake to level 0 costs 0x0FFFFF. The ramp chapter states ``full`` for every request class and gives the first grant with a nonzero step as no earlier than 1,048,575 cycles after reset. The register map generator gained a reset value that rises with the entry index.
     - ``ramp_model_checks``, ``ramp_reset_large``, ``ramp_reset_small`` (one-level increases at the reset values), ``regblock_large``, ``regblock_small``, ``top_reset_ramp_small``, ``top_reset_ramp_large``
     - passes in the unit tests and in ``top_reset_ramp_small`` and ``top_reset_ramp_large``, which read the rising reset values
   * - RV2-11
     - Small build, ``init_level`` 8, ``sw_floor[0]`` 10, caps 15. Rail 1's regulator acknowledges 500 cycles after rail 0's. Rail 0 starts normal sequencing first, and its first sequence raises core 0 to 10 before ``init_done`` rises. A lower target in the start cycle or a clock timeout also breaks the claim that every core is at ``init_level`` when ``init_done`` rises.
     - low
     - Fixed in the chapter. The claim is stated per rail, in the cycle in which the rail starts normal sequencing, for cores whose requests of the initialization completed with clean handshakes. Such a core is then at level 0 if it was sent level 0 in the voltage step and otherwise at the initial level of its last request in the clock step.
     - ``seq_init_caps_small``, ``seq_init_caps_large``, ``seq_init_volt_caps_small``, ``seq_init_volt_caps_large`` (every core checked in the cycle its rail starts normal sequencing)
     - passes in the unit tests
   * - RV2-12
     - (a) With a cap below the floor sum (``PKG_LIMIT`` 10 W, ``pkg_priced`` 15 W) and the activity per clock up 1.4% on every core, the estimate differs from the priced sum by 0.21 W, 2.1% of the cap, inside the conditions of the bound. A grant above the limit does the same. (b) A swap to a table whose frequencies are 10% higher mis-prices one window. The grant moves by ``kp x e`` for one period and by ``ki x e``, which decays at ``rho`` 0.72 to 0.78, so the package is outside 1% for several periods, while the estimator chapter said the loop integrated the error "by ki only".
     - low
     - Fixed in the chapter. The bound is stated as 2% of ``pkg_priced`` plus the rounding codes of each core, which holds in floored periods and above the limit. Fixed, wording. The estimator chapter states the transient: a grant down by up to 3.75% of the package's dynamic power after a 10% swap, and about four periods more than 1% below the limit.
     - settling tests of the testbench (against ``PKG_LIMIT`` in settled periods), ``est_bank_large``, ``est_bank_small`` (the one-window price ratio)
     - passes

Review of the allocator's input latching
----------------------------------------

A read of the allocator's RTL before tape-out found the cases below. The
allocator chapter was changed first and the RTL after it. AL-1 was
reproduced by a unit test before the fix, and the other three were found by
reading the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - AL-1
     - Large build. A ``budget.valid`` in cycle G starts an allocation that runs from G+2 to G+169. Software clears ``LOOP_EN`` and sets it again in cycle n, no later than G+85, and the first period of the loop gives ``budget.valid`` in n+84, inside the allocation. The grant, the rail and thermal budgets, temperatures, ceilings, floors, policy and count were latched again on that result, while the rail floors and active flags stayed from the allocation's start. The allocation mixed two results and two policies, the output guard checked the budgets against the new grant, a level could end above the new ceiling, and the queued second allocation could end up to about 338 cycles after its result.
     - medium
     - Fixed. A capping result that arrives during an allocation, before the cycle in which the output guard ends, abandons it. Nothing is published for the abandoned allocation, and the targets, budgets and flags of the last published one stay in force. The new result is latched in its own cycle and its allocation starts 8 cycles after it, once the price pipelines have drained, so ``target.valid`` comes 176 cycles (large build) or 134 cycles (small build) after the result, and at most 188 or 140 cycles with a commit served in the wait. The bound checker now asserts that no allocation runs in the cycle after a capping result, in place of the assertion that no result arrives during an allocation, and checks targets against the limits of the cycle in which they were formed.
     - ``alloc_race_large``, ``alloc_race_small`` (a second result with another grant, policy and ceilings in 15 steps of a running allocation, including the cycle in which its guard ends and the next one, a result that replaces a pending one, and a commit 0 to 7 cycles after the result), and the bound checker in every allocator unit test
     - passes. Both race tests failed on the RTL before the fix, at the bound checker's assertion that no result arrives during an allocation
   * - AL-2
     - The allocator's idle cycle looked only at a pending allocation, not at ``budget.valid`` of the same cycle, so it could start the predictor or the demand pass in the cycle of the result. The allocation then started in G+3 instead of G+2, and in ``G + NUM_RAILS + 7`` when a commit came in the same cycle, 183 cycles in the large build against the chapter's 182 for a commit in the cycle of the result.
     - low
     - Fixed. No job but the commit work starts in the cycle of a capping result. The control model's job order follows the same rule.
     - every allocator unit test, which checks each latency to the cycle against the model, ``alloc_overlap_large``, ``alloc_overlap_small``
     - passes. Not reproduced by a test before the fix, because the model's job order then had the same fault
   * - AL-3
     - The output guard formed the fallback share in one cycle from two chained 30-bit compare-selects, the minimum of the package and rail slices and then the minimum with the thermal budget, against the rule of one compare-select per stage that the allocator chapter claims.
     - low
     - Fixed. The minimum of the two slices is registered for each rail in the guard's first stage, and the fallback share is formed from it and the thermal budget in the second. The guard's latency is unchanged.
     - proof ``alloc_budget``, whose harness relates the new stage to the inputs it came from, and every allocator unit test
     - ``alloc_budget`` is proved by k-induction at depth 2 at the small build's sizes, tests pass. No synthesis run was made for this change
   * - AL-4
     - The allocator's input latch kept a ceiling without the caps and a rail top of those ceilings, and formed ``demand_ceil`` and ``demand_ceil_volt`` outputs that were left unconnected, with a comment that contradicted the chapter's rule of pricing the demand at the effective ceiling. The live path is the demand ceiling unit.
     - low
     - Fixed. The unused registers, outputs and comment were removed.
     - lint of both builds, every allocator unit test
     - passes

Review of the sequencer and idle-state RTL
------------------------------------------

The RTL of the sequencer and the idle states was read against the sequencer
and idle chapters before tape-out, and the first three cases were confirmed
in short simulations. For each case the chapter was changed first where it
needed it, then a test was written from the chapter and seen to fail on the
RTL as it stood, and then the RTL was fixed. Cases SR-7 to SR-11 come from a
second review of the changed chapters and were handled in the same order.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - SR-1
     - Core 0's clock acknowledge is high from reset, every other device is well-behaved and the loop is enabled. The channel's acknowledge sampler resets to 1, so no stray fault is raised, and no timeout runs outside a request or return phase. After 20,000 cycles ``init_done`` is 0, rail 0 is still in its clock step and no fault bit is set. A regulator acknowledge stuck high from reset holds its rail in the voltage step in the same way.
     - high
     - Fixed. Both channels leave reset in their return phase, so the acknowledge's timeout runs from the first cycle after reset and the channel is not ready until the acknowledge drops. An acknowledge still high in the last cycle of the timeout sets the timeout fault, and the rail or core is then handled as any timed-out channel. An acknowledge high at the end of reset is still not a stray. The sequencer chapter states this under *Handshakes and timeouts*.
     - ``seq_ack_at_reset_small``, ``seq_ack_at_reset_large`` (clock and regulator acknowledge held from reset, fault exactly one timeout after reset, then an acknowledge that drops halfway through the timeout)
     - passes in both builds, and fails on the RTL before the fix (no fault, initialization not done after 200,000 cycles); the small top-level sequencer, idle and fault tests pass, and ``seq_safety``, ``seq_handshake`` and ``seq_cover`` pass on this RTL
   * - SR-2
     - One ``SEQ_SW_LIMIT`` write takes core 0's floor from 0 to 10 and its ceiling from 15 to 5. The floor path was one register shorter than the cap path, so ``committed`` read the old target, then 10 for one cycle, then 5, and a target was seen after 3 cycles instead of 4. The effective target stood above the new software ceiling for a cycle.
     - medium
     - Fixed. The floor path has a second register, so a change of the floor, the ceiling or a cap reaches ``committed`` after three cycles and a target after four, as the chapter gives.
     - ``seq_floor_latency_small``, ``seq_floor_latency_large`` (``committed`` in each of the eight cycles after the write and after ``target.valid``)
     - passes in both builds, and fails on the RTL before the fix (``committed`` 6, 6, 10, 5 after the write, the target after three cycles)
   * - SR-3
     - ``opstate.vforce`` read 0 in the first cycle after reset and ``op_vmin[15] x 200`` from the second, against the chapter and the ``RAIL_VFORCE`` note.
     - low
     - Fixed. The register is loaded with ``op_vmin[15] x 200`` in reset cycles as well. With a reset of one cycle and a table changed just before it, the first cycle still shows the old table's top voltage.
     - ``seq_vforce_reset_small``, ``seq_vforce_reset_large`` (every rail in every cycle from the first after reset to the first request)
     - passes in both builds, and fails on the RTL before the fix (``vforce`` 0 in the first cycle after reset)
   * - SR-4
     - ``down_done`` is a cycle old, so ``FREQ_DOWN`` could end while a clock decrease issued in the cycle before was in flight, against step 1 of the sequence. The voltage step that follows is only ever an increase, so the case was not unsafe.
     - low
     - Fixed. ``FREQ_DOWN`` also waits until no clock request of the rail is high in the present cycle.
     - ``seq_freq_down_race_small``, ``seq_freq_down_race_large`` (core 2 lowered at 30 offsets against the start of a sequence), and a check in every sequencer unit test that no rail leaves ``FREQ_DOWN`` while a clock request of the rail is high
     - passes in both builds. On the RTL before the fix ``seq_freq_down_race_small`` fails (rail 0 left ``FREQ_DOWN`` twice with core 2's request high), and the other small sequencer tests did not trip the check
   * - SR-5
     - The idle timeout limit register had no reset and relied on its load in reset cycles. The unused state code of the idle state machine led to ``FAULT_ENTRY`` without raising the fault, so the core showed no ``IDLE_FAULT``.
     - low
     - Fixed. The limit resets to its longest value, so no wait can time out in the first cycle after reset. The unused code raises the fault as it parks the core. The idle chapter states both.
     - ``idle_bad_state`` (state register forced to the unused code), ``top_idle_timeout_small``, ``top_idle_races_small``
     - passes, and ``idle_bad_state`` fails on the RTL before the fix (no fault). The idle mutants M038 and M039 are killed
   * - SR-6
     - Two comments of the rail engine stood inside the branch before the one they describe. The unused ``NUM_RAILS`` parameters of the idle and droop units carried a history comment.
     - low
     - Fixed. The comments stand above their branches. The top level passes ``NUM_RAILS`` to both units, so the parameters and their lint waivers stay and only the history comments were removed.
     - ``make lint``
     - passes
   * - SR-7
     - Rail 0's regulator acknowledge, or core 0's clock acknowledge, is high from reset and never drops. The timeout fault is set one timeout after reset, and software clears it while the acknowledge is still high. The return phase had ended at the timeout and the idle handshake state has no timer, so the channel stayed not ready with no fault. The rail stayed in its voltage step with ``init_done`` and ``rail_fault`` low, and a clock channel held its rail in the clock step. The same followed a return-phase timeout cleared in normal operation.
     - high
     - Fixed. A clear in a cycle in which the channel is idle with its acknowledge high puts the channel back in its return phase and restarts the timeout, so the timeout fault is set again one timeout after the clear unless the acknowledge drops first. The channel becomes ready only once the acknowledge is low. The sequencer chapter states the rule under *Handshakes and timeouts* and *Faults*.
     - ``seq_ack_clear_high_small``, ``seq_ack_clear_high_large`` (clock and regulator acknowledges held from reset and cleared twice while high, then a clock acknowledge held after a request in normal operation and cleared while high)
     - passes in both builds, and fails on the RTL before the fix (no fault after any of the five clears). The other sequencer unit tests and the small top-level sequencer, idle and fault tests pass
   * - SR-8
     - A power-gated core whose state register took the unused code went to ``FAULT_ENTRY``, whose row drives ``pwr_sw_on`` high, so the switch closed without a ramp grant. After the clear, ``CLOCK_GATED`` dropped isolation with no retention restore.
     - medium
     - Fixed. The unused code leads to ``POWER_GATED`` with the fault set when the switch flop is off or ``pwr_good`` is low, and to ``FAULT_ENTRY`` otherwise. A reset of the block alone keeps the code and the port flops, and the rule applies at the first edge after that reset. The idle chapter states this under *Timeouts*.
     - ``idle_bad_state`` (the unused code in an active core, in a power-gated core, in a powered core with ``pwr_good`` low and in a power-gated core during a reset of the block alone)
     - passes, and fails on the RTL before the fix (each of the three gated cases went to ``FAULT_ENTRY`` and closed the switch)
   * - SR-9
     - ``opstate.vforce`` read ``op_vmin[15] x 200`` until the first regulator request, but the ``OP_POINT`` VMIN fields reset to 0. Until software wrote the table, the voltage in force was 0 after every reset, including a reset of the block alone with the regulators still at full voltage, so the estimator's dynamic power was 0 and the energy counters undercounted. The chapter claimed that the value errs high.
     - medium
     - Fixed. The voltage in force reads the top regulator code (255 x 200) from the first cycle after reset until the first request, whatever the table holds. The sequencer chapter gives the value, and the interface chapter's note on ``RAIL_VFORCE`` gives it too.
     - ``seq_vforce_reset_small``, ``seq_vforce_reset_large`` (every rail in every cycle from the first after reset to the first request)
     - passes in both builds, and the small build fails on the RTL before the fix (44,000, the test table's ``op_vmin[15] x 200``). The top-level testbench's copy of the voltage in force and the interface chapter's note on ``RAIL_VFORCE`` now give 255 x 200 as well. With the old copy, ``top_control`` and both ``top_capped_pricing`` checks failed on the first windows after reset; with the new one they pass
   * - SR-10
     - The chapter said that a device completing, after a reset of the block alone, a request issued before it is faulted as stray. The acknowledge sampler resets high, so an acknowledge that rises during reset or in the first cycle after it is not stray, and if it drops within the timeout no fault is set at all.
     - low
     - Fixed in the chapter, under *Handshakes and timeouts*. The RTL is unchanged.
     - ``seq_ack_at_reset_small``, ``seq_ack_at_reset_large`` (an acknowledge high from reset that drops halfway through the timeout sets no fault)
     - passes in both builds
   * - SR-11
     - The effective-target pipeline resets to 0, so ``cap[c]`` reads 0 in the first three cycles after reset. An enable in those cycles sends every core level 0 in the voltage step, which the chapter did not say.
     - low
     - Stated in the sequencer chapter under *Reset and initialization*. The behaviour is safe and the RTL is unchanged.
     - no test
     - not tested
   * - SR-12
     - A reset of the block alone cuts rail 0's decrease to code 116 short, the loop is enabled 8 cycles after the reset, and the regulator finishes the cut request 32 cycles after the reset, taking code 116. Its acknowledge arrives while the initialization's request for the top code is high, so the sequencer takes it for that handshake, runs the full slew wait and sets every core of the rail to level 6, which needs code 148. The rail stays at code 116. A clock generator that finishes a cut request during a level-0 request of the voltage step is taken the same way.
     - high
     - Fixed. Each channel leaves reset in a restart guard and raises its first request only once its acknowledge has been low for a full handshake timeout. An acknowledge that rises in the guard is waited out and starts the count again, and one that stays high for a full timeout sets the timeout fault. The interface chapter gives the time within which a device must finish a cut request, and the formal harness lets its devices finish one within that time.
     - ``seq_guard_late_finish_small``, ``seq_guard_late_finish_large`` (regulator, then clock generator, finishing a request cut by a reset of the block alone), ``seq_guard_drop_*``, ``seq_safety``, ``seq_handshake``, the bound checker's guard assertions and ``top_restart_late_ack_*`` at the top level (the regulator model finishes a request cut by a reset of the block alone 200 cycles after it, with the voltage-safety checker on)
     - passes in both builds, and the small build fails on the RTL before the fix (the first request 11 cycles after reset, the ack of the cut request taken for it, and rail 0 at code 116 under cores at level 6, which needs 148). With the guard, both ``seq_handshake`` tasks and ``seq_safety`` small_build and one_rail pass, and ``seq_safety`` two_rails and ``seq_cover`` had no verdict in the last run (see the sequencer chapter)
   * - SR-13
     - An acknowledge that rose in the first cycle after reset or later, while no request was outstanding, set the stray fault at once, and one high from reset was never taken as stray. An acknowledge that rose in the guard and stayed high therefore showed as a stray, which software cannot tell from a device fault in normal operation.
     - medium
     - Fixed with the guard. No acknowledge in the guard is stray. One still high a full timeout after reset, or after its rise, sets the channel's timeout fault and interrupt, and the rail or core is handled as a timed-out channel.
     - ``seq_guard_stuck_small``, ``seq_guard_stuck_large`` (regulator and clock acknowledges that rise in the guard and stay high), ``seq_ack_at_reset_*``, ``seq_ack_clear_high_*`` and ``top_restart_stuck_ack_*`` at the top level (acknowledges held high through reset, and one that rises 100 cycles after it)
     - passes in both builds, and the small build fails on the RTL before the fix (stray faults from the rise on). The changed ``seq_ack_at_reset`` and ``seq_ack_clear_high`` pass in both builds
   * - SR-14
     - ``vhigh`` reset to 0 and took the code of the first request, so from the first regulator request until its slew wait ended the voltage in force read the table's top voltage (44,000 with the test table) although the regulator could still be at code 255 after a reset of the block alone.
     - medium
     - Fixed. ``vhigh`` resets to the top regulator code, so the voltage in force reads 51,000 until the first clean handshake's slew wait ends, and a decrease before that waits from code 255.
     - ``seq_vhigh_reset_small``, ``seq_vhigh_reset_large`` (a regulator that never acknowledges its first request), ``seq_vforce_reset_*`` and ``top_reset_reads_*`` at the top level (``RAIL_VFORCE`` read between the first request and its acknowledge)
     - passes in both builds, and the small build fails on the RTL before the fix (44,000 from the first request on)

Review of the top level for tape-out
------------------------------------

The top module was read against the interface and telemetry chapters before
tape-out. The cases below were found by reading, and their fixes were made in
the RTL of the top and in the two chapters. No test was added with the fixes.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - TR-1
     - ``crit_shutdown`` came straight from the thermal manager's flop, which clears only at the first reset edge. In the cycles in which reset is sampled low before that edge, the port kept a shutdown from before the reset, or the flop's unknown value at power-on.
     - medium
     - Fixed. The top forces ``crit_shutdown`` low in every cycle in which ``rst_n`` is low, as it already did for ``pready``, the requests and ``clk_stretch``.
     - ``top_crit_reset_large``, ``top_crit_reset_small`` (a critical sensor code and the external hot input held through two resets of the block alone and two power-on resets, with the shutdown already latched before the second of each, every reset cycle checked, then the rise one cycle after the first cycle out of reset and a read of the thermal and interrupt registers in the first cycle after reset)
     - passes in both builds
   * - TR-2
     - The top accepted any ``NUM_CORES`` and ``NUM_RAILS``, but the rail model's schedule, the sequencer's maximum trees and the ramp limiter's counts are built for eight cores on each of one to eight rails.
     - low
     - Fixed. Elaboration stops with an error when ``NUM_CORES`` is not ``8 x NUM_RAILS`` or ``NUM_RAILS`` is outside 1 to 8. The interface chapter states the rule.
     - none. ``make elab`` and ``make lint`` elaborate only the two supported builds, which shows that the check lets them through.
     - ``make elab`` and ``make lint`` pass. No unsupported size is elaborated
   * - TR-3
     - The top still held a lint waiver for ``droop_code`` and comments that said the droop response and the idle-state unit were not connected, although both are.
     - low
     - Fixed. The waiver and both comments were removed.
     - ``make lint`` (Verilator and slang, which fail on any warning)
     - passes
   * - TR-4
     - The telemetry chapter said that no add in the unit ripples over more than 16 bits in one cycle, but each residency and throttle-reason counter increments a 24-bit half in one cycle.
     - low
     - Fixed in the chapter. The 16-bit rule applies to adds of two operands. The counters are exempt, because an incrementer's carry into a bit is the AND of the bits below it, which synthesis builds as a tree. The RTL is unchanged.
     - none
     - not tested

Review of the idle waits
------------------------

Every wait state of the idle state machine was read against the rule that a
wait which follows a step of the unit is timed, and the unused state code was
read against the retention rules. For each case the idle chapter was changed
first, then a unit test was written from the chapter and seen to fail on the
RTL as it stood, and then the RTL was fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - IW-1
     - A core woken from power gating with the loop running is charged at wake level 4. A reset of the block alone cuts its wake in ``RESTORE``, and the loop is left off. The sequencer's ceiling comes out of reset at 15, so after the restore the core waited in ``CLOCK_WAIT`` until software enabled the loop, and with the loop left off its clock never came on.
     - medium
     - Fixed. The sequencer publishes ``opstate.clk_fresh``. A wake with a fresh clock channel is charged at the ceiling, and a core that reaches ``CLOCK_WAIT`` with a fresh channel and a lower charge asks the ramp limiter again at the ceiling, so its clock is enabled after that grant without the loop. The idle chapter states the rule under *Ramp requests and the clock enable* and *Reset*.
     - ``idle_reset_wake`` (a wake cut in ``RESTORE`` and one cut in ``CLOCK_WAIT``), ``idle_fresh_wake`` (wakes from clock and power gating before the first enable, and a wake with ``init_done`` high and the channel still fresh) and ``top_wake_before_enable_*`` and ``top_wake_warm_loop_off_*`` at the top level. The second fails: the cut wake waits for a new ramp grant at the ceiling, which the ramp limiter, restarted with empty buckets and its slowest refill, gives none of within 2,000 cycles
     - passes. ``idle_reset_wake`` fails on the RTL before the fix (no new ramp request after the restore, clock never enabled). ``idle_fresh_wake`` passes its cases before the first enable on that RTL as well, because ``init_done`` was low, and fails the case with ``init_done`` high (charged at level 4)
   * - IW-2
     - ``CLOCK_WAIT`` had no timeout. A clock generator that never completes its handshake, or a sequencer that never lowers the ceiling, held a woken core in ``CLOCK_WAIT`` with no fault and no interrupt.
     - medium
     - Fixed. ``CLOCK_WAIT`` is timed by ``IDLE_TIMEOUT`` from its first cycle and leads to ``FAULT_ENTRY`` with ``IDLE_FAULT`` set and the wake remembered, so the wake runs again after the clear. It never runs out while the unit waits for the first enable, because such a core has a fresh channel. Every other wait state was checked: the acknowledge waits were already timed, and the idle, wake, clear and ramp-grant waits follow no step of the unit or are bounded by the ramp limiter. The idle chapter lists them under *Timeouts*. No register bit was added.
     - ``idle_clock_timeout`` (clock and power wakes, clear in the timeout's last cycle, wake after the clear with a clock fault), ``idle_wait_timeouts`` (each of the eight timed waits held back), ``idle_states_waits`` and ``top_wake_clock_noack_*`` at the top level (a clock generator that never answers the wake's decrease)
     - passes, and ``idle_clock_timeout`` and the clock case of ``idle_wait_timeouts`` fail on the RTL before the fix (no fault 24 cycles into a 20-cycle timeout)
   * - IW-3
     - The unused state code, reached only by an upset, went to ``FAULT_ENTRY`` whenever the switch was on and powered. From ``RESTORE`` the clear then took the core to ``CLOCK_GATED``, which drops isolation with no restore. From ``RAMP_POWER`` or ``CLOCK_WAIT`` the wake in progress was dropped, so the core stayed gated until a new wake event.
     - medium
     - Fixed. Two shadow flops record whether the domain owes a restore and whether a wake is in progress. A core that owes a restore goes to ``FAULT_WAKE`` and runs the restore after the clear. A wake in progress is remembered when the core goes to ``POWER_GATED`` or ``FAULT_ENTRY``. The idle chapter states the rule under *Timeouts*.
     - ``idle_bad_state_wake`` (the unused code in ``RESTORE``, ``RAMP_POWER`` and ``CLOCK_WAIT``), ``idle_bad_state``
     - passes, and ``idle_bad_state_wake`` fails on the RTL before the fix (isolation released without the restore, and no wake after the clear in each case)
   * - IW-4
     - The bound checker bounded only the waits with a retention request high. An isolated wait for an acknowledge to fall, the wait for power good after the switch opened and the clock wait could last any time without an assertion.
     - low
     - Fixed. The checker tells each timed wait from the ports, counts it as the unit does and asserts that it ends or faults within the timeout.
     - ``idle_states_waits`` (the unit with the checker bound)
     - passes. On a copy of the RTL whose timeout ends one cycle late the assertion fires in the ``ISO_ON`` case, and on the RTL before the fix it fires in the clock case

Review of the operating-point table's reset
-------------------------------------------

The register block was read against the plan's rule that the op-point table
resets invalid. The case below was found by reading, and the fix was made in
the register block, its checker and the interface chapter.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - OT-1
     - The op-point table reset to zeros with ``STATUS.OP_TABLE_OK`` set, because an all-zero table is monotonic. An enable before software wrote the table was accepted, and the initialization then sent every rail regulator code 0 and every core clock-generator code 0, whatever the devices needed.
     - high
     - Fixed. Each level's ``CLK_CODE`` and ``VMIN`` carry a written flag that reset clears, and a per-level compare with the level below is updated on every table write, so the check is a flag AND at enable time. An enable against an invalid table ends in PSLVERR, leaves the loop off and sets the sticky ``IRQ_STATUS.LOOP_REFUSED`` with its interrupt. ``STATUS.OP_TABLE_OK`` resets to 0. The checker asserts that the loop is never on with an invalid table and that the compare vector follows the table.
     - ``regblock_large``, ``regblock_small`` (an enable before the table is written, with a level missing, with one field of a level missing, with a falling frequency code at levels 0, 5 and 15, with a falling voltage code at levels 1 and 12, then with a good table and the lock, and 600 random table writes against the model's check), ``top_smoke_large``, ``top_smoke_small`` and ``top_op_table_enable_*`` at the top level (an enable with no table, a level missing, a falling clock code and a falling voltage code, then a good table that locks)
     - the ``regblock`` tests and both ``top_smoke`` tests pass with ``make test SIM=<name>`` and the simulator of ``tools.mk``, and ``top_smoke_small`` also passes in Verilator. ``regblock_small`` fails on the RTL before the fix, where the enable before any table write is accepted. The Verilator builds of the register block testbench and the large top-level testbench did not finish within the compile time limit on a loaded machine

Review of the restart guard, the table check and the idle waits
---------------------------------------------------------------

The sequencer, idle and interface chapters were read against the plan's
restart and table rules after the guard, the table check and the timed idle
waits were built, and the RTL of the sequencer, idle unit and register block
was read to confirm each case. Nothing was simulated for this review. The
cases below were found at the end of that work and are not yet fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - RV3-1
     - Rail 0's decrease from 200 to 150 times out and the request drops with the fault set. A reset of the block alone clears the fault, the guard ends after a full timeout of low acknowledge, and the initialization asks for the top level's voltage. The regulator, which the interface chapter lets finish a timed-out request at any time, takes code 150 during that request. The handshake counts as clean, the floor becomes the top voltage after the slew wait, and cores are raised with the rail at 150. A clock channel fails the same way with a timed-out raise finished during the initialization's request.
     - high
     - Not fixed. The interface chapter should give every dropped request one deadline (taken within one timeout of the drop, or abandoned), and the formal devices should follow it.
     - none
     - not tested
   * - RV3-2
     - The guard reads the timeout in force. Software writes ``SEQ_VREG_TIMEOUT`` to 100 twenty cycles after a reset of the block alone that cut a decrease short, then the table and ``CTRL.LOOP_EN``. The guard ends about 100 cycles after the reset, and a device that finishes the cut request at cycle 1,000, within the reset timeout it was promised, is taken as the initialization's handshake.
     - high
     - Not fixed. The guard should count at least the reset value of the timeout, and the device deadline should be stated from the reset alone.
     - none
     - not tested
   * - RV3-3
     - With ``IDLE_TIMEOUT`` and ``SEQ_CLK_TIMEOUT`` both at their reset value, a wake reaches ``CLOCK_WAIT`` while a raise is in flight on its clock channel. The generator answers in the last cycle of its timeout, the decrease to the wake level then takes up to another timeout, and ``CLOCK_WAIT`` times out first, so a legal device faults the core.
     - medium
     - Not fixed. Either the idle chapter relates the two timeouts (``IDLE_TIMEOUT`` of at least three clock timeouts and the pipeline) with reset values that meet it, or ``CLOCK_WAIT`` ends on the clock channel's own fault.
     - none
     - not tested
   * - RV3-4
     - The re-issue after a fault clear has no droop, grant or present-cycle cap term. A timed-out decrease is re-issued while a core of the rail droops above the stretch threshold, and a timed-out raise is re-issued long after its ramp slot was released, with no new grant and without the caps of its cycle.
     - medium
     - Not fixed. A decrease should be re-issued only while the droop hold is low, and a raise only through the frequency-increase path with its grant and caps.
     - none
     - not tested
   * - RV3-5
     - A wake charged at level 3 is cut in ``RESTORE`` by a reset of the block alone, and the loop stays off. The core reaches ``CLOCK_WAIT`` with a fresh channel and goes back for a ramp grant at the ceiling, which the limiter, restarted with its slots held and empty buckets, gives only after about 0.3 s. The plan's wake rule enables such a clock at once.
     - medium
     - Not fixed. The plan's rule and the idle chapter disagree. Either the chapter states the bound and the test expects the new grant, or the clock is enabled at once.
     - ``top_wake_warm_loop_off_small``, ``top_wake_warm_loop_off_large``
     - fails (listed as known issues)
   * - RV3-6
     - The reset column of the interface chapter gives 0 for ``CORE_LEVEL.LEVEL``, ``CORE_LEVEL.CEILING``, ``RAIL_VFORCE`` and the ``CORE_IDLE`` fields, while the sequencer and idle chapters and the RTL give 15, 15, 51,000 and the powered state after a power-on reset, and the droop cap and throttle are kept through a reset of the block alone.
     - medium
     - Not fixed. The reset column should give the value after each kind of reset.
     - none
     - not tested
   * - RV3-7
     - The sequencer chapter's proof table was measured before the restart guard. On the current RTL the two-rail safety task and the cover task had no verdict within 65 minutes, and RV3-1 and RV3-2 lie outside the harness.
     - medium
     - Partly fixed. The chapter gives the verdicts with the guard, and ``make formal-release`` runs these proofs.
     - ``make formal-release``
     - see the README's measured results
   * - RV3-8
     - With a timeout of 0 or 1 the guard's held state returns to the count at 2, so the first request comes one cycle later than the chapter gives.
     - low
     - Not fixed.
     - none
     - not tested
   * - RV3-9
     - The unused idle state code reached in ``ACTIVE`` goes to ``FAULT_ENTRY`` with the clock on and isolation off, so the clock stops and isolation rises at the same edge, against the entry order of the idle chapter and the checker's ``clock_off_before_isolation``.
     - low
     - Not fixed.
     - none
     - not tested

Review of the critical shutdown, anti-windup and allocator sampling changes
---------------------------------------------------------------------------

Five faults were found by simulation at the ports of ``msk_pmu``. For each,
a test was written that fails on the RTL as it stood, and the RTL or the
checker was then fixed. The rules that replace the old ones were then given,
with the requirements and the chapters, to a reviewer who had no part in
them, and the cases RV4-1 to RV4-8 are that review's.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - CR-1
     - ``THERM_CRIT`` 0x258, core h reports 0x280 and core g is power-gated with a remembered wake. A reset of the block alone cleared the latched shutdown and the top forced ``crit_shutdown`` low, so g started its wake in the first cycle after the reset and its switch closed once the ramp limiter's slot hold ended. ``THERM_CRIT`` back at 0x3FF never raised the shutdown again.
     - high
     - Fixed. Only a power-on reset clears the latch. A reset of the block alone keeps it, keeps ``crit_shutdown`` high and sets every thermal cap to 0. The interface and thermal chapters state the rule under *Reset*, and the idle chapter under *Thermal events*.
     - ``therm_critical_warm_*``, ``therm_reset_*``, ``top_crit_warm_reset_*``, ``top_crit_reset_*`` and the thermal checker's ``critical_kept_in_warm_reset``
     - passes; the unit and top-level tests fail on the RTL before the fix
   * - CR-2
     - A power wake waiting in ``RAMP_POWER`` when the shutdown rose, or one cut by a reset of the block alone under the shutdown, closed its switch at its ramp grant (also RV4-6).
     - high
     - Fixed. Under the shutdown such a core goes back to ``POWER_GATED`` with its wake remembered, at its grant or, after a reset of the block alone, before it raises its request again.
     - ``idle_crit_wake``, ``idle_states_critical`` and the checkers ``no_switch_closing_while_critical`` and ``no_wake_start_while_critical``
     - passes; both tests fail on the RTL before the fix
   * - CR-3
     - With the shutdown kept through a reset of the block alone, no ``critical_set`` pulse follows and the reset clears ``IRQ_STATUS.CRITICAL``, so software cannot see why no core wakes (also RV4-7).
     - medium
     - Fixed. A reset of the block alone loads ``IRQ_STATUS.CRITICAL`` from the kept shutdown. ``IRQ_ENABLE`` still resets to 0.
     - ``regblock_crit_reset_*``, ``top_crit_reset_*``
     - passes
   * - AW-1
     - The priced-sum clamp of the capping loop only ever lowered the integrator. With the reset gains and tables that priced every core at 0, every rail and thermal budget stayed at 0 for good. A core whose ceiling was held at 2 and then raised kept its thermal budget at the price of level 2. With package gains, the package integrator was held at 0 while saturated, so the first cap took the grant to 0 and package power to 5% of the cap.
     - high
     - Fixed. A saturated scope whose step is not negative takes its priced sum, bounded by max, as its integrator, so it follows the priced sum up as well as down. The capping chapter states one rule under *PI arithmetic*.
     - ``cap_zero_gain_*``, ``cap_windup_release_*``, ``cap_windup_follow_*``, ``cap_windup_priced_*``, ``top_windup_*``, ``cap_recover`` and ``msk_cap_pi_chk``
     - passes except ``top_windup_ceiling_raise_small`` (see the README's known issues); the unit and top-level tests fail on the RTL before the fix
   * - RV4-1
     - The first form of the new rule held the integrator at max whenever ``ki`` was 0. With ``kp`` 0.125 and ``ki`` 0, a package saturated at a priced sum of 12 W with 88 W of error got a grant of 200 W (its max) instead of 23 W, so a mass wake met the full max.
     - medium
     - Fixed. The integrator is held at max only when both gains are 0. With ``ki`` 0 alone the ordinary rule applies.
     - ``cap_windup_kp_only_*``, model checks of ``pi_step``
     - passes; fails on the first form of the rule
   * - RV4-2
     - A short droop cap on a core whose thermal integrator had settled at 3.0 W makes its thermal scope saturated at the capped price (0.8 W), so the integrator follows it down. Once the cap is released it climbs back only by ``ki`` times a small error, about 17 periods with the temperature one code below the limit.
     - medium
     - Not fixed. The clamp before the change did the same. Leaving droop-capped cores out of a thermal scope's saturation would avoid it.
     - none
     - not tested
   * - RV4-3
     - With ``kp`` 0, a saturated scope's grant is exactly its last priced sum, so a rise in activity in the next window lowers cores for one period although the limit leaves room.
     - low
     - Not fixed. The capping chapter recommends a nonzero ``kp``.
     - none
     - not tested
   * - AS-1
     - The allocator's commit work read ``level_freq``, the leakage grid, ``op_vmin``, ``min_activity`` and ``wake_activity`` while it ran, which can be after the next window close or a table swap, so a commit mixed the configuration of two windows.
     - medium
     - Fixed. The five fields are copied in the ``window_done`` cycle, and the commit work reads only the copies. The allocator chapter names them under *Grant-independent work*.
     - ``alloc_sampling_*``, ``top_sample_swap_large``, ``top_sample_wake_activity_small``, ``top_sample_control``, ``top_sample_decided``
     - passes; fails on the RTL before the fix
   * - AS-2
     - The predictor priced rail r at the committed levels of cycle P-1+r and its maximum ``kc`` at those of P-2+r, so rails of one run were priced at different levels and ``kc`` could be below ``lc``. The demand pass took the levels of the cycle before its first.
     - medium
     - Fixed. Each job takes one set of committed levels in its first cycle and forms ``kc`` from that set. The allocator chapter states it under *Predictor* and *Demand pass*.
     - ``alloc_sampling_*``, ``top_sample_levels_*``, ``top_sample_levels_power_small``, ``top_sample_levels`` and the checker's ``a_pred_one_set`` and ``a_pred_rail_top``
     - passes; fails on the RTL before the fix
   * - RV4-4
     - Commits run every 256 cycles whether or not the loop is enabled. If software writes the op-point table just after a ``window_done`` and enables the loop before the next, the first allocation uses a commit whose voltages were all 0, prices every core at leakage only and sends every core to its ceiling, and the next one floors them.
     - medium
     - Not fixed. Enable the loop at least one window after the last table write.
     - none
     - not tested
   * - RV4-5
     - The sampling rule first named "every field that the commit work reads", while the demand pass takes ``pol_class`` in its own first cycle, so the two texts gave two outcomes for a class written just after ``window_done``.
     - low
     - Fixed in the chapter, which names the five copied fields and keeps ``pol_class`` in the demand pass's first cycle.
     - ``alloc_sampling_*``
     - passes
   * - RV4-8
     - A power-on reset on a die still above its critical limit clears the shutdown while ``THERM_CRIT`` returns to 0x3FF, so wakes run until software writes it.
     - low
     - Stated. The interface chapter tells software to write ``THERM_CRIT`` first after such a reset.
     - none
     - not tested
   * - RC-1
     - A read whose setup phase is the last cycle of a reset and whose access phase is the first cycle after it is legal and ends after 5 wait states, but the register block checker counted that first cycle as a wait and failed ``a_bounded_wait``.
     - medium
     - Fixed in the checker, which counts waits from the cycle after the one the block treats as the setup phase. A copy with the bound lowered by one still fires on an ordinary telemetry read.
     - ``top_reset_first_read_*`` in ``make test`` and ``make sim-checks``
     - passes; fails with the checker before the fix

Review of the rule for the moves of Power and Gradient
------------------------------------------------------

After a mass wake under Power or Gradient the package integrator wound up
while the cores climbed one level per period, because no core reached its
ceiling and ``pkg_saturated`` stayed low. ``top_wake_policy_*`` was written
first and failed on the RTL as it stood (package power 44% to 59% above the
cap). The first rule for the allocator's used-up moves was then given, with
the requirements and the allocator and capping chapters, to a reviewer who
had no part in it. MW-1 to MW-6 are that review's cases, checked on a closed
loop of the reference model. MW-7 and MW-8 were found by the settling and
mass-wake tests on the rules that followed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - MW-1
     - The first rule judged the moves used up on the share raise (the core after the ``N`` raised ones would also fit the remainder). With ``POL_COUNT`` 0 the share raises nothing, the fill round stops at a raise that does not fit, and the package was still flagged, so the small build stalled 6.2% below the cap.
     - high
     - Fixed. ``mu`` is judged on the fill round: it holds when the fill round took every raise that its rails let through.
     - ``control_model_checks``, ``alloc_large``, ``alloc_small``
     - passes
   * - MW-2
     - With every core of a rail on one level every raise lifts a rail, the band holds, and the first rule turned ``mu`` off while the fill round lifted every core one level per period. The integrator wound up to 27% above the cap in the model.
     - high
     - Fixed by the fill-round form, which does not look at the band.
     - ``top_wake_policy_*``
     - see the README
   * - MW-3
     - The first rule held the package saturated while the fill round, which ``N`` does not limit, spent the grant, so the loop ran on ``kp`` alone and settled in 41 periods against 15.
     - high
     - Fixed by the fill-round form.
     - ``top_wake_policy_*``
     - see the README
   * - MW-4
     - With ``POL_COUNT`` at ``NUM_CORES`` the cut branch lowers every core that can be cut, which drops the price by about 8%, and the next raise puts them back, a limit cycle of about 5% that is not caused by the rule.
     - medium
     - Fixed by the cut that stops once its savings cover the excess (MS-8).
     - ``top_wake_policy_power_max_*``, ``top_wake_policy_gradient_max_*``, ``alloc_share_*``, ``alloc_cases``
     - see the README
   * - MW-5
     - Saturating a rail or thermal scope under ``mu`` set its integrator to its priced sum, and the budget that gave refused the next period's raises itself, so the flag never cleared. A tie between the rail and package limits also counted an inactive core as rail-bound (not a fault, because an inactive core is at its ceiling).
     - medium
     - Fixed by leaving rails and thermal scopes out of ``mu``. They take flags of their own since (MS-1).
     - ``control_model_checks``
     - passes
   * - MW-6
     - The two chapters described the scopes that ``mu`` marks in different words, and "bound by" was not defined at the ceiling or the floor.
     - low
     - Fixed. The allocator chapter defines ``mu`` and ``pkg_moves_used`` once, and the capping chapter gives the integrator rule.
     - none
     - not tested
   * - MW-7
     - With ``mu`` saturating the package, its integrator went to the priced sum every few periods near the cap, whenever the only raises left needed a rail lift that waited for other cores. The settling tests of Power and Gradient ended 1.4% to 3.3% below the cap after 50 periods.
     - high
     - Fixed. ``mu`` is a flag of its own (``pkg_moves_used``) that bounds the package integrator at the set point and never pulls it down.
     - ``top_settle_power_*``, ``top_settle_gradient_*``, ``cap_windup_moves_*``
     - see the README
   * - MW-8
     - A plain hold of the integrator under ``mu`` removed the overshoot but left the climb to ``kp`` alone, and the large build was still 2.4% to 5.6% below the cap after 50 periods. A bound at the set point in every ``mu`` period then held Power on the small build 2.6% below the cap, because near the cap Power alternates between a cut and a raise and the integrator could not make up the difference.
     - high
     - Fixed. The bound applies only while the error is above an eighth of the set point.
     - ``top_wake_policy_*``, ``cap_windup_moves_*``
     - see the README

Review of the moves bound of every scope
----------------------------------------

After a mass wake under Power and Gradient the rail integrators still wound
up, because a rail is saturated only with every core at its ceiling, and
``top_wake_rail_*`` was written first: on the RTL before the change, rail
current peaked 31% to 63% above its limit in seven of its eight Power and
Gradient runs. The rule of moves flags for every scope, bounded at the
priced sum, was then given with the requirements and the capping and
allocator chapters to a reviewer who had no part in it. MS-1 to MS-7 are
that review's cases, worked by hand and by a small script of the loop, and
MS-8 and MS-9 were found by the mass-wake and settling tests on the rules
that followed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - MS-1
     - With the package's flag alone, a rail whose cores climb one level a period is never saturated, and its integrator kept stepping up: the rail budget reached several times what the rail draws at its limit.
     - high
     - Fixed. Each rail and core has a moves flag of its own (``rail_moves_used``, ``thermal_moves_used``), and while it is set the integrator rises no further than the scope's priced sum.
     - ``top_wake_rail_*``, ``cap_windup_moves_*``, ``cap_random_*``, ``cap_recover``
     - see the README
   * - MS-2
     - A rail's budget also binds through its water level: a busy core is held below its present level while every raise of the fill round fits, so the flag stayed set and the rail stalled below its limit with a positive error.
     - high
     - Fixed. A rail's flag is clear while one of its cores has ``LIMIT_RAIL`` as its reason, and a core's while its reason is ``LIMIT_THERMAL``.
     - ``alloc_cases`` (``power_rail_bound``, ``power_thermal_bound``), ``control_model_checks``
     - passes
   * - MS-3
     - Bounding the package at its priced sum within an eighth of its set point stalls it: near the cap the flag is raised in the low phase of Power's cut and raise alternation, so the integrator only falls.
     - high
     - Fixed. Within the eighth the package runs by the ordinary rule. The priced-sum bound there held ``top_wake_policy_power_small`` 4.19% below the cap after 50 periods.
     - ``top_wake_policy_power_small``, ``cap_windup_moves_*``
     - passes
   * - MS-4
     - The capping testbench, the reference model, the offline control check and the capping proof still had the package-only rule, and ``cap_random_*`` failed on the new flags left at random values.
     - high
     - Fixed. Each of them carries the rule, and the allocator testbench compares the new flags.
     - ``cap_*``, ``alloc_*``, ``control_model_checks``, ``cap_recover``, ``top_control_*``
     - passes
   * - MS-5
     - The bound never lowers an integrator that is already high: one that started at max after the enable, or that climbed to max while another limit bound, stays there while its flag is set and its error is positive, and a later climb then meets that budget.
     - medium
     - Not fixed. The capping chapter states it. A mass wake from a settled loop starts from the priced sums, because every gated core is at its ceiling.
     - none
     - not tested
   * - MS-6
     - A rail lift costs about a tenth of a rail's power on the small build, so a rail limit between two allocations is held by an alternation up to about 4% above the limit, with or without windup.
     - medium
     - Not fixed. It is a resolution of the allocation, not of the rule. Equal share shows it too.
     - ``top_wake_rail_equal_small``, ``top_wake_rail_gradient_small``, ``top_wake_rail_power_max_small``
     - listed in the README
   * - MS-7
     - Wording: "a downward step always applies" did not hold for a floored scope; the flags of one allocation act for one period after a policy change; the set-point branch lets the grant reach the set point plus ``p``.
     - low
     - Fixed in the capping chapter.
     - none
     - not tested
   * - MS-8
     - With ``POL_COUNT`` near ``NUM_CORES`` the cut lowered every ranked core at once, which turned an excess of a few tenths of a watt into a cut of 5% to 15% of the package, and the next raise put them back (MW-4).
     - high
     - Fixed. The cut takes the ranked cores from the top of the cut order only until their savings cover the excess.
     - ``top_wake_policy_*_max_*``, ``alloc_share_*``, ``alloc_cases`` (``cut_stops``, ``partial_cut``, ``all_cut``)
     - see the README
   * - MS-9
     - The cut is registered one stage later than before, from free-running registers that hold while the bank and the latched inputs hold.
     - low
     - Checked. The cut's sum settles a cycle before the share stage reads it, and the unit and allocator tests hold the inputs as the allocator does.
     - ``alloc_share_*``, ``alloc_race_*``
     - passes

Review of the restaged stages
-----------------------------

The ramp limiter's token bucket, the allocator's pricers, pass planning,
commit tree and output flags, the register block's read lookup, the thermal
filter and the estimator's leakage pipeline were restaged to meet the clock
in the full-size synthesis, each meant to keep every output at the block's
ports on the same cycle with the same value. The changes rest on the
assumptions below, which were given with the requirements and the changed
chapters to a reviewer who had no part in them, to break with concrete
cases. The reviewer read the RTL of the changed units to find each
assumption's exact condition and ran the cases with monitors, bound into the
changed units, that compare each restaged stage with the logic it replaced,
in unit and top-level tests of the small build (RS-1 to RS-14) and in
exhaustive or lockstep runs of the arithmetic (RS-15 to RS-17). The monitors
and those runs are not kept in the repository. Large-build top-level tests
were not run with the monitors, and the cases marked "reasoning" were not
driven on their exact cycle. Separately, the top-level tests of the small
build and six of the large build were run with the RTL from before the
restaging bound beside the design, every output compared on every cycle: no
output differed in any of the 94 tests.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - RS-1
     - The bucket's charge reads the refill of the cycle before, not the token count; the two differ only if the cycle before a charge also charged.
     - high
     - Cannot occur: a grant clears the rail's eligible and pick registers, so the next grant comes 3 cycles later at the earliest. The bound checker asserts the spacing and the token count against its own model on every cycle.
     - ``ramp_*``, monitors in ``ramp_*_small`` and ``ramp_random_large``: no back-to-back charge
     - passes
   * - RS-2
     - A grant in the first cycle after a reset, or after a reset of the block alone.
     - medium
     - Cannot occur: both bucket registers reset with ``rst_n``, a grant is gated by it, and the pick pipeline is empty for two cycles after it.
     - monitors in ``ramp_reset_small`` and in a mass wake cut by a reset of the block alone
     - passes
   * - RS-3
     - The winner withdraws its request in the grant cycle.
     - low
     - Handled: no charge follows, and the cycle before the next grant did not charge.
     - monitors in ``ramp_withdraw_small``
     - passes
   * - RS-4
     - The bucket full, or its size lowered below the tokens.
     - low
     - Handled: without a charge both registers load the same refill.
     - monitors in ``ramp_burst_small``, ``ramp_random_small``
     - passes
   * - RS-5
     - A write of the size or the rate in the cycle before a charge.
     - low
     - Handled by the same reason as RS-4 (reasoning; the write was not placed on that cycle).
     - none
     - not tested
   * - RS-6
     - The pricer reads its frequency, scale and voltage tables a cycle after the issue, so a table that changes in that cycle would price with new values.
     - high
     - Cannot occur: the pricers read the allocator's table copies, which load only on entry to the preparation state, at least two cycles after the last issue; register writes and coefficient swaps reach only the copies taken at the window's end.
     - monitors in a coefficient swap, random traffic, a reset mid-sequence and ``alloc_*_small``: 0 differences in 98,880 reads
     - passes
   * - RS-7
     - An abandoned allocation or a reset mid-pass before a table load.
     - medium
     - Handled: an abandon waits out the drain before the next preparation.
     - monitors in ``alloc_race_small`` (19 abandoned passes), ``alloc_reset_small``
     - passes
   * - RS-8
     - The pass kind, rail and issue flag are planned a cycle ahead from the next state and step; a plan or a lane's copy that differs from the old decode would price the wrong pass.
     - high
     - Handled: the plan equals the old decode on every cycle after reset, and every lane's copy equals the sequencer's.
     - monitors in ``alloc_*_small`` and small-build top-level tests
     - passes
   * - RS-9
     - The read data are loaded gated only by the write and the alignment, relying on every fast lookup giving 0 when nothing hits: an unmapped or reserved word would otherwise return data.
     - high
     - Handled: every aligned miss gives 0 and every error response returns 0, on a sweep of the address space in both builds.
     - monitors in ``regblock_small`` (15,902 misses) and ``regblock_large`` (14,236)
     - passes
   * - RS-10
     - A slow read decided without a hit.
     - low
     - Cannot occur: the slow decode is an OR of hits.
     - monitors in ``regblock_*``
     - passes
   * - RS-11
     - Two lookups hitting one address, whose data would OR together.
     - medium
     - Cannot occur: no overlap over the full address sweep.
     - monitors in ``regblock_*``
     - passes
   * - RS-12
     - A read whose setup cycle is the last cycle of reset.
     - low
     - Handled as the interface chapter states.
     - ``top_reset_first_read_small``, ``regblock_crit_reset_small``
     - passes
   * - RS-13
     - The commit tree's input select is a register, so the tree's sum differs from the old one in the first cycle of the fill pass and the first cycle after it.
     - medium
     - Handled: the round and the predictor never read those sums; at every read the sums are equal.
     - monitors in small-build top-level tests (101 round and 182 predictor reads in one)
     - passes
   * - RS-14
     - A fill pass of one cycle, back-to-back fill passes, an abandon in the first fill cycle.
     - low
     - Cannot occur for the first two: the fill length is a constant and a final pass always comes before it. An abandon in the first fill cycle was not driven.
     - none
     - not tested
   * - RS-15
     - The thermal filter's add written as a parallel-prefix adder.
     - medium
     - Handled: proved equal to a plain add for every 18-bit operand pair and carry.
     - a SAT proof of the adder
     - passes
   * - RS-16
     - The leakage's temperature product kept as two rows modulo 2^25.
     - medium
     - Handled: equal to the signed product for every 17-bit difference and 7-bit fraction (16,777,216 cases).
     - exhaustive run
     - passes
   * - RS-17
     - The whole leakage unit at grid edges, extreme differences, maximum fraction, retention and powered counts.
     - medium
     - Handled: equal to the unit before the restaging on 320,000 outputs (16 cores, 2 rails) and 1,280,000 (64 cores, 8 rails); a planted fault gave 148,279 mismatches.
     - lockstep run
     - passes
   * - RS-18
     - The output flags' saturation of the raise is a carry-select add whose top bit picks the result; no test reaches the saturation, and a wrong saturation passed every test.
     - medium
     - Not fixed: no test drives it, and no proof of the new form against the old was run; it rests on the arithmetic as written.
     - none
     - listed in the README

Review of the rail lead bound
-----------------------------

After a mass wake under Power and Gradient a rail's integrator still wound
up in the periods whose moves flag was clear: right after the wake, where
the rail's budget is the priced sum of its gated cores and the water level
binds a busy core, and after one allocation that gave up a rail lift, whose
price drop made the next error several amperes positive. The ordinary step
then took the integrator watts above what the cores could take, and the
moves bound held it there until they had climbed back to it.
``top_wake_rail_hot_*`` was written first and failed on the RTL before the
change (small build 7.03% above the limit under Power and Gradient, large
build 3.15%). The first form bounded every rail and core integrator whose
flag was clear at its priced sum plus an eighth, and the package's climb at
the set point less its proportional term. It was given with the
requirements and the capping and allocator chapters to a reviewer who had
no part in it. RV5-1 to RV5-9 are that review's cases, worked with a closed
loop of its own on the testbench's op-point table; RV5-10 was found by the
mass-wake tests. RV5-11 comes from a second review of the final rule by
another reviewer, and RV5-12 from the direct package mass-wake tests.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 25 20 12

   * - Case
     - Failing case
     - Severity
     - Outcome
     - Covered by
     - Result
   * - RV5-1
     - The capping unit testbench's model, the reference model and the capping proofs still had the earlier rule, so ``cap_windup_*``, ``cap_random_*`` and ``cap_recover`` failed on the new RTL.
     - high
     - Fixed. Each of them carries the final rule.
     - ``cap_*``, ``cap_recover``, ``control_model_checks``
     - see the README
   * - RV5-2
     - A thermal scope with ``kp_therm = 0`` under the bound stays at the floor for good after a mass wake: a core's raise that lifts its rail costs 21% to 69% of its price, more than an eighth.
     - high
     - Fixed. Thermal scopes take no lead bound.
     - ``cap_random_*``
     - passes
   * - RV5-3
     - A rail with ``kp_rail = 0`` and its limit at the top stays at level 0 after a mass wake, because the budget is the integrator alone and the first lift costs 16.6% of the rail.
     - high
     - Fixed. The bound applies only to a rail with ``kp != 0``, whose proportional term follows its error.
     - ``cap_random_*``
     - passes
   * - RV5-4
     - With ``kp_rail`` 0x40, a rail whose next lift costs more than an eighth plus ``p`` rests below its limit, by 8% in the closed loop at a limit just above the lift; the rail averaged 4% to 6% below its limit at limits of 30% to 65% of full current, where the earlier rule overshot by 2.9% to 4.8%.
     - medium
     - Not fixed. It costs performance and violates no figure; the capping chapter states it.
     - none; ``top_wake_rail_*`` print each rail's final level and check only the peak
     - listed in the README
   * - RV5-5
     - Under equal share, priority, demand-weighted and hybrid the package integrator has no moves bound and winds up to its max while rail limits bind; raising the rail limits then overshoots the cap.
     - medium
     - Not fixed. It is not caused by the change; listed.
     - none
     - listed in the README
   * - RV5-6
     - Leaving the package's climb bound at an error just below an eighth, the ordinary step can lift the grant about 3% above the set point in one period.
     - medium
     - Not fixed for the package; the package keeps its earlier rule (RV5-10).
     - ``top_wake_policy_*``
     - see the README
   * - RV5-7
     - The chapter said the climb bound keeps the grant at the set point, which ``p`` contradicts for a large ``kp``.
     - low
     - Fixed in the capping chapter with RV5-10.
     - none
     - not tested
   * - RV5-8
     - With a priced sum below 8 codes an eighth is 0, and a scope without ``p`` cannot rise at all.
     - low
     - Fixed with RV5-3: a bounded rail has ``kp != 0``.
     - none
     - not tested
   * - RV5-9
     - A floored rail still recovers, because its priced sum is at least its floor price.
     - low
     - Checked, no fault. ``cap_floor`` assumes a priced sum of at least the floor, as the allocator prices it.
     - ``cap_floor``
     - passes
   * - RV5-10
     - The package's climb bound at the set point less its proportional term slowed the mass wake of the small build: Power at ``POL_COUNT`` 1 came within 1% after 46 periods and Gradient after 48, against 21 and 38 with the bound at the set point.
     - high
     - Fixed by keeping the package's bound at the set point.
     - ``top_wake_policy_power_small``, ``top_wake_policy_gradient_small``
     - see the README
   * - RV5-11
     - A rail settled at 8 A (eight cores at level 3, priced 6.18 W at 0.76 V), ``ki_rail`` 0x80, its limit stepped to 12 to 30 A: with ``kp_rail`` 1 or 4 the rail stays at 8.13 A for good (integrator at nine eighths of the priced sum, next lift 19.7% of it), 11.9 A below a 20 A limit; with 0x10 it rests 6.2 to 6.4 A below; with 0x40 0.2 to 0.4 A. The rest below the limit is bounded by ``256 * (L - P/8) / kp``, not by one lift, whenever ``kp / V`` is below the share of the lift above an eighth. Worked with the control model's step in a closed loop of the reviewer's own, with its own allocator.
     - medium
     - Not fixed. A rail with a small ``kp_rail`` can rest far below its limit; the capping chapter states the bound, and the README lists it.
     - none
     - listed in the README
   * - RV5-12
     - The package's climb bound at the set point kept in every period whose moves flag is set (no eighth band), against the peak of ``top_wake_pkg_direct_power_max_large`` (3.10%, the integrator wound 7.4% above the set point once the error fell inside the eighth): the small build's settling runs overshot by up to 10.54% (Gradient, first cap) and 4.24% (Power), and ``top_wake_policy_power_small`` ended 2.60% below the cap after 50 periods.
     - high
     - Dropped; the package keeps the eighth band (MS-3).
     - ``top_settle_power_small``, ``top_settle_gradient_small``, ``top_wake_policy_power_small``
     - see the README
