Verification
============

Every unit has its own testbench under ``dv/unit/``, and the top-level
testbench in ``dv/top/`` drives ``msk_pmu`` through its ports. The
testbenches compare the design with reference models written from the
chapters, which are placed in ``dv/model/`` and beside the testbenches. The
bound checkers in ``rtl/checkers/`` assert each unit's rules in every
simulation of the unit, and the proofs in ``dv/formal/`` prove the main ones.
The tests are listed in a ``testlist`` in each folder, and
``dv/run_tests.py`` runs them. Verilator is the default simulator and also
measures coverage. The team's simulator runs the same tests through a
command in ``tools/tools.mk``, and the *Tools* document in ``tools/`` names
it.

This chapter describes what each target runs and how it judges the result.
The figures of the last CI run are given in the README, section "Measured
results", together with the commit they were measured on.

Test plan
---------

``python3 dv/run_tests.py --list`` prints every test with its testlist and
the Verilator options of each file list. The 17 testlists hold 415 tests. A
``py`` line runs a script that writes the inputs of the later tests of its
testlist or checks what the earlier ones wrote. Every other line is a
simulation, and most run in both builds, with names ending in ``_large`` and
``_small``.

========================  =====  ==============================================================  ===========================
Testlist                  Tests  Content                                                         Described in
========================  =====  ==============================================================  ===========================
``dv/top``                199    ``characterize``, ``top_prepare``, 186 simulations of the       *Top-level testbench*,
                                 block and 11 offline checks, in the table below                 section "Tests"
``dv/unit/seq``           54     27 cases in both builds: ``init``, ``raise_lower``,             *Operating-point
                                 ``cap_in_slew``, ``vreg_no_ack``, ``clk_late_ack``,             sequencer*, section
                                 ``reset_mid``, ``stray_ack``, ``random``, ``init_wait``,        "Verification"
                                 ``vforce_down``, ``clk_ack_hold``, ``idle_latency``,
                                 ``cap_at_grant``, ``hold_raise``, ``init_caps``,
                                 ``init_faults``, ``init_volt_caps``, ``replace_queued``,
                                 ``ack_at_reset``, ``ack_clear_high``, ``floor_latency``,
                                 ``vforce_reset``, ``freq_down_race``, ``vhigh_reset``,
                                 ``guard_drop``, ``guard_late_finish`` and ``guard_stuck``
``dv/unit/alloc``         15     ``alloc_cases``, then seven tests in both builds: the           *Budget allocator*,
                                 directed cases (``alloc_large``, ``alloc_small``),              section "Verification"
                                 ``overlap``, ``random``, ``reset``, ``rotation``, ``race`` and
                                 ``sampling``. The directed cases include ``trim_hot_rail``, a
                                 trim pass that lifts a rail holding a thermally floored core.
``dv/unit/alloc_scan``    4      ``alloc_scan_vectors``, the demand scan in both builds and
                                 ``alloc_scan_recip`` in the small build
``dv/unit/alloc_share``   5      ``alloc_share_vectors``, the share step and its reset in both
                                 builds
``dv/unit/cap``           30     ``cap_hybrid_cases``, ``cap_pred_price``, then ``period``,      *Capping loop*
                                 ``step``, ``windup_high``, ``windup_low``,
                                 ``windup_moves``, ``windup_priced``, ``zero_gain``,
                                 ``windup_release``, ``windup_follow``, ``windup_kp_only``,
                                 ``pred``, ``random``, ``carry`` and ``hybrid`` in both
                                 builds
``dv/unit/droop``         4      ``release_withdraw``, ``cap_charge``, ``random`` and            *Droop response*, section
                                 ``warm_throttle``, small build                                  "Verification"
``dv/unit/est``           19     ``est_model_checks``, ``est_characterize``, ``est_vectors``,    *Power estimator*, section
                                 then ``dr01``, ``dr02``, ``bank``, ``gating``, ``reset``,       "Verification"
                                 ``corner``, ``random_s1`` and ``random_s2`` in both builds
``dv/unit/est_smoke``     2      the estimator smoke test in both builds                         *Power estimator*
``dv/unit/idle``          9      seven cases of one core's idle state machine, among them        *Idle states*, section
                                 ``idle_crit_wake``, then ``idle_states_waits`` and              "Verification"
                                 ``idle_states_critical`` of the unit with its checkers
``dv/unit/rail``          18     ``rail_model_checks``, ``rail_vectors``, seven cases in both    *Rail model and ramp
                                 builds and ``rail_check`` per build                             limiter* below
``dv/unit/ramp``          13     ``ramp_model_checks``, five cases in both builds and            *Rail model and ramp
                                 ``ramp_check`` per build                                        limiter* below
``dv/unit/regs``          8      ``regmap_in_step``, ``regmap_expect``, then ``regblock``,       *Register block* below
                                 ``regblock_table_banks`` and ``regblock_crit_reset`` in both
                                 builds
``dv/unit/tel``           13     six cases in both builds and ``tel_halves_narrow``              *Telemetry* below
``dv/unit/therm``         20     ``therm_model_checks``, ``therm_vectors``, then ``filter``,     *Thermal manager*, section
                                 ``trip``, ``critical``, ``critical_warm``, ``hot``,             "Verification"
                                 ``hot_async``, ``reset``, ``random_s1`` and ``random_s2`` in
                                 both builds
``dv/model``              1      ``control_model_checks``, the unit checks of the control-path
                                 model
========================  =====  ==============================================================  ===========================

Most unit tests are named after their unit, case and build, for example
``seq_ack_clear_high_small``.

Top-level tests
~~~~~~~~~~~~~~~

A top-level test is named ``top_<test>_<build>``. Of the 68 tests below, 61
run in both builds, ``latency`` runs in the large build only, and
``floor_kp0``, ``vreg_noack``, ``clk_late_ack``, ``cap_in_slew``,
``thermal_trip`` and ``energy`` run in the small build only.

==================================  ==========================================================================
Group                               Tests
==================================  ==========================================================================
Registers and traffic               ``smoke``, ``random``, ``coef_swap``
Loop timing and budgets             ``latency``, ``budget_sum``, ``mixed_rail``
Settling under each policy          ``settle``, ``settle_priority``, ``settle_power``, ``settle_gradient``,
                                    ``settle_demand``, ``settle_hybrid``, ``settle_hybrid_guard``
Budget cuts, trim and floors        ``band_cut_power``, ``band_cut_gradient``, ``hybrid``, ``floor``,
                                    ``floor_kp0``
Faults, resets and trips in         ``vreg_noack``, ``clk_late_ack``, ``reset_midseq``, ``cap_in_slew``,
mid-sequence                        ``thermal_trip``, ``reset_traffic``, ``reset_ramp``, ``crit_reset``
Droop, ramp limiter and rail model  ``droop_latency``, ``droop_escalate``, ``droop_vdown``, ``droop_reset``,
                                    ``droop_warm_cap``, ``ramp_stagger``, ``rail_model``
