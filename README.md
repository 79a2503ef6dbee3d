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
  temperature, current from the reciprocal of the window-average voltage,
  each core's activity term per unit of its window-average frequency over
  its clocked cycles, and a result bank committed to every consumer at once,
  on eight shared multiply lanes.
- Rail model: an exact second-order discretization of each rail's regulator,
  package inductance, resistance and decoupling, with first-order-hold terms
  for regulator slews, every rail every 8 cycles on one shared pipeline,
  voltage in 25 uV codes, predicted droop and voltage margin.
- Droop response: per-core thresholds with hysteresis that raise clock
  stretch and issue throttle two cycles after the sensor code, escalation of
  a per-core droop cap while a droop persists, and releases granted by the
  ramp limiter. A release request that a new crossing overtakes is withdrawn,
  and throttle and the droop cap are kept through a reset of the block alone.
- Ramp limiter: per rail a token bucket and a limit on concurrent ramps for
  wakes, droop releases and frequency increases, charged from a per-level
  worst-case current table, and an age after which later requests of a rail
  wait behind an old one, so that every request is granted within a stated
  bound. Every grant is qualified by its request in the grant cycle, so a
  withdrawn request gets no grant, charge or slot. The registers reset to
  one ramp per rail, the longest hold, the largest steps and the slowest
  refill, and the limiter leaves a reset of the block alone with its buckets
  empty and its slots held for the longest hold.
- PI capping loops with anti-windup and a Smith predictor for package power,
  rail current and core temperature, run every 450 cycles on one pipeline.
  While a scope has nothing left to spend and its error does not push it
  down, its integrator is set to what the allocator priced for it, so it
  follows that price down and up, and with both gains 0 it stays at its max.
  The predictor prices each window at its
  own rail scale and average voltage, so its term is 0 once the levels hold.
  The capping chapter gives the loop's model and the recommended gains. The
  predictor terms of every result can be read back.
- Budget allocator with six policies chosen at run time: water-filled equal
  share, priority classes, power, gradient, demand-weighted, and a hybrid
  whose package set point the capping loop trims from the rail model's
  voltage margin below a signed guard. Demands, keys and ranks are computed
  when the estimate bank commits, from the configuration of the commit's
  `window_done` cycle, and each job takes the committed levels of its own
  first cycle, so an allocation ends within 188 cycles of
  the capping result. A core held low by a thermal, droop or idle cap asks
  for no more than its capped ceiling. A search of each rail's voltage prices
  every core, floor cores included, at the voltage its rail will have, so the
  allocation's price is what the estimator then measures. A fill round spends
  what rounding left and can lift a rail's voltage, a trim pass accepts one
  more lift by lowering other cores, Power and Gradient hold their levels
  while every budget holds and the unspent grant is below the cheapest raise,
  budgets always fit, and floored flags are raised per scope, judged at the
  floors' own voltage.
- Operating-point sequencer with regulator and clock-generator handshakes,
  slew waits, timeouts, faults, and voltage floors and frequency ceilings that
  keep every rail above the table voltage of its cores. A frequency increase
  obeys the droop and thermal caps of the cycle it is granted in, and the
  initialization after reset obeys every cap. After any reset a channel
  raises its first request only once its acknowledge has been low for a full
  handshake timeout, so a device that finishes a request the reset cut short
  is waited out, and one whose acknowledge stays high is faulted. Until its
  first clean handshake a rail's voltage in force reads the top regulator
  code. One handshake module serves both kinds of channel.
- Idle states per core: clock gating, power gating with retention, wake
  through a ramp grant, a timeout with a sticky fault on every wait that
  follows a step of the unit (the clock wait included), a wake-level cap
  held until a full powered window is estimated, and, during a reset of the
  block alone (`warm_rst` high), every core's switch, isolation, clock enable
  and state kept, so that nothing turns on after it except through a ramp
  grant. A wake whose clock channel has had no request since reset is
  charged at the ceiling and does not wait for the loop, and the unused
  state code returns to a state that keeps the wake and the restore.
- Thermal manager with per-core filtering, trip, external hot input with hold
  time, and a latched critical shutdown that only a power-on reset clears:
  a reset of the block alone keeps it, and no wake powers a gated core
  under it.
- Telemetry: 64-bit energy counters per core, per rail and for the package
  with a carried 16-bit fraction, residency and throttle-reason counters, all
  copied into a snapshot in one cycle.
