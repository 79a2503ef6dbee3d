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
- PI capping loops with anti-windup and a Smith predictor for package power,
  rail current and core temperature, run every 450 cycles on one pipeline.
- Budget allocator with the equal-share policy, rail-voltage pricing, a fill
  pass that can lift a rail's voltage, budgets that always fit, and floored
  flags.
- Operating-point sequencer with regulator and clock-generator handshakes,
  slew waits, timeouts, faults, and voltage floors and frequency ceilings that
  keep every rail above the table voltage of its cores.
- Thermal manager with per-core filtering, trip, external hot input with hold
  time, and latched critical shutdown.
- APB4 register block with PSTRB, PPROT and PSLVERR, double-buffered
  estimation tables swapped at window boundaries, a locked op-point table,
  sticky status and interrupts. The C header `rtl/include/msk_pmu_regs.h` is
  generated from the register description `rtl/regs/msk_regmap.py`.

Specified but not built yet: the rail model, the droop response, the ramp
limiter, the idle-state unit, telemetry and the allocation policies other
than equal share (see the known issues). The specification is in `doc/`,
starting with `doc/interface.rst`.

## Build and test

You need Verilator 5.052, slang, Python 3.11 with NumPy and SciPy, and
SymbiYosys for the proofs. The synthesis and layout tools, their versions and
the step each one runs are described in [tools/README.rst](tools/README.rst).

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, failing on any warning |
| `make test` | Every test listed in a `testlist` under `dv/`, from random initial state |
| `make elab` | Elaboration of both builds with the synthesis tool's chip rules |
| `make synth` | Synthesis and timing of the large build at the ASAP7 slow corner |
| `make formal` | Every proof in `dv/formal/`, each of which must pass |
| `make coverage` | The tests with line and branch coverage, merged into `build/test/coverage/` |
| `make mutants` | The mutants of the units listed in `dv/mutants/enabled.txt` |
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
| Allocation latency after the capping result | 200 cycles | 183 in the unit tests, 173 at the top (large) | `make test` |
| Capping result after the period start | within the period | 83 cycles (large), 29 (small) | `make test` |
| Package settling after a stepped cap, large build | 1% within 40 periods, overshoot under 3% | 26 to 45 periods, overshoot at most 0.94%, final error at most 0.78% | `make test` |
| Package settling after a stepped cap, small build | 1% within 40 periods, overshoot under 3% | equal load does not settle (final -0.5% to -1.5%, overshoot up to 4.15%); unequal load 21 to 41 periods, overshoot at most 2.83% | `make test` |
| Budget sum, rail and thermal budgets (small build sizes) | proved | unbounded proof by k-induction, 104 to 155 s | `make formal` |
| Sequencer voltage safety and handshake bound (4 cores on 2 rails, and the small build's 16 cores on 2 rails) | proved | safety unbounded by k-induction (k = 6 and 8), 1.8 to 3.6 min; handshake bound unbounded by PDR, 1 and 8.3 min | `make formal` |
| Mutants of the units in `dv/mutants/enabled.txt` | each killed or proved equivalent, at most two waived | 27 of the table's 30 rows: 24 killed, 1 proved equivalent, 2 waived; the capping loop's 3 rows are not run | `make mutants` |
| RTL line and branch coverage | 90% of lines and branches | 93.5% of line points and 97.9% of branch points, over the unit tests and the small build's top-level tests | `make coverage` |
| Timing of the large build at the slow corner | 2.222 ns, no negative slack | worst slack +11.8 ps by the layout estimate, -280.4 ps with ideal clocks, 765,602 cells | `make synth` |

## Known issues

Each line is a missing feature, a missed target or a test that fails, with its
reason.

- The rail model, droop response, ramp limiter, idle-state unit, telemetry and
  the allocation policies other than equal share are specified but not built.
  Until they are, the top holds `clk_stretch` and `issue_throttle` low,
  `core_clk_en` and `pwr_sw_on` high and `core_iso`, `ret_save` and
  `ret_restore` low, ignores `droop_code`, `idle_req`, `wake_event` and the
  retention and power-good acknowledges, and grants every ramp request one
  cycle after it is raised. Their register regions end in PSLVERR, and
  selecting another policy ends in PSLVERR.
- A reset of the block alone still drives every power switch on, because the
  rule that keeps gated cores gated through reset belongs to the idle-state
  unit.
- `top_settle_large` fails (`make test`): the two 20% first-cap steps settle
  in 42 and 45 control periods against 40. Overshoot and final error meet
  their targets. Two gain settings were tried.
- `top_settle_small` fails (`make test`): with equally loaded cores the
  allocator can only offer levels about 8% apart at the 20.88 W cap, so power
  alternates around the cap and never settles within 1%, and the step down
  overshoots by 4.15%. The unequal-load first-cap step settles in 41 periods.
  The allocator's pass that overspends by one rail lift and then lowers other
  cores is not built, because it does not fit the 200-cycle budget.
- With one busy core among idle ones on each rail, the allocator prices about
  43% of the grant, because the fill pass raises a core by at most one level
  per round and runs two rounds. The capping loop makes up for it by raising
  the grant over later periods.
- A core left at its floor on a rail whose voltage another core sets can be
  priced above its budget without a floored flag.
- `make synth` misses 450 MHz with ideal clocks: -280.4 ps, worst in the
  allocator pricer's voltage and activity products, while the layout estimate
  meets it (+11.8 ps). Two rounds of pipelining were done on this RTL. A third
  round, which split the pricer, predictor, share and leakage products and
  copied high-fanout operand registers, left the ideal-clock slack at
  -280.9 ps (worst now in the allocator's rail share products) for 10% more
  cells, so it was not taken. Most of the remaining loss is on unbuffered
  nets with fan-outs of 20 to 90, which the synthesis run does not buffer.
- The sequencer's handshake proof and its safety proof at the small build's
  size hold for a bounded configuration (timeouts of at most 3 cycles, a
  table top of at most code 2, fast slews), and the proofs set every clock
  code equal to its level. The safety proof at 4 cores on 2 rails covers
  every configuration.
- The top-level check of capping results and allocations against the
  reference model has gaps. The predictor's deltas cannot be read over APB
  and the specification gives no bound on when the predictor finishes, so
  most grants are matched to one of up to 7 candidate values, and a sign
  error in the rail predictor deltas was not detected when planted in the
  model. No top-level test sets a thermal limit, only one limits a rail
  current, and periods after a device fault or a trip are not compared.
- No proof shows that the capping loop leaves the floor within a bound after
  the cap is raised; only the floor tests cover it.
- The capping loop's mutants are not in `make mutants`. M011 (a reset value
  of a register that is rewritten before it is read) survives its test, and
  no equivalence proof of it finished, the longest being 2,338 s at 2 cores
  on 1 rail. M014 is proved equivalent only at 2 cores on 1 rail, not at the
  small build. The mutants of the register block, estimator, thermal manager,
  allocator and sequencer run in `make mutants`, with two survivors waived in
  the table with their reasons.
- The simulator named in `tools/` has run every unit and top-level test, in
  separate selections, and all pass there but the known issues. The whole
  suite has not been run in it in one `make test SIM=...`, and the unit tests
  other than the estimator's last ran in it on an earlier tree (see
  `doc/verification.rst`).