Sequencer                           ``seq_hold_raise``, ``seq_droop_charge``, ``seq_withdraw``,
                                    ``seq_init_faults``, ``seq_fault_moves``, ``seq_init_caps``,
                                    ``droop_to_zero``
Idle states                         ``idle_cycle``, ``wake_all``, ``reset_gated``, ``wake_clock_gated``,
                                    ``idle_timeout``, ``idle_races``
Review cases                        ``rv_reset_entry``, ``rv_reset_wake``, ``rv_reset_clock_gated``,
                                    ``rv_wake_hold``, ``rv_ramp_starve``
Restart, table and idle waits       ``restart_late_ack``, ``restart_stuck_ack``, ``op_table_enable``,
                                    ``wake_before_enable``, ``wake_warm_loop_off``, ``wake_clock_noack``,
                                    ``reset_reads``
Telemetry                           ``energy``, ``residency``
Limits, faults and thermal events   ``therm_limit``, ``rail_limit``, ``fault_vreg``, ``fault_clk``,
                                    ``trip_control``, ``hot_critical``, ``capped_price``,
                                    ``capped_price_priority``
==================================  ==========================================================================

The restart, table check and idle-wait cases check the rules of design
review case DR-24:

========================  ==========================================================================
Test                      Rule checked
========================  ==========================================================================
``restart_late_ack``      the late end of a request cut by a reset of the block alone is waited out
``restart_stuck_ack``     an acknowledge high a timeout after reset or after its rise faults
``op_table_enable``       an enable is refused until the whole table is written and monotonic
``wake_before_enable``    a wake before the first enable gets its clock without the loop
``wake_warm_loop_off``    a wake cut by a reset of the block alone completes with the loop off
``wake_clock_noack``      the idle wait for a clock that never comes times out with a held fault
``reset_reads``           ``CORE_DROOP.CAP`` and ``RAIL_VFORCE`` read the safe values after reset
========================  ==========================================================================

The testlist first runs ``characterize`` and ``top_prepare``, which write the
tables and plant files of every top-level test, and ends with five offline
checks of the logs. ``top_estimates`` compares the logged estimates with the
estimator model, ``top_control`` and ``top_control_policies`` compare the
allocations and capping results with the control-path model, and
``top_capped_pricing_equal`` and ``top_capped_pricing_priority`` judge the
pricing of the ``capped_price`` logs. Each offline check reads the logs of
the tests named on its testlist line.

Register block
~~~~~~~~~~~~~~

``regmap_in_step`` fails if a file generated from the register description
differs from it, and ``regmap_expect`` writes the reset values and access
rules that the register block testbench expects. ``regblock_large`` and
``regblock_small`` check the reset values, unmapped addresses, access types,
configuration outputs, the table lock, coefficient swaps, status and
interrupts, and then run 20,000 random transfers against the testbench's
register model. Before that they try to enable the loop against an op-point
table that is not written, that lacks one level or one field of a level, and
whose frequency or voltage code falls at the first, a middle and the last
level, then enable it against a good table and check the lock. A run of 600
random table writes follows, each checked against the model's
``OP_TABLE_OK``. ``regblock_table_banks_large`` and
``regblock_table_banks_small`` run 3,000 random steps of shadow writes to
every table (coefficients, level frequencies, leakage grid and retention
fraction), swap requests and window closes, some of them in the completing
cycle of a write. After every step each active word on ``cfg`` must equal
the active bank of the register model, and ``TABLE_CTRL`` is read every 500
steps. ``regblock_crit_reset_large`` and ``regblock_crit_reset_small`` check
``IRQ_STATUS.CRITICAL`` and ``irq`` through resets of the block alone with and
without a kept shutdown, a one-cycle one among them, and through a power-on
reset, reading ``IRQ_STATUS`` from the first cycle after each.

Running the tests
-----------------

===================================  ==========================================  ===========================
Command                              Simulator                                   Output
===================================  ==========================================  ===========================
``make test``                        Verilator, every register random at start   ``build/test/logs/``
``make test SIM=<name>``             the simulator ``<name>`` of ``tools.mk``     ``build/test/logs/``
``make coverage``                    Verilator with line and branch coverage     ``build/test/coverage/``
``make sim-checks``                  the team's simulator, ``CHECK_SIM``          ``build/sim_checks/logs/``
===================================  ==========================================  ===========================

Each run also writes ``results.json`` with the outcome of every test, and
closes with a line of the form ``N passed, N failed``. A test listed in
``dv/known_issues.txt`` that fails only by the misses of its entry is
counted as an expected failure.

You select tests with ``TEST_ARGS``. The Makefile hands ``TEST_ARGS`` to the
shell without quotes, so give one ``-k`` for each pattern instead of an
alternation in parentheses, and write ``$`` as ``$$``. Select the ``py``
lines of a testlist together with the simulations that need them. The
top-level tests read the files that ``characterize`` and ``top_prepare``
write, and the offline checks read the logs of the tests named on their
testlist line. For example, the small build's top-level tests run with:

.. code-block:: none

   make test TEST_ARGS='-k ^characterize$$ -k ^top_prepare$$ \
       -k ^top_.*_small$$ -k ^top_estimates$$ -k ^top_control$$ -j 2'

Add ``SIM=<name>`` to run the same selection in another simulator, and
replace ``test`` by ``coverage`` to measure coverage.
The offline check ``top_capped_pricing_equal`` reads the logs of
``top_capped_price_*``, and ``top_capped_pricing_priority`` those of
``top_capped_price_priority_*``, so select them together as well.

Checker run
~~~~~~~~~~~

``make sim-checks`` runs the tests named in ``dv/sim_checks.txt``, one name
a line, in the simulator that ``CHECK_SIM`` in ``tools/tools.mk`` names, with
the assertions of every bound checker on. Each name is selected as an exact
match, and the tests run on as many jobs as the machine has cores. The design
under test starts every test from a random state in two-state values, seeded
by the test's seed as in Verilator, while the testbench stays in four states.
The simulator stops a test at its first failed assertion. The run fails at
once if ``tools.mk`` gives no command for ``CHECK_SIM`` or the list is empty.

The list holds 79 tests:

- ``characterize`` and ``top_prepare``,
- ``smoke``, ``random``, ``budget_sum`` and ``reset_midseq`` of the top
  level in both builds, and ``vreg_noack``, ``clk_late_ack``,
  ``cap_in_slew``, ``floor`` and ``hybrid`` in the small build,
- the first twelve sequencer cases of the testlist, ``init`` to
  ``idle_latency``, in both builds,
