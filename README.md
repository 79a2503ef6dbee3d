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

- Two builds: 64 cores, 8 rails and 16 events per core, or 16 cores, 2 rails
  and 8 events per core.
- Power estimate per core every 256-cycle window from 4-bit event counts,
  with window-average V² scaling and leakage interpolated in voltage and
  temperature, on eight shared multiply lanes.
- Exact discrete second-order model of every rail, updated every 8 cycles.
- Droop response with two thresholds and hysteresis, clock stretch within
  two cycles, and escalation to a frequency step.
- Ramp limiter with a per-rail limit on concurrent ramps and a current budget.
- PI capping loops with anti-windup for package power, rail current and core
  temperature, run every 450 cycles.
- Budget allocator with equal-share, priority, power, gradient,
  demand-weighted and hybrid policies, done within 200 cycles.
- Operating-point sequencer with regulator and clock-generator handshakes,
  slew waits and timeouts.
- Idle states with clock gating, power gating with retention, and inrush
  staggering.
- Thermal manager with filtering, trip, external hot input and critical
  shutdown.
- Telemetry with 64-bit energy counters that carry their fraction, residency
  and throttle-reason counters, read as atomic snapshots.
- APB4 register block with double-buffered estimation tables and interrupts.

## Build and test

You need Verilator 5.052, slang, Python 3.11 with NumPy and SciPy, and
SymbiYosys for the proofs. The synthesis and layout tools, their versions and
the step each one runs are described in [tools/README.rst](tools/README.rst).

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab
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

| Figure | Target | Measured | Make target |
|---|---|---|---|

## Known issues
