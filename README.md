# Mudskipper-PMU

Mudskipper-PMU is the power-capping and droop-response controller of a 64-core
server processor. It estimates the power of every core from its activity
events, models each supply rail, and sets per-core voltage and frequency under
package power, rail current and thermal limits. A fast path answers a droop
within two cycles. The block is written in SystemVerilog and ships as two
builds of one top module, `msk_pmu`, on one 450 MHz clock with a synchronous
active-low reset.

## Block diagram

```
 activity
    |
    v
 +-----------+ estimates +---------+ budgets +-----------+ targets +-----------+
 | estimator |---------->| capping |-------->| allocator |-------->| sequencer |--> regulators
 +-----------+           |  loop   |         +-----------+         +-----------+--> clock generators
   |     ^               +---------+               ^                 ^   |   ^
   |     | voltage                          margin |            caps |   |   | grant
   v     |                                         |                 |   v   |
 +------------+                                    |                 | +---------+
 | rail model |------------------------------------+                 | |  ramp   |
 +------------+                                                      | | limiter |
                                                                     | +---------+
 droop codes   --> droop response  --> stretch, throttle, caps ------+      ^
 temperatures  --> thermal manager --> filtered temperature, caps ---+      |
 idle requests --> idle states     --> gates, switches, caps --------+------+ wake

 APB4 <--> register block: configuration and tables to every unit, status and irq
 telemetry: energy, residency and throttle-reason counters fed by every unit
```

## Features

Built and tested in both builds:

- Power estimate per core every 256-cycle window from 4-bit event counts,
  with window-average V² scaling, leakage interpolated in voltage and
  temperature, current from the reciprocal of the window-average voltage, and
  a result bank committed to every consumer at once, on eight shared
  multiply lanes.
- Rail model: an exact second-order discretization of each rail's regulator,
  package inductance, resistance and decoupling, with first-order-hold terms
  for regulator slews, every rail every 8 cycles on one shared pipeline,
  voltage in 25 uV codes, predicted droop and voltage margin.
- Droop response: per-core thresholds with hysteresis that raise clock
  stretch and issue throttle two cycles after the sensor code, escalation of
  a per-core droop cap while a droop persists, and releases granted by the
  ramp limiter.
- Ramp limiter: per rail a token bucket and a limit on concurrent ramps for
  wakes, droop releases and frequency increases, charged from a per-level
  worst-case current table, with a stated latency bound.
- PI capping loops with anti-windup and a Smith predictor for package power,
  rail current and core temperature, run every 450 cycles on one pipeline.
  The predictor terms of every result can be read back.
- Budget allocator with six policies chosen at run time: water-filled equal
  share, priority classes, power, gradient, demand-weighted, and a hybrid
  whose package set point the capping loop trims from the rail model's
  voltage margin. Demands, keys and ranks are computed when the estimate bank
  commits, so an allocation ends within 162 cycles of the capping result.
  Prices are taken at the rail's resulting voltage, a fill round spends what
  rounding left and can lift a rail's voltage, a trim pass accepts one more
  lift by lowering other cores, budgets always fit, and floored flags are
  raised per scope.
- Operating-point sequencer with regulator and clock-generator handshakes,
  slew waits, timeouts, faults, and voltage floors and frequency ceilings that
  keep every rail above the table voltage of its cores.
- Idle states per core: clock gating, power gating with retention, wake
  through a ramp grant, acknowledge timeouts with faults, a wake-level cap,
  and gated cores kept gated through a reset of the block alone.
- Thermal manager with per-core filtering, trip, external hot input with hold
  time, and latched critical shutdown.
- Telemetry: 64-bit energy counters per core, per rail and for the package
  with a carried 16-bit fraction, residency and throttle-reason counters, all
  copied into a snapshot in one cycle.
- APB4 register block with PSTRB, PPROT and PSLVERR, double-buffered
  estimation tables swapped at window boundaries, a locked op-point table,
  sticky status and interrupts. The C header `rtl/include/msk_pmu_regs.h` is
  generated from the register description `rtl/regs/msk_regmap.py`.

The specification is in `doc/`, starting with `doc/interface.rst`.

## Build and test

You need Verilator 5.052, slang, Python 3.11 with NumPy and SciPy, and
SymbiYosys for the proofs. The synthesis and layout tools, their versions and
the step each one runs are described in [tools/README.rst](tools/README.rst).

The test command, which CI runs through `.ci/run`, is:

```
make lint coverage sim-checks elab formal mutants
```