- ``alloc_cases`` and the allocator's ``cases``, ``overlap``, ``random``,
  ``reset`` and ``rotation`` in both builds,
- ``cap_hybrid_cases`` and the capping loop's ``period``, ``step``,
  ``windup_high``, ``windup_low``, ``pred``, ``random``, ``carry`` and
  ``hybrid`` in both builds,
- the six telemetry cases in both builds.

The offline checks of the top-level logs are not in the list. To add a test,
add its name to the list together with every script that writes its inputs.

Two constructs behave differently in the two simulators, so avoid them in
testbenches and checkers. Put a reset qualifier of a checker's property in
its antecedent and not in ``disable iff``. The condition of ``disable iff``
is evaluated with current values, so after a reset of one cycle the team's
simulator checks the first edge that Verilator skips. Configure the
testbench models only after a wait of one time step (``#0``), as the
top-level tests do, because the simulators run the initial blocks of
different modules in different orders and a model's defaults could
otherwise overwrite the test's settings.

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` installs Verilator, ``ccache`` and the other missing Debian
packages, stops if slang, ``verilator_coverage``, SymbiYosys, Yosys or the
solvers are missing, and installs SciPy into ``build/venv``. It then runs
two lanes side by side, ``make lint coverage`` in one and ``make elab formal
sim-checks mutants`` in the other, so that the second lane keeps the cores
busy that the last long tests of the coverage run leave free. ``make
coverage`` runs every test once, so CI does not run ``make test`` as well.
CI runs ``make formal`` and not ``make formal-release`` (see *Formal
proofs*).

Every target runs even when an earlier one fails. The output of the first
lane is shown as it runs, and that of the second lane after it. Each
target's log is kept in ``build/ci/``. The run ends with a table of every
target, its result, wall-clock time and processor time, then the test
counts of ``make coverage`` and ``make sim-checks`` as the runner printed
them and their sum in a line ``ci: N passed, N failed``, and fails if any
target failed.

Results
~~~~~~~

The runner judges every test on its own log. A simulation passes when it
exits with status 0, prints ``TEST PASSED`` and prints none of ``TEST
FAILED``, ``%Error`` and ``%Fatal``. A ``py`` step passes when it exits with
status 0 and prints no ``TEST FAILED``. A test whose model does not compile
or that reaches the runner's wall-clock limit fails.

A failing test that ``dv/known_issues.txt`` lists is an expected failure
only when it ran to its own verdict and every failure line it printed
matches one of the misses that its entry names. Failure lines are the
testbench's ``ERROR:`` lines and a ``py`` check's ``FAIL`` lines, and each
miss is a regular expression of the whole line, figures included. A
timeout, a crash, the watchdog, an assertion, any other failure line and a
miss that no line matched fail the run, and the summary gives the lines that
were not excused. A listed test that passes also fails the run, so the list
must be kept up to date. When a figure moves, you run the test with
``--misses`` and copy the lines that it prints into its entry.

==========================  ====================================================================
Target                      Passes when
==========================  ====================================================================
``make lint``               Verilator ``-Wall`` and slang report no warning on either build
``make elab``               both builds elaborate under the synthesis tool's chip rules
``make test``               every test passes or fails as listed
``make coverage``           as ``make test``, and the coverage report passes (see *Coverage*)
``make sim-checks``         every test of ``dv/sim_checks.txt`` passes or fails as listed
``make formal``             every proof file passes (see *Formal proofs*)
``make mutants``            every row is killed, proved equivalent or waived, with at most two
                            waived (see *Mutants*)
==========================  ====================================================================

The tests print the figures that the specification asks for, such as the
worst estimate error, the longest latency or the settling time of each step,
and the offline checks print the counts of what they compared. The README,
section "Measured results", gives these figures for the last CI run, and
``dv/known_issues.txt`` gives the figures of every expected failure.

Run time
~~~~~~~~

``.ci/run`` prints the wall-clock and processor time of every target, the
runner prints the processor time spent in compiles and in tests, and ``make
formal`` prints the processor time of every proof file. On a shared machine
the wall-clock times depend mostly on the load, so compare processor times.
The README, section "Measured results", gives the times of the last CI run.

Each test has a wall-clock limit of 1,800 s and each compile one of
3,600 s (``--timeout`` and ``--compile-timeout`` of the runner). Every test
also ends on its own watchdog or cycle limit, so the wall-clock limit only
has to catch a hang on a loaded machine. The largest cycle limits are those
of ``tel_wrap_large`` and ``tel_wrap_small``, 4 and 30 million cycles. Each
proof file is stopped at ``FORMAL_TIMEOUT`` (3,600 s). Within each of
``make formal`` and ``make formal-release``, the files that take longest
(those of ``FORMAL_FIRST`` in the Makefile, of which ``cap_floor`` is the
only one that CI runs) start first, so that none of them is left running
alone at the end.

CI must end within 90 minutes on two cores. The README, section "Build and
test", lists which proofs CI runs, with their times, and section "Known
issues" gives the estimate of a two-core run and its largest parts.

Gate-level checks
~~~~~~~~~~~~~~~~~

Three targets outside CI check the synthesized netlist of the small build.
``make gate-netlist`` synthesizes it, ``make gate-test`` runs
``top_smoke_small`` with the netlist bound beside the RTL and compares every
output on every cycle out of reset, and ``make gate-xcheck`` resets the
netlist from unknown values and checks that every control output is known
afterwards. The *Layout* document in ``syn/layout/`` describes them with the
layout flow and gives their results.

Compile options and order
-------------------------

A testlist line of the form ``verilator <file list> <options>`` adds Verilator
options to every compile of that file list. The options apply only when
Verilator runs the tests, and a second line for the same file list fails the
run. Five file lists use it:

=====================================  ================================================
File list                              Options
=====================================  ================================================
``dv/top/tb_large.f``                  ``--unroll-count 4``
``dv/top/tb_small.f``                  ``--unroll-count 4``
``dv/unit/alloc/alloc_tb.f``           ``--unroll-count 4``
``dv/unit/alloc_scan/alloc_scan.f``    ``--unroll-count 4``
``dv/unit/seq/msk_seq_tb.f``           ``--unroll-count 4 --output-split-cfuncs 200``
=====================================  ================================================

Verilator unrolls loops of up to 64 passes and copies every task into each of
its calls, so the 64-core loops of these testbenches would make functions of
hundreds of thousands of lines in the large build, which take many minutes to
compile. With loops of more than four passes kept, the longest function of
the sequencer testbench is the register update of the 64 clock channels and
device models, which ``--output-split-cfuncs`` splits.

Note that Verilator keeps only the last nonblocking write to an element of a
packed array made in a loop that it does not unroll, inside an initial block
or a task that it calls. Assign the whole vector instead, as ``set_targets``
in the sequencer testbench and ``pulse_grant`` in the allocator testbench do.

The runner starts the compiles that took longest in the last run in the same
build folder first, and keeps their times in ``compile_seconds.json`` there.
A compile without a recorded time could be long, so it starts ahead of the
timed ones, in the order of the size of its sources, the large build first.
Tests are ordered the same way by ``test_seconds.json``. Among the tests
that are ready, the one that took longest in the last run starts first. A
test without a recorded time starts ahead of the timed ones, those with the
largest ``+watchdog`` or ``+max_cycles`` first and the others in testlist
order. A simulation starts as soon as its own model is built, without
waiting for the other models of its testlist. A ``py`` line waits for every
earlier line of its testlist, and no later line starts before it ends.

By default the runner runs as many tests at once as the processes it may
use, which ``taskset`` limits. While models are still being compiled, every
test takes one of the compile slots described below, so that tests and C++
compiles share the ``-j`` slots. Each running compile keeps one job of its
own beyond them.

Each compile has two steps. Verilator writes the model's C++ into the
model's folder, one file for about every 20,000 statements, and ``make``
then compiles those files. Every ``make`` of a run takes its jobs from one
pool of ``-j`` slots, so a top-level testbench is compiled on every slot
that the short unit compiles leave free.

=====================  ===============  ==================================
Make variable          Value            Code
=====================  ===============  ==================================
``OPT_FAST``           ``-O1``          the model's evaluation
``OPT_SLOW``           ``-O0``          initialization and other run-once
``OPT_GLOBAL``         ``-O1``          Verilator's runtime library
=====================  ===============  ==================================

Verilator's makefile defaults to ``-Os`` for the model, at which gcc spends
most of a top-level compile in a few functions of several megabytes. At
``-O0`` the top-level model runs several times slower, which costs more in
the top-level tests than the compile saves, so the runner uses ``-O1``. You
can compile at another level with ``--cxx-opt`` (for example
``--cxx-opt=-O0``). The runner keeps the make variables of the last compile
in the model's folder and rebuilds every object when they change, because
make itself would keep the old objects. When ``ccache`` is installed the
runner compiles through it, and ``.ci/run`` keeps its cache in
``build/ccache``. Within one run this saves the runtime library, which every
model compiles with the same flags. It saves little else of a mutant's
compile, because each mutant's tree builds its own precompiled header, which
every file of the model includes.

Rail model and ramp limiter
---------------------------

Both units have testbenches in both builds, and each testlist ends with
offline checks that read what the simulations wrote. You run them with:

.. code-block:: none

   make test TEST_ARGS='-k ^rail_ -k ^ramp_'

The offline checks need SciPy, which ``.ci/run`` installs.

The rail model testbench (``dv/unit/rail``) replays vector files that
``gen_rail_vectors.py`` writes for each case, one line per cycle. The load
(``est.rail_current``) changes only with a window-done strobe every 256
cycles, and the set point (``opstate.vforce``) slews like a regulator. The
testbench compares every output in every cycle with the bit-exact model in
``dv/model/msk_rail_model.py``, with the timing of the *Rail model* chapter,
and logs each valid pulse. ``check_rail.py`` then compares the logged pulses
with the bit-exact model again and compares each voltage with a SciPy
simulation of the continuous circuit (``solve_ivp``, DOP853 at a relative
tolerance of 1e-12). In that simulation the load is constant over each step
and the set point runs linearly between the samples of two steps. The
coefficients are the exact discretization of each rail's R, L and C,
computed from one matrix exponential and rounded to Q11.20. Every rail has
its own circuit, with a characteristic impedance of 1 to 3 mOhm. The check
fails if a voltage differs from the SciPy simulation by more than the
specification's 1 mV.

=============  ======================================================================  ======================
Case           Stimulus                                                                Compared with
=============  ======================================================================  ======================
``step``       load steps of up to 60 A, Q of 1 to 4, resonance at 0.5 to 3 MHz        bit-exact model, SciPy
``ramp``       set-point slews of 0.25 to 48 rail codes per cycle under load steps     bit-exact model, SciPy
``resonance``  Q of 10 to 20 within 3 % of 879 kHz, the load toggled every window      bit-exact model, SciPy
               (879 kHz), sized for about 150 mV either side of the set point
``apply``      shadow writes without an apply, an apply at every phase of the frame    bit-exact model
               counter, applies while one is pending and in the copy cycle, shadow
               writes between the apply and the copy, and a reset that clears the
               active set
``enable``     the model enabled before any apply, then switched off and on at random  bit-exact model
               phases during slews and load steps
``overflow``   unstable and oversized coefficients that saturate ``v`` and ``i`` at    bit-exact model
               both limits, with every overflow pulse compared
``horizon``    horizons of 0 to 255, random ceilings and ``op_vmin`` tables on         bit-exact model
               lightly damped rails, so droop and margin reach both clamps
=============  ======================================================================  ======================

``dv/model/test_rail_model.py`` (``rail_model_checks``) tests the model
itself. Its float64 step is compared with the SciPy simulation, and its
integer update is checked on hand-worked sums, floors and clamps. Most of the
design's voltage error is the floor of the 25 uV output code, so the
bit-exact model is as far from the SciPy simulation as the design.

The ramp limiter testbench (``dv/unit/ramp``) drives the three requester
classes of every core with random requests, random levels and full flags.
Outside the ``withdraw`` case, each request is held until its grant, dropped
in the next cycle, and raised again at the earliest one cycle later. The
testbench asserts the handshake, one grant per rail per cycle, no grant
during reset and, in the bursts, the latency bound B of the *Ramp limiter*
chapter. It writes a trace of every cycle. ``check_ramp.py`` replays the
trace through ``ramp_model.py``, a model written from that chapter, and
compares every grant and every status output in every cycle. On the logged
outputs alone it also checks that each grant had enough tokens or a full
bucket at its decision, that the slots in use never exceed the limit, and
that grants of one rail are at least three cycles apart. The limiter's bound
checker asserts the wait bound W on every grant (*Ramp limiter*, section
"Checks").

============  =============================================================================
Case          Stimulus
============  =============================================================================
``reset``     the registers at their reset values after a power-on reset, with every
              requester raised and no grant in the first 300 cycles, then a reset of the
              block alone in mid-traffic with every slot held for 65,535 cycles, then the
              kept requests drained under programmed settings and one burst
``random``    14 phases of random register sets (slot-limited, bucket-limited, steps larger
              than the bucket), single fields and table entries changed in flight, and a
              reset in mid-run with requests held through it
``burst``     21 bursts in which every requester of every rail requests in the same cycle,
              with the reset values, random sets and sets limited by slots or by the bucket
``starve``    seven small requesters of every rail raised again at once after their
              grants, beside one large wake
``withdraw``  a request withdrawn before its decision, in the decision cycle, in the next
              cycle and in the grant cycle, alone and beside a rival, then withdrawals at
              random
============  =============================================================================

Telemetry
---------

The telemetry testbench (``dv/unit/tel``) drives ``msk_telemetry`` on its own
in both builds, with the unit's checker bound. Its reference model is part of
the testbench and follows the *Telemetry* chapter. You run it with:

.. code-block:: none

   python3 dv/run_tests.py -k '^tel_' -j 2

The model takes each window's increments, ``est.power`` times the
``TEL_SCALE`` of the ``window_done`` cycle, exactly in 80 bits, and adds them
to the core, rail and package counters at the end of the 13th cycle after the
``window_done``. It counts the nine conditions of every core in every cycle
out of reset, copies every counter after the edge of a snapshot cycle, and
clears everything in a reset cycle, a run in progress included. The counters
are seen only through the read port. Each ``read.start`` expects
``read.valid`` exactly 4 cycles later with the model's snapshot word, mapped
or unmapped, and a ``valid`` in any other cycle is an error.

The bank changes only with a ``window_done``, and the next one comes 14 to
300 cycles later, so the closest spacing that the chapter allows is used.
Idle states, limit reasons, trips, ``ext_hot``, ``critical``, droop and ramp
inputs change at random in mid-window. ``TEL_SCALE`` is drawn from the reset
value, values below 1.0, all ones, small integer parts with random fractions
and random words. It changes at random, and often in the cycle after the
copy. Reads are started 6 cycles apart, as the register block issues them,
except in ``stream``.

============  ================================================================================
Case          Stimulus
============  ================================================================================
``reset``     ``TEL_SCALE`` at its reset value and a window every 256 cycles, a read of every
              word from 0x6010 to 0x7FFC, then six snapshots at random phases
``random``    60 snapshots at random phases, each followed by reads of the package, every
              rail, every counter of three random cores and one random word, then a read of
              every word
``phase``     snapshots 0 to 23 cycles after a ``window_done``, twice, then windows 14 cycles
              apart with snapshots in the cycle before the commit, in it and after it
``stream``    reads started 0 to 3 cycles apart, and every word read in consecutive cycles
``midreset``  16 resets of 1 to 3 cycles with reads in flight and a run in progress, a read
              in the first cycle out of reset, a ``window_done`` in that cycle in a third of
              them and a snapshot in that cycle in a quarter
``wrap``      every core at full power and ``TEL_SCALE`` all ones, windows 14 cycles apart,
              run until the package counter wraps (2^18 windows, large build), and in the
              small build until rail 0 wraps as well (2^21 windows), with a snapshot after
              every third commit near each wrap
============  ================================================================================

The counters start from reset, so the wraps are reached by running at the
highest scale, not by starting near the wrap point. Six faults planted in a
copy of the model were each reported by the small build's ``random`` or
``phase`` case: the commit one cycle early, ``critical`` left out of HOT, a
read latency of 3, the fraction dropped, cores mapped to the wrong rail and
``IDLE_TRANSITION`` left out of CGATED.

The testbench leaves the following unchecked. No core energy counter, no
rail counter of the large build and no cycle counter reaches its wrap point
(2^24 windows for a core, 2^48 cycles), so the ``HI`` words of the cycle
counters are read only as 0. No snapshot falls within the 4 cycles from a
read's start to its answer, because the register block cannot issue both at
once and the chapter does not say in which read stage the snapshot is taken.
An answer due in a cycle in which ``rst_n`` is low is accepted with or
without ``valid``. The fraction of a counter cannot be read and is seen only
through its carries into the integer part.

Coverage
--------

``make coverage`` builds every testbench with ``--coverage-line`` and
``--coverage-user`` and runs every test, with the same assertions and checks
as ``make test``. CI runs the tests this way only (see *Continuous
integration*). Only the RTL is instrumented. ``dv/coverage/rtl_only.vlt``
turns line and branch coverage off in ``dv/`` and in the bound checkers of
``rtl/checkers/``, which are verification code that the report does not
judge, and the cover properties of the test plan still count because they
are user points. Each simulation writes
``build/test/coverage/<build>/<test>.dat``, and ``dv/coverage/report.py``
judges the data of each build on its own.

A build's coverage is that of every simulation compiled with the build's
parameters. The runner takes the build from the name of the testbench top
or of the file list, which must hold ``large`` or ``small`` as a part of its
own between underscores (``msk_seq_tb_large``, ``tb_small.f``). A
simulation whose names hold neither, such as a testbench of one core's idle
state machine, sets no build's parameters, so its data is merged into both
builds and the runner names it in its output. The unit tests
count for the units they instantiate. Within a build, a point is taken as one
source point (file, line, column and kind), hit if any instance of its
module was hit by any test. The report counts the line and branch points of
``rtl/`` and fails if either is below 90 % in either build. It also fails if
a simulation that passed wrote no data, if a data file holds a line it
cannot parse, or if an exclusion line cannot be read. A failed simulation can
stop before it writes its data, so its data is used when it is there, and
the test fails the run on its own unless it is a known issue.

Every point left out is listed in ``dv/coverage/exclusions.txt``, one line
each, with a file or glob, a scope (``file``, ``lines:A-B`` or
``function:NAME``), the kinds of point and the reason. The report warns about
an exclusion that matches no point. The exclusions are:

- functions whose ``if`` arms or ``case`` items are ``return`` statements,
  which Verilator 5.052 never counts (the read multiplexers ``image()`` of
  ``msk_regs_config.sv`` and ``msk_regs_units.sv``, and the saturating
  functions of ``msk_cap_pi.sv``, ``msk_rail_update.sv`` and
  ``msk_rail_extrapolate.sv``),
- functions that only set parameters, which run during elaboration and keep
  their points at zero (the depth functions of ``msk_csa_tree.sv``, the
  reciprocal table of ``msk_alloc_water.sv`` and the product offset of
  ``msk_rail_update.sv``).

The run also writes ``<build>.dat``, the merged data of each build, and
annotated sources in ``annotated/<build>/``. To get the figures of one
folder, filter the merged data by file name and let ``verilator_coverage``
summarize it:

.. code-block:: none

   cd build/test/coverage
   for unit in regs est therm cap alloc seq rail droop ramp idle telemetry; do
     { head -1 small.dat; grep -a "$(printf '\001f\002rtl/%s/' $unit)" small.dat; } > rtl_$unit.dat
     verilator_coverage --report summary rtl_$unit.dat
   done

Cover points
~~~~~~~~~~~~

The test plan's cover points are ``cover property`` statements in modules
that ``dv/top/cover.f`` binds into the units of the top-level testbench. The
runner adds ``cover.f`` to a coverage compile of any file list in the same
folder, so the points are counted in both builds and never in ``make test``.
A point is hit if any test of either build hits it, and the report lists
each one as hit or missed with its count in each build. A missed point fails
the run unless ``dv/known_issues.txt`` holds a line for ``cover.<name>`` with
the reason, as for a failing test. A listed point that is hit fails as well.
The list holds no cover point, so every one of the 54 points must be hit.
To add a point, add one labelled ``cover property`` line to the module of its
unit. The report finds it by its label.

==========================================  ================================  ================================================
Cover points                                Module                            Hit when
==========================================  ================================  ================================================
``c_policy_*``                              ``msk_tb_cover_alloc``            an allocation is published under each of the
                                                                              six policies
``c_floor_reason``, ``c_floored_*``         ``msk_tb_cover_alloc``            a core is allocated its floor, and the package,
                                                                              a rail or a thermal scope is flagged floored
``c_idle_*_to_*``                           ``msk_tb_cover_idle``             each transition of a core's idle state machine
``c_idle_timeout_*``                        ``msk_tb_cover_idle``             each acknowledge timeout of the idle states
``c_seq_*``                                 ``msk_tb_cover_seq``              a regulator or clock handshake ends acknowledged
                                                                              or in a fault, in each sequencer state that
                                                                              issues it
``c_droop_escalate_to_zero``                ``msk_tb_cover_droop``            a droop escalation takes a core's cap to level 0
``c_ramp_age_holds``                        ``msk_tb_cover_ramp``             an aged ramp request holds back a younger one
                                                                              that fits, with a slot free
``c_swap_*``                                ``msk_tb_cover``                  a coefficient swap requested with the window
                                                                              open, at its close, during the estimate and at
                                                                              the commit
``c_trip_mid_transition``                   ``msk_tb_cover``                  a thermal trip starts while a core's level
                                                                              differs from its committed level or its clock
                                                                              request is out
==========================================  ================================  ================================================

Formal proofs
-------------

The proofs are split in two runs. ``make formal-release`` runs the files
named in ``FORMAL_RELEASE`` of the Makefile (``seq_safety``,
``seq_handshake``, ``seq_cover`` and ``tel_energy``), which take hours on two
cores, and must pass before each release. ``make formal`` runs every other
``.sby`` file in ``dv/formal/``, and CI runs it. A new proof file therefore
runs in CI until it is named in ``FORMAL_RELEASE``.

Both targets run their files with SymbiYosys, from ``dv/formal/``,
``FORMAL_JOBS`` files at once (the number of cores unless you set it). Each
fails if a task fails or ends without a verdict, and a file stopped at
``FORMAL_TIMEOUT`` (3,600 s) has none. A name in ``FORMAL_RELEASE`` without
its file fails ``make formal-release``. The log of each file is
``build/formal/<file>.log``, and the run prints each file's verdict, its wall
clock time and the processor time that SymbiYosys reports.
Every file runs even when another has failed, and the target fails at
the end if any file's verdict is not ``passed``. The verdict line is also
kept in ``build/formal/<file>.verdict``, and the lines of the log that give
each task's result follow it. Either target fails at once if it has no
file to run.
``make formal-<file>`` runs one file. SymbiYosys starts the tasks of one
file at the same time. To run a single task, name it after the file:

.. code-block:: none

   cd dv/formal && sby -f --prefix ../../build/formal/cap_floor cap_floor.sby gap

The chapter named beside a proof states what it assumes and what it shows.

=================  =====================  =================================================  ================
File               Unit                   Property                                           Chapter
=================  =====================  =================================================  ================
``alloc_budget``   ``msk_alloc_guard``    budget sum, rail and thermal budgets               Budget allocator
``cap_floor``      ``msk_cap_pi``         the output rises above a floor within ``K`` steps  Capping loop
``cap_history``    ``msk_capping_loop``   history read only after the first period wrote it  none
``cap_recover``    ``msk_cap_pi``         integration toward the range is never blocked      Capping loop
``seq_cover``      ``msk_opp_sequencer``  initialization, ramp request and voltage decrease  Sequencer
``seq_handshake``  ``msk_opp_sequencer``  handshake bound                                    Sequencer
``seq_safety``     ``msk_opp_sequencer``  voltage safety with the droop caps free            Sequencer
``tel_energy``     ``msk_telemetry``      no energy count lost, bounded to one window        Telemetry
=================  =====================  =================================================  ================

Each proved property is also stated as a concurrent assertion in the unit's
bound checker under ``rtl/checkers/``, so it is checked in every simulation
of the unit as well:

=================  ==============================  ================================================
Proof              Bound checker                   Assertions
=================  ==============================  ================================================
``alloc_budget``   ``msk_budget_allocator_chk``    ``a_thermal_fit``, ``a_rail_fit``, ``a_pkg_fit``
``cap_floor``      ``msk_cap_pi_chk``              ``integ_never_falls_up``, ``integ_rises_up``
``cap_history``    ``msk_capping_loop_chk``        ``history_written_before_use``,
                                                   ``busy_after_start``
``cap_recover``    ``msk_cap_pi_chk``              ``integ_follows_rule``,
                                                   ``integ_never_falls_up``,
                                                   ``integ_never_rises_down``, ``integ_rises_up``,
                                                   ``integ_falls_down``, ``integ_within_max``
``seq_safety``     ``msk_opp_sequencer_chk``       ``rail_voltage_safe``
``seq_handshake``  ``msk_opp_sequencer_chk``       the request-age assertions of each regulator
                                                   and clock channel (``age < vreg_limit``,
                                                   ``age < clk_limit``), ``vreg_timeout_floor``
``tel_energy``     ``msk_telemetry_chk``           ``core_given_at_commit``,
                                                   ``rail_is_sum_of_cores``,
                                                   ``package_is_sum_of_rails``, the snapshot
                                                   assertions (``*_snapshot_exact``,
                                                   ``*_snapshot_held``),
                                                   ``commit_after_window``
=================  ==============================  ================================================

For ``cap_floor`` the checker states the part that holds in each step. A
positive error that is not blocked never leaves the integrator below its
old value clamped to its ceiling, and an integral step of at least one code
raises the integrator while it is below that ceiling. The bound of ``K``
steps depends on the harness's constants and is left to the proof.
``rail_voltage_safe`` compares each rail with a worst-case regulator model,
in which a lower code lands as soon as it is requested and a higher one
slews at ``slew_step`` from its acknowledge. The helper assertions that the
harnesses add to close an induction (for example those under
``SEQ_HELPERS``) are not mirrored in the checkers. ``seq_cover`` proves no
property and has no row.

The floor recovery proof ``cap_floor`` has four tasks, which use smtbmc with
bitwuzla.

==================  =====================  =====================================================
Task                Mode                   Shows
==================  =====================  =====================================================
``positive``        k-induction, depth 12  the output leaves 0 within ``K = 2`` steps
``gap``             k-induction, depth 12  the output rises above ``F = 767`` within ``K = 4``
                                           steps
``positive_cover``  cover, depth 24        ``K - 1`` steps at 0 can be reached
``gap_cover``       cover, depth 46        ``K - 1`` steps at or below ``F`` can be reached
==================  =====================  =====================================================

The cover tasks show that ``K`` is not larger than it needs to be. On the
harness as it was before the priced sum and the moves flag were added, the
proof tasks were also run as bounded checks to depth 50 on a copy of
``msk_cap_pi.sv`` that drops every step while the scope is blocked upward or
downward. Both failed in step 21, with the integrator held at 0 by the
floored flag or by the ``low`` flag of an output at 0.

Two proofs hold only within bounds. ``tel_energy`` is a bounded check to
depth 18, one window and its commit, with the scale narrowed to 1 bit and
the counters to 24 bits. The handshake proof and the small-build safety task
of the sequencer use the bounded configuration that the *Operating-point
sequencer* chapter gives (timeouts of at most 3 cycles, a table top of at
most code 2, fast slews), while the safety tasks ``two_rails`` and
``one_rail`` cover every configuration.

Mutants
-------

``make mutants`` runs ``dv/mutants/run.py`` on every row of the units listed
in ``dv/mutants/enabled.txt``, as the *Mutants* document in ``dv/mutants/``
describes. Every unit that has rows is listed, so the run takes the whole
table. It first runs the catching tests on the unmutated tree, then applies
each row and runs its catching tests, one testlist at a time and the
cheapest first, until one kills the mutant. It passes only when every row
is killed, proved equivalent or waived, and no more than two rows are
waived.

``dv/mutants/mutants.tsv`` holds 54 rows, M001 to M057 without M013, M024
and M036, which were removed when their lines left the RTL. Its waiver
column gives each row's status:

======================  =====  =====================================================
Status in the table     Rows   Rows
======================  =====  =====================================================
no waiver               40     each must be killed by one of its catching tests
proved equivalent       12     M003, M011, M014, M040 to M045, M051, M052, M053
waived with a reason    2      M002, M015
======================  =====  =====================================================

The table records no kill. The README, section "Measured results", gives
the outcome of every row in the last run.

======  ============================================  ===============================================
Row     Change                                        Proof or reason
======  ============================================  ===============================================
M002    ``msk_est_recip``: ``busy`` resets to 1       waived. ``busy`` reaches only the bound
                                                      checker, and the extra shift after reset
                                                      changes only ``recip``, which every division
                                                      rewrites before the core pipeline reads it.
M003    ``msk_thermal``: ``trip_cap < hot_cap``       equivalent at the small build, ``abc pdr``
        becomes ``<=``
M011    ``msk_capping_loop``: ``low_q`` resets to     equivalent by ``cap_history``. ``low_q`` is
        all ones                                      read only after every scope's bit is written.
M014    ``msk_capping_loop``: ``snap_rail_limit``     equivalent at 2 cores on 1 rail, ``scorr``
        resets to all ones
M015    ``msk_regs_apb``: ``data_q`` resets to all    waived. ``data_q`` is read only while
        ones                                          ``write_valid`` is high, after a write that
                                                      has loaded it from ``pwdata``.
M040    ``msk_tel_lane``: the select registers are    equivalent at the small build with the
        loaded in every cycle, not only with          multipliers cut, ``abc pdr``
        ``feed``
M041    ``msk_tel_read``: ``core_q[0]`` resets to     equivalent at the small build, ``abc pdr``
        all ones
M042    ``msk_tel_read``: the request is decoded in   equivalent at the small build, ``abc pdr``
        every cycle, not only with ``start``
M043    ``msk_tel_lane``: the products are loaded in  equivalent at the small build with the
        every cycle, not only after a select          multipliers cut, ``abc pdr``
M044    ``msk_tel_split_add``: the low half resets    equivalent at ``msk_tel_energy``, 2 cores on 1
        to all ones                                   rail with narrow counters, ``abc pdr``
M045    ``msk_tel_energy``: the window's scale        equivalent at 2 cores on 1 rail with narrow
        resets to all ones                            counters, ``abc pdr``
M051    ``msk_tel_read``: ``core_hit_q[0]`` resets    equivalent at the small build, ``abc pdr``
        to 1
M052    ``msk_tel_lane``: ``select_valid_q`` resets   equivalent at ``msk_tel_energy``, 2 cores on 1
        to 1                                          rail with narrow counters and the multipliers
                                                      cut, ``abc pdr``
M053    ``msk_tel_read``: ``rdata`` is loaded in      equivalent at the small build, ``abc pdr``
        every cycle, not only in the last stage of
        a read
======  ============================================  ===============================================

No test can kill M040 or M042 to M045. In M040, M042 and M043 a register
that is loaded only with a valid strobe is loaded in every cycle instead, and
it is read only in the cycle after the strobe, when both copies hold the same
value. M044 and M045 change a reset value that is never read. The low
half of the split adder is read only after an add has loaded it, and the
window's scale only after a ``window_done`` has loaded it. M044 is proved at
``msk_tel_energy``, which holds every instance of the adder, because the
adder's own output shows the reset value.

A proof with the multipliers cut can report a spurious difference, which
ends as ``undecided`` and never as equivalence. Three faults that do change
the lane's outputs (the select registers never loaded, the select valid held
high, and the power of slot 0 loaded for every core) were planted in
copies of the lane, and each gave a counterexample with the cut.

M051 and M053 cannot be killed either. ``core_hit_q[0]`` is copied on only
after a ``start`` has loaded it. The registers that ``rdata`` is loaded from
hold between reads, so loading ``rdata`` in every cycle gives the word it
already holds, and 0 after reset. In M052 the lane takes one slot through its
pipeline in the first cycles out of reset, with a power of 0 and a core
count of 0. The lane's outputs show that pass, so the mutant is proved at
``msk_tel_energy``, where it only writes 0 over the held count of slot 0,
which is already 0. The same proof at the small build gave no answer within
900 s.

M014, M044, M045 and M052 are proved at reduced sizes, not at the small
build. M044, M045 and M052 use the counter and scale widths of the energy
proof (``INT_W`` 8, so 24-bit counters, and ``SCALE_WIDTH`` 1).

The telemetry rows M050 to M057 were drawn from the energy, lane, adder,
read, cycle counter and top sources of the unit. Of the faults that the
telemetry tests are meant to catch, M056 counts a residency in the wrong
state and M057 leaves every core but the last out of a rail's increment.
No drawn row drops the carried fraction, splits a snapshot over two cycles
or swaps two throttle reasons. These faults were planted by hand, one at a
time, in copies of the RTL and run against the small build's telemetry
cases:

=====================================================  ===========================================
Planted fault                                          Cases that failed
=====================================================  ===========================================
every new energy count drops its fraction              ``random``, ``phase``, ``stream``,
                                                       ``midreset``
a snapshot in a commit cycle keeps a rail's value      ``random``, ``phase``, ``stream``,
before the commit                                      ``midreset``
a cycle counter's snapshot takes the high half         none, ``halves`` (16-bit counters), on
before the edge and the low half after it              the unit checker's snapshot assertion
CGATED counts ``IDLE_POWER_GATED`` in place of         all five
``IDLE_CLOCK_GATED``
PKG counts ``LIMIT_RAIL``                              all five
the last core of each rail left out of the rail        all five
increment
=====================================================  ===========================================

``reset`` keeps ``TEL_SCALE`` at its reset value, whose increments have no
fraction, so it cannot see a dropped fraction. The split snapshot shows only
on the edge where a low half wraps into the high half, 2^24 cycles after
reset at full width, which no full-width case takes a snapshot on. The
``halves`` case (``tel_halves_narrow``) narrows the cycle counters to 16 bits
and takes a snapshot on that edge, or in the cycle before or after it, for
every wrap of the low half. The unit has no priority between throttle
reasons, which are counted independently, so a swapped reason stands for a
swapped priority.

Requirements without a test that asserts them
---------------------------------------------

The table lists the requirements that simulation or a proof can check
(functions, figures, latencies, reset behaviour, register behaviour and
limits) but that no test asserts, or whose test does not measure the
requirement's own figure, with a test that would cover each. A check inside
a test that ``dv/known_issues.txt`` lists is counted as not asserted,
because a fault it finds is reported as the expected failure. The
requirements are named by their part and item.

=====================================  ===============================================  ===============================================
Requirement                            What is missing                                  Test that would cover it
=====================================  ===============================================  ===============================================
Units, budget allocator: operating     The allocator unit tests assert 200 cycles       A top-level test that selects each policy in
points within 200 cycles               under every policy. At the top every period is   turn with the loop running, steps the cap every
                                       timed only by the settling tests and             few periods and requires every ``target.valid``
                                       ``top_hybrid_*``, and every settling test is a   within 200 cycles of its ``budget.valid``.
                                       known failure except those of equal share,
                                       demand-weighted and the hybrid guard case on
                                       the large build. Priority, Power and Gradient
                                       are timed in no passing top-level test, and
                                       the small build only under the hybrid policy.
Units, budget allocator and capping    ``top_control_policies`` compares every          Run the model comparison (``--compare``) of
loop: policies chosen at run time      allocation and capping result of the priority,   these logs as its own testlist line, and judge
                                       power, gradient, demand and hybrid logs with     the pricing bound of ``hybrid_settle`` in
                                       the control-path model, but it is a known        another.
                                       failure because of one hybrid pricing bound.
                                       A wrong allocation under any of these policies
                                       would count as the expected failure. The
                                       controller comparison inside the failing
                                       settling tests is masked the same way.
Corner cases: all 64 cores waking at   ``wake_all`` checks the grant order, wake        A test of the wake with the loop off alone, with
once                                   timing and ``RAMP_TOKENS`` in the same test as   the settling left in ``wake_all``.
                                       the settling that follows, and
                                       ``top_wake_all_large`` is a known failure on
                                       its settling.
Units, telemetry: throttle-reason      The PKG, RAIL, THERM, DROOP and RAMP counters    In ``therm_limit``, ``rail_limit`` and
counters                               are checked only in the telemetry unit           ``droop_escalate``, a snapshot at the end and
                                       testbench, which drives ``target.reason``,       each core's counter compared with the cycles in
                                       ``droop.active`` and ``ramp.hold`` itself. No    which the testbench sees the reason on the
                                       top-level test reads them, so their sources in   units' interfaces.
                                       the allocator, the droop response and the ramp
                                       limiter are not checked. HOT is read by
                                       ``top_hot_critical_*``.
Units, telemetry: energy counters in   ``energy`` runs in the small build only, and     A large-build energy test that reads the 64
the large build                        the large build's counters are checked in the    core powers over two windows, half in each.
                                       unit testbench alone.
Corner cases: a thermal trip           ``thermal_trip`` runs in the small build only.   ``top_thermal_trip_large`` in the testlist.
mid-transition, large build
Units, register block: error and       No top-level test reads ``RAIL_FLOORED``,        A rail current limit below the sum of its
interrupt reporting                    ``THERM_FLOORED`` or their ``IRQ_STATUS`` bits,  cores' floors and a thermal limit below a
                                       so they are checked only in the unit             core's floor, with the flags, ``irq`` and the
                                       testbenches.                                     clears read back.
Proofs at small-build sizes            ``tel_energy`` is bounded at depth 18 with a     The energy proof by k-induction at the small
                                       1-bit scale and 24-bit counters. The             build's widths, and the small-build sequencer
                                       small-build tasks of ``seq_handshake`` and       tasks with every timeout, table code and slew
                                       ``seq_safety`` hold for timeouts of at most 3    free.
                                       cycles, a table top of code 2 and fast slews.
=====================================  ===============================================  ===============================================

The settling target, which most policies miss in one build or both (see
``dv/known_issues.txt``), is a missed target and not a missing test.

What this chapter does not claim
--------------------------------

- Any pass or fail result, figure or run time. The README, section
  "Measured results", gives them for the run and commit that it names, and
  ``dv/known_issues.txt`` gives the reason for every test that is expected
  to fail.
- That a test named by no mutant row would fail on a faulty design. No row
  names ``alloc_race_*``, ``idle_bad_state``, ``seq_ack_clear_high_*``,
  ``seq_replace_queued_*``, ``seq_freq_down_race_*``,
  ``regblock_table_banks_*``, ``top_hot_critical_*`` or
  ``top_droop_warm_cap_*`` among its catching tests. The *Design review*
  chapter gives, for some of these tests, their result on the RTL before
  the fix they check.
- Any result in the team's simulator of a test that ``dv/sim_checks.txt``
  does not list. The estimator, thermal, rail, ramp, droop, idle, register
  block, demand scan and share step testbenches, the later sequencer cases,
  ``alloc_race_*``, ``cap_windup_priced_*``, ``cap_pred_price`` and most
  top-level tests run in CI in Verilator only.
- Toggle, expression and FSM coverage, and the coverage of each instance of
  a module, since a point counts as hit when any instance hits it.
- Any proof beyond the sizes, depths and configurations given in *Formal
  proofs* and *Mutants*.
- Gate-level simulation beyond ``make gate-test`` and ``make gate-xcheck``,
  which run outside CI.