- Line coverage of the RTL in `make coverage` is 93.5% (unit tests and the
  small build's top-level tests); the uncovered code of each file is listed in
  `doc/verification.rst`. Toggle, expression and FSM coverage were not
  measured, and no RTL file has cover statements.
- `make test` and `.ci/run` have not been timed since the sequencer and
  allocator testbenches were changed. Before, the large build's sequencer
  testbench took 6 to 22 minutes to compile and brought `.ci/run` to about
  21 minutes on 8 cores, because Verilator unrolled its 64-core loops into
  one function of about 415,000 lines. Both testbenches now compile with
  `--unroll-count 4`, and the sequencer's also with
  `--output-split-cfuncs 200`, set by a `verilator` line in their testlists.
  Run as `python3 dv/run_tests.py -k '^seq_|^alloc_' -j 2`, the large
  sequencer testbench then compiled in 17 and 23 s instead of 1,186 s, and
  the 29 tests took 31 and 39 s instead of 20 minutes, each log matching the
  old one. The load average was 5 to 7 during the new runs and rose from 1
  to 30 during the old one. Verilator keeps only the last nonblocking write
  to an element of a packed array made in a loop that it does not unroll in
  an initial block or its tasks. This made 2 allocator and 20 sequencer
  tests fail with fewer unrolled loops, so both testbenches now assign whole
  vectors.
- The gate-level test, layout, equivalence of the routed netlist and the
  release flow have not been run.