- APB4 register block with PSTRB, PPROT and PSLVERR, double-buffered
  estimation tables swapped at window boundaries, sticky status and
  interrupts. The op-point table resets invalid, and `CTRL.LOOP_EN` is
  refused (PSLVERR, `IRQ_STATUS.LOOP_REFUSED`) until every level has been
  written and both codes rise with the level; the table is locked from the
  first enable. The C header `rtl/include/msk_pmu_regs.h` is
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

`.ci/run` runs these six targets in two lanes side by side, `make lint
coverage` in one and `make elab formal sim-checks mutants` in the other,
because the coverage run ends on a few long tests that leave cores free.
Each target writes its own log in `build/ci/`. The run goes on after a
target fails, fails if any target failed, and closes with each target's
result, wall-clock and processor time, followed by the test counts of `make
coverage` and `make sim-checks` added up in a last line `ci: N passed, N
failed`. A run that printed no counts adds one failure.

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
| `make formal` | The proofs of `dv/formal/` that fit in CI, each of which must pass; an undecided proof fails |
| `make formal-release` | The four long proofs, run before each release, with the same rule |
| `make coverage` | The tests with line, branch and cover-point coverage, judged per build into `build/test/coverage/` |
| `make mutants` | The mutants of the units listed in `dv/mutants/enabled.txt` |
| `make sim-checks` | The tests of `dv/sim_checks.txt` in the team's simulator, with every bound checker's assertions on |
| `make pnr` | Synthesis and layout of the units of `syn/layout/units.mk` at 450 MHz, outside CI; `make pnr-report` prints their figures |
| `make equiv` | Equivalence of each routed unit netlist with its RTL |
| `make gate-test` | `top_smoke_small` with the small build's synthesized netlist compared with the RTL on every cycle (`make gate-netlist` writes it) |
| `make gate-xcheck` | The small build's synthesized netlist reset from unknown values, every control output checked known |
| `make clean` | Removes the outputs of these targets from `build/` |

CI must finish within 90 minutes on two cores, so `make formal` leaves out
the four proofs that take hours there. You run them before each release
with:

```
make formal-release
```

| Proof | Run by | Processor time | Measured with |
|---|---|---|---|
| `alloc_budget` | `make formal` | 66 s | `make formal`, commit 8f463f6 |
| `cap_floor` | `make formal` | 276 s | `make formal`, commit 8f463f6 |
| `cap_history` | `make formal` | 2 s | `make formal`, commit 8f463f6 |
| `cap_recover` | `make formal` | 45 s | `make formal`, commit 8f463f6 |
| `seq_safety` | `make formal-release` | no verdict within its 3,600 s limit on two cores | `.ci/run` pinned to two cores, commit e291227 |
| `seq_handshake`, `seq_cover`, `tel_energy` | `make formal-release` | not timed alone on two cores | |