CI runs the tests once, under `make coverage`, which builds every testbench
with coverage and runs the same tests with the same assertions and checks as
`make test`, so a test that fails there fails CI just the same. The coverage
report then fails the run if either build has less than 90% of the RTL's line
points or of its branch points, or if a cover point of the test plan was never
hit (`doc/verification.rst` describes both).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, failing on any warning |
| `make test` | Every test listed in a `testlist` under `dv/`, from random initial state |
| `make elab` | Elaboration of both builds with the synthesis tool's chip rules |
| `make synth` | Synthesis and timing of the large build at the ASAP7 slow corner |
| `make formal` | Every proof in `dv/formal/`, each of which must pass; an undecided proof fails |
| `make coverage` | The tests with line, branch and cover-point coverage, judged per build into `build/test/coverage/` |
| `make mutants` | The mutants of the units listed in `dv/mutants/enabled.txt` |
| `make sim-checks` | The tests of `dv/sim_checks.txt` in the team's simulator, with every bound checker's assertions on |
| `make clean` | Removes the outputs of these targets from `build/` |

Proofs run from `dv/formal/`, so the paths in the files section of a proof
are relative to that folder. You can select tests by name with `make test TEST_ARGS="-k PATTERN"`, list
them with `python3 dv/run_tests.py --list`, and run them in another simulator
with `make test SIM=<name>`. Logs go to `build/test/logs/`.

The file lists `rtl/msk_pmu_large.f` and `rtl/msk_pmu_small.f` set the
parameters of each build and include the sources in `rtl/msk_pmu.f`. A
testbench top that is compiled with a build's file list must declare the
parameters `NUM_CORES`, `NUM_RAILS` and `NUM_EVENTS`.

## Measured results