The four `make formal` proofs took 403 s of wall clock together on one core
(`taskset -c 7 make formal FORMAL_JOBS=2`). The processor times are those
that SymbiYosys reports. The *Operating-point sequencer* chapter gives the
times of each sequencer task on a loaded 8-core machine. `make
formal-release` fails on a proof without a verdict just as `make formal`
does, and on a name in `FORMAL_RELEASE` of the Makefile without its file.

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
seeds that the testlists fix. The targets are the specification's. The
coverage, test counts, checker, proof, mutant and run-time figures come from
one `.ci/run` on a clean clone of commit 4f5fd57 with an empty HOME, on 8
cores; later commits change the documentation alone. The RTL that is
synthesized is that of 0470c0f (4f5fd57 differs from it only in the width
of two expressions of a bound checker, which synthesis leaves out).
The settling and wake figures were read from the `.ci/run` of 6b2b078 and a
run of the listed tests with `--misses` on that RTL; the same tests fail in
the same listed form on a6e3151, and the top-level tests of the small build
and six of the large build give the same outputs on every cycle as that RTL.
The accuracy and latency figures of the rows that name no commit were read
from the `.ci/run` of commit a117d94 and were not read again for this
revision. The synthesis, layout, equivalence and gate-level rows name the RTL they
were run on.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Estimate against the fixed-point model | bit-exact | bit-exact on every window of the estimator suite and on every top-level window without a slew, both builds | `make coverage` |
| Estimate against the float64 model | within 0.25% of full scale | worst 0.164% (large), 0.062% (small) | `make coverage` |
| Activity term per unit of the window-average frequency against the float64 model | within 0.1% plus 3 codes (the estimator chapter's bound) | worst 0.50 of the bound (`est_gating_small`), and bit-exact with the fixed-point model on every window | `make coverage` |
| Estimate latency after the window close | 160 cycles | 152 (large), 48 (small) | `make coverage` |
| Rail voltage against a SciPy simulation of the circuit, over step, ramp and resonance (Q 10 to 20) | within 1 mV | worst 0.0548 mV (large), 0.0563 mV (small), and bit-exact with the fixed-point model on every update | `make coverage` |
| Droop-sensor crossing to clock stretch and throttle | at most 2 cycles, every time | 2 cycles, with no mismatching cycle, on 43,376 stretch and 40,620 throttle crossings (large) and 11,865 and 10,520 (small) | `make coverage` (`top_droop_latency_*`) |
| Ramp grant of every request, starvation and withdrawal included | within the bound W the ramp chapter states | longest waits 349, 459, 970, 198 and 204 cycles against W of 587, 778, 2,137, 5,954 and 628 (`ramp_{reset,random,burst,starve,withdraw}_large`), and 326, 209, 633, 198 and 217 against 610, 380, 1,431, 5,954 and 634 (small); the bound checker asserts W on every grant; at most one grant per rail every 3 cycles | `make coverage` |
| Energy, residency and throttle-reason counters against the reference model | to the bit | to the bit on 20,615 reads (large) and 18,149 (small), snapshots in every phase of a window | `make coverage` |
| Allocation latency after the capping result, every policy | 200 cycles | at most 188 (large) and 140 (small) in the unit tests, with an estimate commit 6 cycles after the result; 173 at the top (`top_latency_large`) | `make coverage` |
| Package settling after a stepped cap, each policy and build (equal and unequal load; first cap, step down and step up) | 1% within 40 periods, overshoot under 3% | met on all 6 steps by equal share and demand-weighted on the large build, priority on the small build, and the hybrid policy with a negative guard on the large build; the other steps miss, counted under Known issues and each listed with its figures in `dv/known_issues.txt` | `make coverage` (`top_settle_*`) |
| Package power after every core wakes at once, loop on | within 1% of the cap within 40 periods, never more than 3% above | equal share with the wake-level hold (`top_wake_all_*`): never above the cap; within 1% inside 40 periods on the small build, 1.06% below the cap after 50 periods on the large build. From a cap at 60% of full power (`top_wake_policy_*`, peak above the cap and periods to within 1%, small / large build): equal share 0.33% in 20 / 0.19% in 21; demand-weighted 0.21% in 17 / 0.23% in 19; hybrid against its trimmed set point 3.70% in 50 / 0.21% in 22; priority 5.75% in 50 / 0.97% in 40; Power at `POL_COUNT` 1 1.13% in 21 / 1.15% in 50; Gradient at 1 1.12% in 38 / 1.79%, 0.83% below after 50; Power at 16 / 63 0.28% in 21 / 1.15% in 47; Gradient at 16 / 63 0.18% in 18 / 1.06% in 47. With the policy from the enable, a load of 1.0, 0.6, 0.3 and 0.1 in each group of four cores, every die at code 400 and the cap at 60% of `PKG_POWER` (`top_wake_pkg_direct_*`, 50 periods small, 60 large): Power at 1 1.99% in 17 / 1.80%, within 1% only from period 59; Gradient at 1 2.95% in 21 / 2.35%, not within 1% for good after 60; Power at 16 / 63 2.95% in 22 / 3.10%, not within 1% for good after 60 | `make coverage` (`top_wake_all_*`, `top_wake_policy_*`); `make test` (`top_wake_pkg_direct_*`, run alone with `run_tests.py -k`), RTL of 0470c0f |
| Rail current after every core wakes at once, loop on, each rail limit at 60% of its current | never more than 3% above the limit (the mass-wake figure of the package) | never more than 3% above the limit on every run. Worst rail's peak against its limit (a negative figure is below it), small / large build: from the testbench's climb (`top_wake_rail_*`) Power at `POL_COUNT` 1 0.68% / -0.31%; Power at 16 / 63 -6.18% / 1.77%; Gradient at 1 1.46% / 1.74%; Gradient at 16 / 63 0.77% / 0.90%; equal share -6.00% / 0.55%. With the policy from the enable, a load of 1.0, 0.6, 0.3 and 0.1 in each group of four cores and every die at code 400 (`top_wake_rail_direct_*`): Power at 1 -0.41% / -9.24%; Power at 16 -0.41% (small); Gradient at 1 -0.41% / -0.90%. With every die at code 400 and an equal load (`top_wake_rail_hot_*`): Power -4.15% / 1.26%; Gradient -4.11% (small). At the end of the run the rails rest from 0.5% above to 20.8% below their limits (Known issues) | `make test` (`top_wake_rail_*`, run alone with `run_tests.py -k`), RTL of 0470c0f |
| Line and branch coverage of the RTL, per build | 90% of line and of branch points, every cover point of the test plan | large build 99.3% of line points (1,105 of 1,113) and 99.3% of branch points (1,168 of 1,176); small build 99.3% (1,105 of 1,113) and 99.5% (1,170 of 1,176), after the exclusions in `dv/coverage/exclusions.txt`; 54 of 54 cover points hit; 388 tests passed and 27 failed as listed known issues, each only on the failure lines its entry names | `make coverage` |
| Bound checkers in the team's simulator, design from a random two-state start | every assertion holds | 91 of 91 tests of `dv/sim_checks.txt` pass | `make sim-checks` |
| Proofs: budget sums, sequencer safety and handshake bound, energy count, capping step, floor recovery and history | each passes | `make formal`: `alloc_budget`, `cap_history`, `cap_recover` and `cap_floor` pass in the `.ci/run` of 4f5fd57, in 97 s, 9 s, 132 s and 411 s of wall clock, side by side (formal lane 411 s). `make formal-release` was not run on this revision; with the restart guard, on a machine loaded by other runs, both `seq_handshake` tasks and the `small_build` and `one_rail` tasks of `seq_safety` passed (50 to 60 minutes each), while the `two_rails` task of `seq_safety` and `seq_cover` had no verdict within 65 minutes; `tel_energy` was not run. All eight passed on commit a117d94 | `make formal`; `make formal-seq_handshake`, `make formal-seq_safety`, `make formal-seq_cover` |
| Mutants of the units in `dv/mutants/enabled.txt` (deliberate test bugs applied to a copy) | each killed or proved equivalent, at most two waived | 52 rows: 38 killed, 12 proved equivalent, 2 waived (M002, M015) | `make mutants` |
| CI run time | 30 minutes on 8 cores, 90 minutes on 2 | 2,872 s (47.9 minutes) on 8 cores with 27,327 s of processor time, in two lanes (lint 109 s and coverage 2,763 s; sim-checks 361 s, elab 4 s, formal 411 s and mutants 1,930 s), on 4f5fd57. Not measured pinned to 2 cores on this revision (see Known issues) | `.ci/run` |
| Timing of the large build at the slow corner | 2.222 ns, no negative slack | missed on the RTL of 0470c0f: worst slack -0.4 ps with ideal clocks (an estimator lane's activity product) and +12.9 ps by the layout estimate, which synthesis counts against the 93% of the period that it aims at (`tools/README.rst`), 1,993,665 cells (one run). Earlier runs: +15.9 ps and +5.8 ps at 5ef8873, +29.4 ps and +6.0 ps on the RTL of b5e2862 (757efe9), -120.0 ps and -2.3 ps at 6b2b078 | `make synth` |
| Layout of every block, whole or unit by unit (22 units), at 450 MHz, corners WC and BC | every net routed, no DRC violation, no negative setup or hold slack | 21 of 22 units met: every net routed, 0 DRC violations in all 22; `scan` (the allocator's demand scan, 16 cores) misses setup at WC by 27.7 ps on a path from its input port; worst hold +6.7 ps (`round`, BC); on the RTL of a6e3151 for 21 units, whose sources are unchanged since, and of 0470c0f for `capping` (WC setup +500.5 ps, BC hold +7.1 ps), figures per unit in `syn/layout/README.rst` | `make pnr-<unit>` of every unit, `make pnr-report` |
| Routed unit netlists against their RTL | equivalent | all 22 routed units equivalent to their RTL, on the same layouts (`capping` on 0470c0f, with `LAYOUT_UNITS=capping`) | `make equiv` (in four calls that named the units) |
| Small build's synthesized netlist in `top_smoke_small`, and from unknown values | every output equal to the RTL's on every cycle; every control output known after reset | the small build synthesized into 684,495 cells; `top_smoke_small` passes with the netlist equal to the RTL on all 215 cycles compared, and every control output is known in the 64 cycles after a reset from unknown values, on the RTL of 0470c0f. That synthesis, which is not timed against a target, reported +28.9 ps with ideal clocks and +0.1 ps by the layout estimate | `make gate-netlist`, `make gate-test`, `make gate-xcheck` |

`make synth SYNTH_UNITS=1` keeps each unit of the large build as a group and
reports its cells. The table below comes from such a run on the RTL of
03b8e5a, which gave the same total and the same worst slack as the plain
`make synth` of that RTL.

| Unit | Cells | Cells per core |
|---|---|---|
| Budget allocator | 928,275 | 14,504 |
| Telemetry | 327,815 | 5,122 |
| Power estimator | 225,819 | 3,528 |
| Ramp limiter | 123,656 | 1,932 |
| Sequencer | 77,791 | 1,215 |
| Rail model | 45,776 | 715 |
| Register block | 45,609 | 713 |
| Capping loop | 32,560 | 509 |
| Idle states | 22,755 | 356 |
| Droop response | 18,930 | 296 |
| Thermal manager | 15,767 | 246 |
| Top-level glue | 31,964 | 499 |

The allocator is half the design because each of its passes keeps a
datapath for all 64 cores. The breakdown of an earlier run gave the demand
scan's 64 units about 155,000 cells, the 24 pricers 143,000, the share step
111,000, the fill, trim and round passes 175,000, the inputs 59,000, the
price registers 51,000 and the output guard 43,000. The estimator grew by
about 67,000 cells with its carry-save rows. Telemetry's size is its 576 residency and
throttle-reason counters with their snapshots (195,000).

## Release

This is not release 1.0. The layout of the allocator's demand scan misses
setup by 27.7 ps, package settling misses its target on the steps
counted under Known issues, a mass wake misses it under Power and Gradient
on the large build and under priority and hybrid on the small build, the
direct package mass wake misses on the large build, `make synth` misses the clock by 0.4 ps on the present RTL, a wake cut by a reset of the block alone waits for a ramp grant
instead of enabling its clock at once, the restart guard has the open review
cases RV3-1 and RV3-2, two release proofs had no verdict with the guard, the
run of `.ci/run` on two cores is estimated over its 90-minute aim, and the release
proofs were not run on this RTL.

## Known issues

Each line is a missed target, a test that fails or a weakness found by a
review or a probe, with its reason. The review cases are described in
`doc/design_review.rst`. The tests that are expected to fail are listed in
`dv/known_issues.txt`, each with the exact failure lines of its miss and
their figures. A listed test that fails in any other way, prints a
simulator or assertion error, hangs or times out fails the run
(`runner_known_issues` checks that rule).

### Missed targets

- Package settling misses the specification's 1% within 40 periods with under
  3% overshoot on 43 of the 72 steps of the twelve policy tests: every
  policy but priority misses on the small build, and priority, power,
  gradient and hybrid on the large build (`top_settle_*`, each miss with its
  figures in `dv/known_issues.txt`). The hybrid policy with a negative guard
  misses on 5 of its 6 steps on the small build, outside those twelve tests.
  Equal share and demand-weighted on the large build, priority on the small
  build and the hybrid policy with a negative guard on the large build meet
  it on all six steps. The gains kp 0.125 and ki 0.25 are the capping
  chapter's recommended settings, and the package gains still reset to 0.
- After a mass wake from a cap at 60% of full power (`top_wake_policy_*`),
  Power and Gradient peak at most 1.79% above the cap, but four runs miss
  the 40 periods: Power at `POL_COUNT` 1 and 63 and Gradient at 63 on the
  large build come within 1% after 47 to 50 periods, and Gradient at 1 on
  the large build is 0.83% below after 50. Priority (5.75% above) and hybrid
  (3.70% above its set point) on the small build miss as well: their
  allocation leaves up to 2.5 W of the grant unspent in one period and
  spends it in the next, a limit cycle of the allocation's price, not a
  windup (the moves flags do not apply to them).
- After a mass wake with each rail limit at 60% of its current, every rail
  run stays within 3% above its limit, but several rails rest below it:
  a rail whose next lift costs more than an eighth of its price plus the
  proportional term waits below the limit (design review RV5-4), and one
  rail lift costs 12% to 20% of a rail on the testbench's table. Those runs
  are listed in the mass-wake row. With a small `kp_rail` the rest is not
  bounded by one lift but by `256 * (L - P/8) / kp`: a rail at 8 A with
  `kp_rail` 1 to 4 stays there under a limit raised to 20 A (RV5-11, a
  closed loop of the control model, not a test). The 1% band is printed but not checked
  for a rail.
- After a mass wake under a package cap at 60% of `PKG_POWER`, with the
  policy from the enable, a quartered load and every die at code 400
  (`top_wake_pkg_direct_*`), the small build meets both figures, but the
  large build does not: Power at `POL_COUNT` 63 peaks 3.10% above the cap,
  and Power and Gradient at 1 and Power at 63 are not within 1% for good
  inside 40 periods. Once the error falls inside an eighth of the set point
  the package runs by the ordinary rule, and its integrator rises 7.4%
  above the set point while the measured power lags the priced sum; later
  single allocations price 5% to 6% below the grant and swing the power
  across the 1% band. A climb bound at the set point in every period whose
  moves flag is set (RV5-12) and one at the set point less the
  proportional term (RV5-10) were tried and made the settling and
  mass-wake runs of the small build worse; the package rule stays as it
  is. The same tests give the same figures on the RTL of 757efe9.
- Under equal share, priority, demand-weighted and hybrid the package
  integrator has no moves bound, and it winds up to its max while rail
  limits bind; raising the rail limits then overshoots the cap (RV5-5).
- A rail without a proportional gain and every thermal scope have no lead
  bound, because it would stall them below their limits (RV5-2, RV5-3);
  their integrators can still wind up in a period whose moves flag is
  clear. `top_wake_therm_*` (small build only) found no core's thermal
  integrator more than one level's price above its priced sum after a mass
  wake, but no copy of the RTL without the bound was run against it.
- With the loop on and every core woken at once, package power never
  overshoots the cap but on the large build ends 1.06% below it after 50
  periods, against 1% within 40 (`top_wake_all_large`). The small build
  meets the target.
- `make pnr` fails: the allocator's demand scan (`scan`, 16 cores) misses
  setup at the slow corner by 27.7 ps after layout, on a path from its
  input `hold_price` (660 ps after the clock edge by the SDC) through a
  ripple add to `hold_step`. In the block that input is a register of the
  price lanes, and `make synth` meets the path at full size. The other 21
  units meet every figure. The miss is in the RTL of a6e3151 and was laid out
  once; a fix would register the scan's hold price or split that add.
- The layout covers every block, but not the glue logic of the allocator's
  own module (the sum trees' input select and its commit registers) or of
  the top module, and the telemetry block only at one rail
  (`syn/layout/README.rst`). The allocator's units see the SDC's port delays
  on inputs that come from logic of another unit inside the block.
- `make synth` of the present RTL (0470c0f) misses 450 MHz with ideal clocks:
  worst slack -0.4 ps, on an estimator lane's activity product
  (`u_estimator.g_lane[6].u_lane.product_low[21]`), which no change touched;
  by the layout estimate it meets with 12.9 ps, 1,993,665 cells. The first
  form of the rail bound (5ef8873) met with +15.9 ps and +5.8 ps. Both are
  slower with ideal clocks than the +29.4 ps of 757efe9, which the change to
  the capping loop (about 1,000 cells) was to keep; two attempts, listed.
- `make synth` of 757efe9 met 450 MHz with ideal clocks by 29.4 ps and by the layout
  estimate by 6.0 ps, against the synthesis aim of 93% of the period. Both
  margins are small, and synthesis of the whole block moves single paths by
  tens of picoseconds, up to about 180 ps, from one RTL change elsewhere to
  the next; a changed RTL can miss again.
- `.ci/run` pinned to two cores is estimated above the 90-minute aim,
  though below the 120-minute limit. The run of a6e3151 took 20,383 s of processor time
  beside layout runs that kept the machine oversubscribed, which may inflate that figure; the run of 6b2b078 took 12,023 s of processor time on
  8 cores shared with other runs, about 100 minutes on two if both stay busy, although the four
  long proofs run in `make formal-release` (see Build and test). The last full two-core run, on
  a clean clone of e291227 with `taskset -c 6,7` while other jobs kept cores
  0 to 5 busy, took over 2 hours in `make coverage`, and `make formal` failed
  after 9,152 s on `seq_safety`, which gave no verdict within 3,600 s. On 8
  cores the run took 2,332 s (38.9 minutes) with 20,260 s of processor time.
  The parts measured since on cores 6 and 7, on the same loaded machine, are
  these:

  | Part | Processor time | Measured with |
  |---|---|---|
  | The four proofs of `make formal` | 389 s, 403 s of wall clock on one core | `make formal`, commit 8f463f6 |
  | 23 of the 29 coverage compiles, the largest first | 5,171 s: `tb_large.f` 1,580 s, `tb_small.f` 917 s, the register block testbench 447 s (large) and 368 s (small), the rest 191 s or less | `make coverage`, commit fb5bca6, stopped before its end |
  | The first 35 tests of 304 under coverage | 1,498 s, each top-level settling test about 72 s in the small build and 352 to 372 s in the large build | the same run |
  | One mutant of the capping loop (M009) | 60 s to compile its testbench on the unmutated tree and 40 s in the mutant's tree, where 3 of 56 compiles hit the compiler cache | `python3 dv/mutants/run.py --id M009`, commit 84f2441 |

  From these, the coverage run needs about 5,500 s of processor time for its
  29 compiles and several thousand more for its tests, of which the seven
  settling tests of the large build take about 2,500 s. `make mutants` compiles
  a unit testbench again for each of its 46 rows and the top-level testbench
  for the three rows that only top-level tests catch, because the compiler
  cache finds almost nothing in a mutant's tree, so it is of the same order.
  These two, with the top-level and register block compiles leading, are the
  largest parts left.

### Tests that fail

Each of these is listed in `dv/known_issues.txt` with its failure lines.

- The ten `top_settle_*` tests, `top_wake_all_large`, the six
  `top_wake_policy_*` tests and the three large `top_wake_pkg_direct_*`
  tests of the missed targets above.
- `top_wake_rail_direct_power_small`, `top_wake_rail_direct_gradient_small`
  and `top_wake_pkg_direct_power_small`: the idle checker sees one or two
  cores raised one clock level above the idle cap in the first cycles of
  the gating request while Power or Gradient still climbs. Not traced; the
  idle cap that reaches a frequency increase three cycles late (RV-5) is
  the likely cause.
- `top_control_hybrid_held`: nine windows of `hybrid_settle_small` that held
  their allocation's levels measure 1.42 to 1.47 W below the allocation's
  price, against the allocator chapter's bound of 2% of the price plus
  rounding codes. The trim pass lifts one rail and lowers every core of
  another by one level, but prices them at that rail's old voltage, which
  the sequencer then lowers. The allocator chapter states this exception to
  its price bound, and pricing such a rail at its lowered voltage is not
  built. The in-test price check of the settling tests leaves such windows
  out and counts them.
- `top_wake_warm_loop_off_small` and `top_wake_warm_loop_off_large`: a wake
  cut by a reset of the block alone waits for a new ramp grant at the
  ceiling instead of enabling its clock at once (see the weaknesses below).
- `top_restart_stuck_ack_large`: the restart guard behaves as specified,
  but the testbench's package-controller trace sees the grant at its maximum
  where it expects 0x1800000 in the first period after the cap is set, while
  the initialization still waits in the guard. The small build passes. The
  cause, in the trace or in the loop's handling of the saturated flag before
  the first allocation, was not traced.

### Weaknesses found by review, not fixed

- A core whose ceiling rose since its demand pass takes the water level
  whatever it can use, so after a mass wake part of the grant stays unspent
  for one allocation (RF-2). A demand that does not fit the grant at any
  level is not served and the integrator winds up (RV2-5).
- Frequency increases obey the droop and thermal caps of their grant cycle,
  but the idle cap and the software ceiling reach them three cycles late
  (RV-5, stated in the sequencer chapter).
- After a table swap the window's frequency sum uses the old table for one
  window (RE-3, stated and measured in the estimator chapter).
- The rail model starts from zero inductor current, so enabled under load it
  rings for tens of microseconds, and enabled before the first coefficient
  apply it steps with an all-zero set (RV-8, RV-9). The rail model chapter
  states both rules for software.
- Only the integer part of each energy counter can be read, so with a
  `TEL_SCALE` that has fraction bits a rail's reading can exceed the sum of its
  cores' by up to seven codes (RV-10).
- A wake cut by a reset of the block alone goes back for a new ramp grant
  at the ceiling when it reaches `CLOCK_WAIT`. The ramp limiter leaves such a
  reset with empty buckets, its slowest refill and its slots held, so with
  the loop left off the clock comes on only after that grant, not at once as
  the plan's wake rule asks (`top_wake_warm_loop_off_*`, which fail: both
  cores still wait for the grant 2,000 cycles after the reset).
- Found by a read of the restart guard, the table check and the idle waits
  (RV3 in the design review), not fixed:
  - A regulator or clock generator that finishes, during the
    initialization's request, a request that timed out before a reset of the
    block alone is taken as a clean handshake, because the interface chapter
    gives a deadline only to a request cut by the reset (RV3-1).
  - The guard counts the timeout in force, so a shorter timeout written just
    after the reset ends it before a device's deadline under the reset value
    (RV3-2).
  - `CLOCK_WAIT` can time out with a clock generator that meets every
    timeout, because no chapter relates `IDLE_TIMEOUT` to three clock
    handshake timeouts (RV3-3).
  - The re-issue after a fault clear has no droop-hold, ramp-grant or
    present-cycle cap term (RV3-4).
  - The reset column of the interface chapter's register table gives 0 for
    fields that reset to 15, 51,000 or the powered idle state (RV3-6).
  - With a timeout of 0 or 1 the guard ends one cycle late (RV3-8), and the
    unused idle state code reached in `ACTIVE` stops the clock and raises
    isolation at the same edge (RV3-9).
- The idle unit's ramp-grant waits have no timeout of their own. The ramp
  limiter bounds them, but its bound (about 1.2 s at the slowest settings)
  is beyond the 16-bit `IDLE_TIMEOUT`.
- Found by a read of the allocator's trim check, not fixed: the check exempts
  a thermally floored core by its flag alone, so a fault that raised such a
  core in the trim pass would pass the check (the allocator case
  `trim_hot_first` catches it by the levels), and the check runs only on
  trims that lower every other core.
- Found by probes of the RTL, not fixed: three carry-select adders
  (`msk_rail_add`, `msk_tel_add`, `msk_select_add`) that could be one
  module; the parallel-prefix adder written twice, as a function of the ramp
  limiter's bucket and of the thermal filter; and the compare by parts
  written twice, in the demand scan and its units. Synthesis rebuilt plain
  adds and the carry-select form as ripple chains where its estimate of the
  layout left time, which is why the prefix form is written out as logic.

- Found by a review of the anti-windup and sampling rules (RV4 in the design
  review), not fixed: a short droop cap makes a core's thermal scope
  saturated at the capped price, so its integrator follows that price down
  and climbs back only by `ki` times the error (RV4-2); with `kp` 0 a
  saturated scope's grant is exactly its last priced sum, so a rise in
  activity lowers cores for one period (RV4-3); and a loop enabled in the
  same window as the last op-point table write takes its first allocation
  from a commit on the old table (RV4-4).
- Found by a review of the moves bound of every scope (MS in the design
  review), not fixed: the bound never lowers an integrator that is already
  high, such as one at max from the enable or one that climbed while another
  limit bound, so a later climb can still meet that budget (MS-5, not
  tested).
- Equal share leaves a core one level below its ceiling for one allocation
  after a one-code temperature step, however large the grant, because the
  core's demand was priced at the previous latch's temperature and the
  surplus goes to no core (`top_windup_ceiling_raise_small`; the control
  model gives the same levels).

### Limits of the checks

- No test reaches the saturation of the raise in the allocator's output
  flags, which is now a carry-select add whose top bit picks the result: a
  wrong saturation passed every test (design review RS-18). No proof of the
  new form against the old was run.
- The restaged units were compared with the RTL from before the restaging
  at the top-level ports in the small build's top-level tests and six of the
  large build's (94 tests, no output differing on any cycle); the other
  large-build top-level tests were run against the reference model only
  (design review, "Review of the restaged stages").

- No top-level test holds a core's temperature at its limit through a mass
  wake. The plant's thermal time constant is about 67 periods, so a core
  reaches its ceiling long before its temperature reaches the limit, and 3%
  of the limit's rise above ambient is below one 0.25 C sensor step. The
  thermal moves flag is covered by `cap_windup_moves_*`, `cap_random_*`,
  `cap_recover` and the allocator cases `power_thermal_refused`,
  `gradient_thermal_refused` and `power_thermal_bound`.

- The settling tests' in-test price check finds the rails that the trim
  pass lowered from two allocator signals (`trim_keep`, `trim_taken`), not
  from the ports; `check_control.py` compares every allocation's levels with
  the control model.
- The proof that no energy count is lost (`tel_energy`) is bounded at depth
  18, one window and its commit, with the scale narrowed to 1 bit and the
  counters to 24 bits. One attempt at the small build's own widths by
  k-induction had no answer in 45 minutes.
- The capping loop's recovery from the floor (`cap_floor`) is proved for one
  package or rail controller at two configurations; thermal scopes, the
  loop's scope order and the period timer are outside that proof.
- The sequencer's handshake proof and its small-build safety proof hold for a
  bounded configuration (timeouts of at most 3 cycles, a table top of at most
  code 2, fast slews); the sequencer chapter argues why they stand for longer
  values, which is not a proof.
- In windows whose voltage the testbench does not know to the cycle, the
  top-level check compares the committed bank with the estimator model on the
  sequencer's own voltage in force, and allocator flags after an allocation
  the model did not decide are used unchecked. `check_control.py` counts both.
- M014 is proved equivalent only at 2 cores on 1 rail, and M011 by the history
  proof together with an argument; M002 and M015 are waived, with reasons in
  the mutant table. The six telemetry rows (M040 to M045) are all proved
  equivalent, so no telemetry mutant shows a test catching a fault.
- `make gate-test` runs `top_smoke_small`, 216 cycles, shorter than one
  estimate window, so the netlist's estimator results are not compared.
- The top-level testbench is compiled with `--unroll-count 4`.
  Verilator keeps only the last nonblocking write to an element of a packed
  array made in a loop that it does not unroll, so the testbench assigns whole
  vectors there.