Each figure was measured by the make target named beside it, on the tests and
seeds that the testlists fix. The targets are the specification's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Estimate against the fixed-point model | bit-exact | bit-exact on every window of the estimator suite and on every top-level window without a slew, both builds | `make test` |
| Estimate against the float64 model | within 0.25% of full scale | worst 0.187% (large), 0.061% (small) | `make test` |
| Estimate latency after the window close | 160 cycles | 152 (large), 48 (small) | `make test` |
| Rail voltage against a SciPy simulation of the circuit, over step, ramp and resonance (Q 10 to 20) | within 1 mV | worst 0.055 mV (large), 0.056 mV (small), and bit-exact with the fixed-point model on every update | `make test` |
| Droop-sensor crossing to clock stretch | at most 2 cycles, every time | 2 cycles on all 47,849 stretch and 43,363 throttle crossings (large) and 11,086 and 8,307 (small) | `make test` |
| Ramp grants, all 24 requests of a rail at once | within the bound the ramp chapter states | within the bound in all 21 bursts of each build, and exactly at it (74 cycles) at the reset values; at most one grant per rail every 3 cycles | `make test` |
| Energy, residency and throttle-reason counters against the reference model | to the bit | to the bit on 20,617 reads (large) and 18,150 (small), snapshots in every phase of a window | `make test` |
| Allocation latency after the capping result, every policy | 200 cycles | 162 (large) and 122 (small) at most in the unit tests, with a commit in the same cycle; 150 and 116 with the allocator idle | `make test` |
| Predictor terms after an estimate commit | stated bound | bound 220 cycles (large) and 164 (small) from the schedule, below the 256 cycles between commits; 230 seen in `alloc_random_large`, whose capping results come closer than 450 cycles | `make test` |
| Capping result after the period start | within the period | 83 cycles (large), 29 (small) | `make test` |
| Package settling after a stepped cap, each policy and build (equal and unequal load; first cap, step down and step up) | 1% within 40 periods, overshoot under 3% | missed by every policy; closest: demand-weighted on the large build (two steps settle in 44 and 46 periods, overshoot at most 0.78%) and hybrid on the small build (two steps in 42 periods, overshoot at most 1.77%); equal share misses 3 of 6 steps (large, overshoot up to 5.34%, final error up to -3.98%) and 4 of 6 (small); power, gradient and priority miss most steps with overshoot up to 13%; every missed step in `dv/known_issues.txt` | `make test` |
| Budget sum, rail and thermal budgets (small build sizes) | proved | unbounded proof by k-induction | `make formal` |
| Sequencer voltage safety, droop caps free in every cycle, and handshake bound (4 cores on 2 rails, and the small build's 16 cores on 2 rails) | proved | safety unbounded by k-induction (k = 6 and 8); handshake bound unbounded by PDR | `make formal` |
| No energy count lost (16 cores, 2 rails) | proved | bounded to depth 18 (one window and its commit) with a 1-bit scale and 24-bit counters, 396 to 462 s | `make formal` |
| Capping controller step: integration toward the range never blocked | proved | unbounded by k-induction at depth 10 | `make formal` |
| Capping controller floor recovery over several steps | proved | within K = 2 steps (F = 0) and K = 4 (F = 767 codes) by k-induction at depth 12 | `make formal` |
| Mutants of the units in `dv/mutants/enabled.txt` | each killed or proved equivalent, at most two waived | all 39 rows of the table: 32 killed, 5 proved equivalent, 2 waived (M024 left the table with the equal-share limits module) | `make mutants` |
| Timing of the large build at the slow corner | 2.222 ns, no negative slack | worst slack +10.2 ps by the layout estimate, -190.5 ps with ideal clocks, 1,761,099 cells | `make synth` |
| Line and branch coverage of the RTL | 90% of lines and branches | 92.0% of line points and 98.9% of branch points over every RTL folder; 98.9% and 99.3% without the points Verilator cannot count (`doc/verification.rst`) | `make coverage` |
| Run time on 8 cores | `make test` 10 minutes, `.ci/run` 20 minutes | `.ci/run` 1,092 s (18.2 minutes) on a clean clone with an empty HOME and the machine otherwise idle, of which the environment set-up, lint and `make test` took about 11 minutes and the mutants about 8; `make test` was not timed on its own in this round (an earlier run with other jobs on the machine took 1,391 s in all) | `.ci/run` |

## Known issues

Each line is a missing feature, a missed target, a test that fails or a
weakness found by review, with its reason. The review cases RV-1 to RV-15 are
described in `doc/design_review.rst`.

- Package settling misses the specification's 1% within 40 periods, under
  3% overshoot, under every policy on both builds (`top_settle_*`, listed
  with their figures in `dv/known_issues.txt`). The allocator now spends the
  grant within about 0.6% in steady unit cases, and two attempts were made
  at the loop: the rotation of the fill and trim passes was slowed to once
  every 16 allocations, which removed a 5% swing with equal cores, and the
  test gains were moved from a pure integral gain of 0.125 to kp and ki of
  0.125. The allocations still swing by several levels between periods at a
  nearly steady grant, mostly because each core's activity term is the
  window's activity scaled by the frequency of its level in the window's
  closing cycle: for a core whose level changed late in the window it came
  out 0.52 to 4.06 times its steady value (large build, equal share). Scaling
  by the window's average frequency, or keeping the last activity term of a
  core whose level changed, would need a change of the allocator chapter and
  its RTL. The reset values of the package gains are still 0
  (software sets them), so the retuned gains are the test's only.
- With one busy core per rail among lightly loaded cores that are not
  priced at wake activity, the light cores reach their ceiling at their own
  voltage and set the rail's voltage, so the busy cores are priced at the top
  voltage (55.4 W of a 128 W grant in the unit case, where the busy cores'
  thermal budgets allow at most about 57.7 W). At low grants the priced sum
  of such a rail can exceed the grant, and the output guard then holds the
  budgets (review RA-1). A rule that let cores at their ceiling follow the
  rail spent less in most cases and was not adopted (RB-1 to RB-5). With
  gated idle cores the allocator prices 108.8 W of the same grant.
- A core held below its software ceiling by a thermal, droop or idle cap is
  given a share priced at its software ceiling for as long as the cap
  lasts, so part of the grant stays unspent (20.02 W of 32 W under priority
  with four class-0 cores capped at level 3, 29.69 W of 32 W under equal
  share) and the capping loop raises the grant to make up for it, which can
  overshoot when the cap is lifted (review RD-1, RD-2, measured in the
  reference model only). The fix proposed by the review prices the demand at
  the capped ceiling and lets a core whose ceiling rose since its demand pass
  take the water level. The allocation policies other than equal share were
  checked at the top level by `top_control_policies` and the settling tests
  only.
- The allocator's demand pass runs with the limits and temperatures of the
  last allocation, so a software ceiling raised between two periods takes
  effect on the demand one period later.
- A core left at its floor on a rail whose voltage another core sets can be
  priced above its budget. Its reason is `LIMIT_FLOOR`, but no floored flag
  is raised, because a flag would stop the package controller integrating
  downward while the package is above its grant (review RA-1).
- `make synth` misses 450 MHz with ideal clocks by 190.5 ps, worst in the
  allocator's Newton reciprocal (a 17 x 17 multiply in every stage; about
  four more cycles of the scan's slack would fix it) and next in the
  predictor's partial products (-182 ps), the estimator's leakage products
  (-163 ps), the ramp limiter's token bucket (-148 ps) and the capping
  loop's products (-145 ps), while the layout estimate meets it (+10.2 ps).
  Single endpoints moved by 50 to 120 ps between runs of unchanged RTL. The
  design is now 1,761,099 cells; the demand bank, scan and share step of the
  reworked allocator added about 420,000.
- The ramp limiter grants at most once every three cycles per rail, against
  one grant per rail per cycle in the plan (RV-4), so 24 requests at once
  take 74 cycles at the reset values instead of about 28. Its latency bound
  holds for requests raised together. Small requests raised again at once
  after their grants can starve a large wake for as long as they continue,
  because eligible requests overtake one that lacks tokens (RV-3).
- With the loop on, every core power-gated for four periods and then woken
  at once, package power rises after the wake-level hold ends to up to 69%
  (small build) and 40% (large build) above the cap, and stays more than 3%
  above it in 15 of the 24 periods after the wake (`top_wake_all`, measured
  only). The capping loop's grant climbs while the gated cores draw little.
- A reset of the block alone while a core is in the middle of its own entry
  or wake can close its switch without a ramp grant, and clock-gated cores
  enable their clocks together during reset, because the reset rule follows
  power good and the block cannot tell its own reset from a power-on reset
  (RV-1, RV-2). A core gated and woken inside a window can leave the
  wake-level cap with that window's estimate (RV-12).
- The sequencer sees a lowered droop or thermal cap three cycles late, so a
  frequency increase granted in those cycles goes to the committed target
  (RV-5). A droop hold that keeps a voltage decrease waiting also holds back
  frequency increases that need no more voltage (RV-7).
- A droop release grant that arrives in the first quiet cycle after a new
  crossing acts at once (RV-6), and a droop cap raise is charged the same
  current step as the frequency increase that follows it (RV-13).
- The rail model starts from zero inductor current, so enabled under load it
  rings for tens of microseconds, and enabled before the first coefficient
  apply it steps with an all-zero set (RV-8, RV-9). The rail model chapter
  states both rules for software.
- Only the integer part of each energy counter can be read, so with a
  `TEL_SCALE` that has fraction bits a rail's reading can exceed the sum of
  its cores' by up to seven codes (RV-10). The 80-bit values agree to the
  bit.
- The proof that no energy count is lost (`tel_energy`) is bounded at depth
  18, one window and its commit, with the scale narrowed to 1 bit and the
  counters to 24 bits. An unbounded attempt by k-induction gave no answer in
  25 minutes.
- The capping loop's recovery from the floor over several periods
  (`cap_floor`) is proved for one package or rail controller at two
  configurations. Thermal scopes, the loop's scope order and the period
  timer are outside that proof.
- The sequencer's handshake proof and its safety proof at the small build's
  size hold for a bounded configuration (timeouts of at most 3 cycles, a
  table top of at most code 2, fast slews), and the proofs set every clock
  code equal to its level. The safety proof at 4 cores on 2 rails covers
  every configuration. In every safety task the droop caps and holds are
  free in every cycle, so every escalation sequence is covered.
- In windows whose voltage the testbench does not know to the cycle, the
  top-level check compares the committed bank with the estimator model on
  the sequencer's own voltage in force, so the voltage in force is not
  checked there, and allocator flags after an allocation the model did not
  decide are used unchecked. `check_control.py` counts both.
- M014 is proved equivalent only at 2 cores on 1 rail, not at the small
  build. It was proved again after the capping loop gained the hybrid trim.
  At the small build, signal correspondence and PDR with the multipliers cut
  ended without a verdict (54 s and 900 s), as did the earlier attempts.
  M011 is shown equivalent by the history proof `cap_history` together with
  the fact that its register is read only after the first period.
- The simulator named in `tools/` ran the rail model and ramp limiter unit
  tests of this round, which pass there. The other tests of this round were
  not run in it.
- Coverage was measured on an earlier commit of this round (87a37a6); the
  later allocator changes were not measured. `rtl/regs`, `rtl/seq`,
  `rtl/rail`, `rtl/ramp` and `rtl/telemetry` are below 90% of their line
  points, mostly in points that Verilator cannot count; without those only
  `rtl/seq` stays below (88.9%). Coverage is not part of CI.
- The top-level testbench is compiled with `--unroll-count 4`, because
  Verilator then builds each test into a function of moderate size. Verilator
  keeps only the last nonblocking write to an element of a packed array made
  in a loop that it does not unroll in an initial block or its tasks; the 36
  logs of the small build's top-level tests were identical with and without
  the option.
- The gate-level test, layout, equivalence of the routed netlist and the
  release flow have not been run.
