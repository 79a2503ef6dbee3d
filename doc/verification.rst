Verification
============

Every unit has its own testbench under ``dv/unit/``, and the top-level
testbench in ``dv/top/`` drives ``msk_pmu`` through its ports. The tests are
listed in a ``testlist`` in each folder, and ``dv/run_tests.py`` runs them.
Verilator is the default simulator and also measures coverage. The team's
own simulator runs the same tests through a command in ``tools/tools.mk``,
and ``tools/README.rst`` names it.

Each figure on this page is given with the command that measured it, and
where a commit is named, with that commit. The page does not claim that a
figure still holds for the present tree unless it says so.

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
``dv/known_issues.txt`` that fails is counted as an expected failure.

You select tests with ``TEST_ARGS``. The Makefile hands ``TEST_ARGS`` to the
shell without quotes, so give one ``-k`` for each pattern instead of an
alternation in parentheses, and write ``$`` as ``$$``. The top-level tests
read the tables and plant files that ``characterize`` and ``top_prepare``
write, and the offline checks ``top_estimates`` and ``top_control`` read the
logs of the tests named on their testlist line, so keep all four in a
selection of top-level tests. The unit tests and the small build's top-level
tests were selected as follows:

.. code-block:: none

   make test SIM=<name> TEST_ARGS='-k ^alloc -k ^cap -k ^est -k ^regmap \
       -k ^regblock -k ^seq -k ^therm -k _small$$ -k ^characterize \
       -k ^top_prepare -k ^top_estimates -k ^top_control \
       --build-dir build/sim -j 2'

Leave out ``SIM`` to run the same selection in Verilator, and replace
``test`` by ``coverage`` to measure coverage. The offline check
``top_capped_pricing_equal`` reads the logs of ``top_capped_price_*``, and
``top_capped_pricing_priority`` those of ``top_capped_price_priority_*``, so
select them together as well.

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

The list holds ``characterize`` and ``top_prepare``, which write the inputs
of the top-level tests, the top-level tests ``smoke``, ``random``,
``budget_sum`` and ``reset_midseq`` in both builds, ``vreg_noack``,
``clk_late_ack``, ``cap_in_slew``, ``floor`` and ``hybrid`` in the small
build, and the unit tests of the sequencer, the budget allocator, the capping
loop and telemetry in both builds. The offline checks of the top-level logs
are not in the list. To add a test, add its name to the list together with
every script that writes its inputs.

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` installs Verilator, ``ccache`` and the other missing Debian
packages, stops if slang, ``verilator_coverage``, SymbiYosys, Yosys or the
solvers are missing, and installs SciPy into ``build/venv``. It then runs
``make lint coverage sim-checks mutants`` one target after the other and,
beside them, ``make elab formal``. The proofs run beside the simulations
because neither keeps every core busy to its end: the longest proof runs
alone for minutes, and so do the last long tests of the coverage run.
``make coverage`` runs every test once, so CI does not run ``make test`` as
well.

Every target runs even when an earlier one fails. The output of the
simulation targets is shown as they run, and that of ``elab`` and
``formal`` after them. Each target's log is kept in ``build/ci/``. The run
ends with a table of every target, its result, wall-clock time and
processor time, then the test counts of ``make coverage`` and ``make
sim-checks`` as the runner printed them, and fails if any target failed.

Run time
~~~~~~~~

The figures below come from ``taskset -c 6,7 bash .ci/run`` on a clean clone
of commit 2815523 with an empty ``HOME``, started while other engineers' jobs
kept the load average of the 8 cores between 14 and 47. The run was stopped
after 94 minutes, when ``make sim-checks`` had ended and ``make mutants``
had begun, with 5 of the 8 proof files done. Its wall-clock
times are several times the processor times and say more about the load
than about the run, so the processor time is the figure to use. Every
figure is an upper bound for an idle machine.

==========================  ====================  ===============================
Part                        Processor time        Wall clock in this run
==========================  ====================  ===============================
``make lint``               102 s                 613 s
``make elab``               2 s                   36 s
``make coverage``           5,673 s               4,483 s
of which 27 compiles        2,648 s               ``tb_large.f`` 771 s and
                                                  ``tb_small.f`` 372 s of
                                                  processor time
of which 254 tests          3,015 s
``make sim-checks``         479 s                 453 s
``make formal``, 5 files    1,025 s               ``seq_cover`` 524 s,
                                                  ``cap_floor`` 307 s,
                                                  ``alloc_budget`` 130 s,
                                                  ``cap_recover`` 61 s and
                                                  ``cap_history`` 3 s of
                                                  processor time
==========================  ====================  ===============================

The rest was not measured in this run. The other three proof files took
about 1,800 s in earlier runs (``tel_energy`` 667 s, ``seq_safety`` 744 s
over its three tasks and ``seq_handshake`` 409 s).
``make mutants`` took 251 s of wall clock on 8 cores in the last CI run, so
at most about 2,000 s of processor time. Together these give an estimate of
about 11,100 s of processor time, or about 93 minutes on 2 cores if both
stay busy, which is above the aim of 90 minutes and inside the limit of 120.
On 8 cores the same work is at least 23 minutes. Neither figure was
measured.

In this run ``make coverage`` failed on ``tel_wrap_large`` and
``tel_wrap_small`` alone. They run for 4 and 30 million cycles, and each had
used about 330 s of processor time when the runner's wall-clock limit of
600 s stopped it. Every other test passed or failed as a known issue, and
both builds met the line and branch minimums. The runner's limit is now
1,800 s, because each test ends on its own watchdog or cycle limit and the
wall-clock limit only has to catch a hang on a loaded machine, and the
untimed tests with the largest cycle limits now start first.

Gate-level checks
~~~~~~~~~~~~~~~~~

Three targets outside CI check the synthesized netlist of the small build.
``make gate-netlist`` synthesizes it, ``make gate-test`` runs
``top_smoke_small`` with the netlist bound beside the RTL and compares every
output on every cycle out of reset, and ``make gate-xcheck`` resets the
netlist from unknown values and checks that every control output is known
afterwards. ``syn/layout/README.rst`` describes them with the layout flow and
gives their results.

Compile options and order
-------------------------

A testlist line of the form ``verilator <file list> <options>`` adds Verilator
options to every compile of that file list. The options apply only when
Verilator runs the tests, and a second line for the same file list fails the
run. Two file lists use it:

==============================  ================================================
File list                       Options
==============================  ================================================
``dv/unit/seq/msk_seq_tb.f``    ``--unroll-count 4 --output-split-cfuncs 200``
``dv/unit/alloc/alloc_tb.f``    ``--unroll-count 4``
==============================  ================================================

Verilator unrolls loops of up to 64 passes and copies every task into each of
its calls, so the 64-core loops of the sequencer testbench's tasks made one
function of about 415,000 lines in the large build. With loops of more than
four passes kept, the longest function is the register update of the 64
clock channels and device models, which ``--output-split-cfuncs`` splits.

Note that Verilator keeps only the last nonblocking write to an element of a
packed array made in a loop that it does not unroll, inside an initial block
or a task that it calls. Assign the whole vector instead, as ``set_targets``
in the sequencer testbench and ``pulse_grant`` in the allocator testbench do.

The runner starts the compiles that took longest in the last run in the same
build folder first, and keeps their times in ``compile_seconds.json`` there.
A compile without a recorded time could be long, so it starts ahead of the
timed ones, in the order of the size of its sources, the large build first.
Tests are ordered the same way by ``test_seconds.json``: among the tests
that are ready, the one that took longest in the last run starts first. A
test without a recorded time starts ahead of the timed ones, those with the
largest ``+watchdog`` or ``+max_cycles`` first and the others in testlist
order. A test starts as soon as its own model is built, without waiting for
the other models of its testlist.

By default the runner runs as many tests at once as the processes it may
use, which ``taskset`` limits. While models are still being compiled, every
test takes one of the compile slots described below, so that tests and C++
compiles share the ``-j`` slots. Each running compile keeps one job of its
own beyond them.

Each compile has two steps. Verilator writes the model's C++ into the
model's folder, one file for about every 20,000 statements, and ``make``
then compiles those files. Every ``make`` of a run takes its jobs from one
pool of ``-j`` slots, so a top-level testbench, whose C++ is 44 MB (small
build) or 85 MB (large build) in 72 or 102 files, is compiled on every slot
that the short unit compiles leave free. Before, Verilator was given
``-j 2`` per compile, which also joined the C++ into two files, and the
two halves of the top-level testbench were compiled one per core.

=====================  ===============  ==================================
Make variable          Value            Code
=====================  ===============  ==================================
``OPT_FAST``           ``-O1``          the model's evaluation
``OPT_SLOW``           ``-O0``          initialization and other run-once
``OPT_GLOBAL``         ``-O1``          Verilator's runtime library
=====================  ===============  ==================================

Verilator's makefile defaults to ``-Os`` for the model, at which gcc spends
most of a top-level compile in a few functions of several megabytes. You can
compile at another level with ``--cxx-opt`` (for example
``--cxx-opt=-O0``). The runner keeps the make variables of the last compile
in the model's folder and rebuilds every object when they change, because
make itself would keep the old objects. When
``ccache`` is installed the runner compiles through it, and ``.ci/run``
keeps its cache in ``build/ccache``. Within one run this saves the runtime
library, which every model compiles with the same flags, and most of a
mutant's compile. In a run of M034 alone, limited to 2 cores and started
with an empty cache, the unmutated ``tb_small.f`` model took 376 s of
processor time at ``-O1`` and the mutated one 36 s, because most of its C++
files were found in the cache. At ``-O0`` the same two compiles took 180 s
and 114 s, and the three droop tests took 51 s instead of 9 s, so the mutant
run keeps ``-O1``.

The top-level testbench of the small build was compiled by hand from one
Verilator output with each setting, two jobs each. The ``-O0`` and ``-Os``
compiles were started together and the ``-O1`` compile four minutes later,
all beside other engineers' jobs on the 8-core machine. The
load average is given with each figure, because it changed the wall-clock
times far more than the settings did, and the processor time is the figure to
compare. ``top_random_small`` was then run with each binary.

=====================================  ================  ===========================  ======================
Step                                   ``-O0``           ``-O1``                      ``-Os``
=====================================  ================  ===========================  ======================
C++ compile, processor time            128 s             496 s                        stopped after 37 min
                                                                                      with 24 of 75 files
C++ compile, wall clock with ``-j2``   201 s, load 6-24  3,660 s, load 25-69
``top_random_small``, processor time   45.4 s, 35.3 s    6.2 s, beside the second
                                                         ``-O0`` run
=====================================  ================  ===========================  ======================

Verilator itself took 22 s (small build) and 49 s (large build) with the
machine nearly idle. The large build's C++ compile and the other tests were
not timed with each setting. At ``-O0`` the model runs six to seven
times slower, which costs more in the top-level tests than the compile
saves, so the runner uses ``-O1``. These runs do not settle ``-O1`` against
``-Os``. Per file, ``-O1`` took 63 s of processor time for a 2.6 MB file and
``-Os`` 44 s and 52 s for files of 1.0 MB and 2.1 MB, and the binary and run
time at ``-Os`` were not measured.

The sequencer and allocator suites were timed on commit 7ab537a and on
commit f681c29 with
``python3 dv/run_tests.py -k '^seq_|^alloc_' -j 2 --build-dir <folder>``.
Other jobs shared the 8-core machine, so the one-minute load average is given
with each run. All 29 tests passed in every run, and each test log matched
the one of commit 7ab537a.

========================================  ==================  ================
Figure                                    Commit 7ab537a      Commit f681c29
========================================  ==================  ================
Compile of the large sequencer testbench  1,186 s             17.3 s, 22.5 s
All 29 tests, wall clock                  20 min 15 s         31 s, 39 s
Load average during the run               0.7 rising to 30.4  5.5 to 7.0
========================================  ==================  ================

The same compile run by hand, with the runner's Verilator command and
``-j 2``, took 1,168 s of processor time before the change and 41 s after
it. This page gives no time for ``make test`` or ``.ci/run`` after the
change.

Results in Verilator
--------------------

The selection above, run by ``make coverage``, gave 102 passed, 0 failed and
1 expected failure (``top_settle_small``).

Results in the team's simulator
-------------------------------

In the runs below the team's simulator started every register at X, where
Verilator starts it at a random value. The command in ``tools/tools.mk`` now
starts the design under test from a random two-state state instead, and the
page does not claim that the results below hold with it. The simulator ran
the selection above as follows.

==========================  =====  ======  ======  =================
Testlist                    Tests  Passed  Failed  Expected failure
==========================  =====  ======  ======  =================
``dv/unit/alloc``           5      5       0       0
``dv/unit/cap``             14     14      0       0
``dv/unit/est``             19     15      4       0
``dv/unit/est_smoke``       2      2       0       0
``dv/unit/regs``            4      4       0       0
``dv/unit/seq``             24     24      0       0
``dv/unit/therm``           18     18      0       0
``dv/top``, small build     17     14      2       1
Total                       103    96      6       1
==========================  =====  ======  ======  =================

In the large build, ``top_smoke_large`` and ``top_random_large`` passed. The
offline checks of the ``top_random_large`` log, run by hand as
``MSK_BUILD_DIR=<build folder> python3 dv/top/check_estimates.py random`` and
the same for ``check_control.py``, passed as well. They compared 840
estimates (784 bit-exact, worst 0.18 W from the float64 model) and 48
allocations with the control-path model.

The six failures and the expected one have two causes.

==========  ======================================  ==========================================================
Cause       Tests                                   First error
==========  ======================================  ==========================================================
Checker     ``est_reset_large``,                    ``a_bank_stable`` in ``msk_power_estimator_chk``: result
            ``est_reset_small``,                    bank changed without ``window_done``
            ``est_random_s1_large``,
            ``est_random_s2_small``
Testbench   ``top_floor_small``,                    recovery: package power 13.96 W is still far below the
            ``top_floor_kp0_small``                 18.48 W cap
Testbench   ``top_settle_small``                    an expected failure, but with an overshoot of 23.91 %
                                                    where Verilator shows at most 4.15 %
==========  ======================================  ==========================================================

The estimator checker disables ``a_bank_stable`` with ``!out_of_reset``, a
register loaded from ``rst_n`` at the same edge. The condition of
``disable iff`` is evaluated with current values, so after a reset of one
cycle the property is already enabled on the next edge, and ``$stable``
compares the cleared bank with the bank before the reset. Verilator takes
the sampled value and skips that edge. Moving ``out_of_reset`` from the
``disable iff`` into the antecedent makes all four tests pass.

The top-level testbench sets the core loads and the plant's event energies
at time 0, while the initial blocks of ``msk_tb_cores`` and ``msk_tb_plant``
set the same variables to their defaults. The team's simulator ran the
models' initial blocks last, so every core kept the default load of 128 and
the plant counted no event energy. The uncapped package power of the floor
test is then 23.10 W instead of 37.96 W. The top-level tests that pass in the
team's simulator ran with this lighter stimulus too. Declaring the defaults
with the variables, whose initializers run before any initial block, or
letting the test wait one time step (``#0``) before it configures the models,
removes the race. In a copy of the testbench of commit 9d381ce with that
wait, ``top_floor_small``, ``top_floor_kp0_small`` and ``top_random_large``
passed, the floor test
reported the same 30.18 W as Verilator, and ``top_settle_small`` failed on
the same steps as in Verilator.

Both causes are now removed: the assertion takes ``out_of_reset`` in its
antecedent, and the top-level test waits one time step before it configures
the models. On the tree with both changes the team's simulator passed every
estimator test (``make test SIM=<name> TEST_ARGS='-k ^est'``, 21 passed, 0 failed), and
``top_floor_small``, ``top_floor_kp0_small`` and ``top_random_small``, with
``top_settle_small`` an expected failure as in Verilator. In Verilator the
estimator tests and ``top_smoke_small``, ``top_floor_small`` and
``top_random_small`` passed again with both changes. This page gives no
result of the whole selection in the team's simulator after the changes.

Every top-level test that the large build then had ran in the team's
simulator on that tree, with ``characterize``, ``top_prepare`` and the two
offline checks. All nine passed and ``top_settle_large`` failed as the expected
failure, with the same settling times as in Verilator. ``top_estimates``
passed. ``top_control`` found no fault in any log, but failed because the
logs of ``vreg_noack`` and ``clk_late_ack``, which run at the small build
only, were not in that selection. The small build's top-level tests, run
again the same way (``-k ^top_.*_small$$`` with the four helper tests), gave
16 passed, 0 failed and ``top_settle_small`` as the expected failure, and
``top_control`` passed on their logs.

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
``dv/model/msk_rail_model.py``, with the timing of ``doc/rail_model.rst``, and
logs each valid pulse. ``check_rail.py`` then compares the logged pulses with
the bit-exact model again and compares each voltage with a SciPy simulation
of the continuous circuit (``solve_ivp``, DOP853 at a relative tolerance of
1e-12). In that simulation the load is constant over each step and the set
point runs linearly between the samples of two steps. The coefficients are
the exact discretization of each rail's R, L and C, computed from one matrix
exponential and rounded to Q11.20. Every rail has its own circuit, with a
characteristic impedance of 1 to 3 mOhm.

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
itself. Its float64 step matches the SciPy simulation within 2e-12 mV, and
its integer update is checked on hand-worked sums, floors and clamps.

The ramp limiter testbench (``dv/unit/ramp``) drives the three requester
classes of every core with random requests, random levels and full flags.
Each request is held until its grant, dropped in the next cycle, and raised
again at the earliest one cycle later. The testbench asserts the handshake,
one grant per rail per cycle, no grant during reset and, in the bursts, the
latency bound B of ``doc/ramp.rst``. It writes a trace of every cycle.
``check_ramp.py`` replays the trace through ``ramp_model.py``, a model
written from ``doc/ramp.rst``, and compares every grant and every status
output in every cycle. On the logged outputs alone it also checks that each
grant had enough tokens or a full bucket at its decision, that the slots in
use never exceed the limit, and that grants of one rail are at least three
cycles apart.

==========  =============================================================================
Case        Stimulus
==========  =============================================================================
``reset``   the registers at their reset values, request rates of 0.5 % to 30 % per
            requester and cycle, then one burst
``random``  14 phases of random register sets (slot-limited, bucket-limited, steps larger
            than the bucket), single fields and table entries changed in flight, and a
            reset in mid-run with requests held through it
``burst``   21 bursts in which every requester of every rail requests in the same cycle,
            with the reset values, random sets and sets limited by slots or by the bucket
==========  =============================================================================

The figures below come from ``make test`` with the selection above, run on
commit f89ad79, where all 27 tests passed. The limit of 1 mV is the
specification's.

=========================================  ======================  ======================
Figure                                     Large build             Small build
=========================================  ======================  ======================
Worst voltage error from SciPy, step       0.027 mV                0.026 mV
Worst voltage error from SciPy, ramp       0.025 mV                0.025 mV
Worst voltage error from SciPy, resonance  0.055 mV                0.056 mV
Rail valid pulses unequal to the model     0 of 47,424             0 of 11,928
Ramp grants unequal to the model           0 of 55,573             0 of 14,306
Last grant of a burst, reset values        74 cycles, bound 74     74 cycles, bound 74
=========================================  ======================  ======================

Most of the voltage error is the floor of the 25 uV output code. The
bit-exact model alone is as far from SciPy as the design, and the float64
model with unrounded coefficients is within 2e-9 mV.

The ramp model also matched the status outputs in every cycle outside reset.

The same 27 tests also passed in the team's simulator (``make test
SIM=<name>`` with the same selection), with the same voltage errors. Its
random sequences differ, so the ramp requesters there made other requests.
This page gives no coverage figure for the rail model or the ramp limiter.

Telemetry
---------

The telemetry testbench (``dv/unit/tel``) drives ``msk_telemetry`` on its own
in both builds, with the unit's checker bound. Its reference model is part of
the testbench and follows ``doc/telemetry.rst``. You run it with:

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
highest scale, not by starting near the wrap point. The model's checks were
tested by planting six faults in a copy of the model: the commit one cycle
early, ``critical`` left out of HOT, a read latency of 3, the fraction
dropped, cores mapped to the wrong rail and ``IDLE_TRANSITION`` left out of
CGATED. The small build's ``random`` or ``phase`` case reported each of them.

The results below were measured with the command above on commit 9a76d9c.

============================  ================  ============================
Figure                        Large build       Small build
============================  ================  ============================
Tests passed                  6 of 6            6 of 6
Words read                    20,617            18,150
Words unequal to the model    0                 0
Snapshots                     246               299
Windows committed             263,331           2,098,168
Wraps                         package once      package twice, rail 0 once
============================  ================  ============================

The following was not run. No core energy counter, no rail counter of the
large build and no cycle counter was run to its wrap point (2^24 windows for
a core, 2^48 cycles), so the ``HI`` words of the cycle counters were read
only as 0. No snapshot falls within the 4 cycles from a read's start to its
answer, because the register block cannot issue both at once and the
chapter does not say in which read stage the snapshot is taken. An answer
due in a cycle in which ``rst_n`` is low is accepted with or without
``valid``. The fraction of a counter cannot be read and is seen only through
its carries into the integer part. ``make sim-checks`` runs the telemetry
tests in the team's simulator, but this page gives no result of that run and
no coverage figure for the telemetry testbench.

Coverage
--------

``make coverage`` builds every testbench with ``--coverage-line`` and
``--coverage-user`` and runs every test, with the same assertions and checks
as ``make test``. CI runs the tests this way only (see *Continuous
integration*). Each simulation writes
``build/test/coverage/<build>/<test>.dat``, and ``dv/coverage/report.py``
judges the data of each build on its own.

A build's coverage is that of every simulation compiled with the build's
parameters: the top-level tests of ``tb_large.f`` or ``tb_small.f`` and the
unit tests whose testbench top ends in ``_large`` or ``_small``. The unit
tests count for the units they instantiate. Within a build, a point is taken
as one source point (file, line, column and kind), hit if any instance of its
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

- the bound checkers in ``rtl/checkers/``, which are verification code,
- functions whose ``if`` arms or ``case`` items are ``return`` statements,
  which Verilator 5.052 never counts (the read multiplexers ``image()`` of
  ``msk_regs_config.sv`` and ``msk_regs_units.sv``, and the saturating
  functions of ``msk_cap_pi.sv``, ``msk_rail_update.sv`` and
  ``msk_rail_extrapolate.sv``),
- functions that only set parameters, which run during elaboration and keep
  their points at zero (the depth functions of the carry-save trees, the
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
To add a point, add one labelled ``cover property`` line to the module of its
unit. The report finds it by its label.

Every top-level test of the small build, 38 simulations with
``characterize`` and ``top_prepare``, was run under coverage with
``python3 dv/run_tests.py --coverage --cxx-opt=-O0 -k ... -j 3`` in two
selections, and the report was run on their data together. All passed, the
six settling tests as expected failures. Over these tests alone, without the
unit tests, the small build reached 98.1 % of its line points (991 of 1,010)
and 98.6 % of its branch points (947 of 960), with ``rtl/seq`` lowest at
88.7 % of its line points. The plan then had 53 cover points, and 45 of them
were hit. The eight missed ones are listed in ``dv/known_issues.txt``: droop
escalation to level 0, a rail and a thermal scope flagged floored, clock
handshake faults during initialization and while frequencies are lowered,
regulator faults during initialization and while the voltage is raised, and
a swap in the commit cycle. That run left out the large build and the unit
tests. The six sequencer, droop and swap points among them are now reached by
``top_seq_init_faults``, ``top_seq_fault_moves``, ``top_droop_to_zero`` and
the commit steps of ``top_coef_swap``, each of which also checks the outcome
that its chapter gives. A coverage run of the small build's four tests hit
all six, so they are no longer listed. The top-level tests added since then and ``c_ramp_age_holds``, the
54th point, were not in it, and this page does not claim that
``c_ramp_age_holds`` is hit. It has no line in ``dv/known_issues.txt``, so a
coverage run in which no test hits it fails.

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

The figures below were measured on commit 87a37a6 in a clean clone with
``python3 dv/run_tests.py --coverage -j 3``, before the report above
existed. They count a point once for each testbench and build that
instantiates its module, over both builds together, so a block that only the
unit test reaches counts as missed in the top-level instance.
That runs all 216 tests of the 13 testlists, which are 194 simulations in
both builds, the large build's top-level tests included, and 22 Python steps.
198 tests passed, 16 failed and 2 failed as expected. The failures are
``top_latency_large``, ``top_mixed_rail_small``, the ten settling tests under
the policies other than equal share, ``top_droop_escalate_small``,
``top_ramp_stagger_small`` and the offline checks ``top_estimates`` and
``top_control``. Run again without coverage on the same commit,
``top_latency_large``, ``top_mixed_rail_small``, ``top_droop_escalate_small``,
``top_ramp_stagger_small`` and ``top_estimates`` failed with the same errors.
The settling tests and ``top_control`` were not run again. Every simulation
wrote its data except ``top_droop_escalate_small`` and
``top_ramp_stagger_small``, which stopped at their error limit. With the
testbenches, the run printed 91.8 % of line points (8775 of 9554) and 87.4 %
of branch points (9837 of 11260).

=================  ========================  ========================
Folder             Line points               Branch points
=================  ========================  ========================
``rtl/regs``       76.0 % (563 of 741)       96.8 % (300 of 310)
``rtl/est``        100.0 % (439 of 439)      100.0 % (484 of 484)
``rtl/therm``      96.6 % (85 of 88)         97.5 % (78 of 80)
``rtl/cap``        100.0 % (280 of 280)      95.3 % (204 of 214)
``rtl/alloc``      95.5 % (3629 of 3801)     99.7 % (4406 of 4418)
``rtl/seq``        88.9 % (193 of 217)       97.8 % (405 of 414)
``rtl/rail``       72.9 % (151 of 207)       94.3 % (164 of 174)
``rtl/droop``      100.0 % (21 of 21)        100.0 % (22 of 22)
``rtl/ramp``       87.7 % (171 of 195)       97.9 % (137 of 140)
``rtl/idle``       100.0 % (45 of 45)        95.7 % (67 of 70)
``rtl/telemetry``  82.8 % (245 of 296)       95.7 % (270 of 282)
``rtl/top``        no points                 no points
``rtl/common``     100.0 % (3 of 3)          100.0 % (6 of 6)
All of the above   92.0 % (5825 of 6333)     98.9 % (6543 of 6614)
``rtl/checkers``   98.8 % (251 of 254)       93.5 % (359 of 384)
=================  ========================  ========================

The RTL as a whole meets the specification's 90 % of lines and branches.
``rtl/regs``, ``rtl/seq``, ``rtl/rail``, ``rtl/ramp`` and ``rtl/telemetry``
are below 90 % of their line points, mostly because of points that Verilator
cannot count, as described next. ``rtl/top`` holds only instances and
continuous assignments, which carry no points.

Verilator 5.052 keeps two kinds of points that can never show a hit. An
``if`` arm or ``case`` item whose statement is a ``return`` from a function
is never counted. A small module in which such a function returned every
value showed zero counts on those points, and nonzero counts once the returns
were replaced by assignments. This affects the register read multiplexers
``image()`` of ``msk_regs_config.sv`` and ``msk_regs_units.sv``, although the
register block tests read every register, and the saturating functions of
``msk_cap_pi.sv``, ``msk_rail_update.sv`` and ``msk_rail_extrapolate.sv``.
A function that is called only to set a parameter runs during elaboration,
but the body keeps its line points, which stay at zero. A small module showed
the same. This affects the depth functions of the carry-save trees (at the
time of the measurement four modules, now the shared ``msk_csa_tree.sv``), the
reciprocal table of ``msk_alloc_water.sv`` and the product offset of
``msk_rail_update.sv``. These are 446 line points and 24 branch points in all.
The run excludes none of them. The folders that change
when they are left out are:

=================  ========================  ========================
Folder             Line points               Branch points
=================  ========================  ========================
``rtl/regs``       98.3 % (563 of 573)       99.3 % (300 of 302)
``rtl/cap``        100.0 % (280 of 280)      99.0 % (204 of 206)
``rtl/alloc``      99.4 % (3629 of 3651)     99.7 % (4406 of 4418)
``rtl/rail``       100.0 % (151 of 151)      98.8 % (164 of 166)
``rtl/ramp``       100.0 % (171 of 171)      97.9 % (137 of 140)
``rtl/telemetry``  98.8 % (245 of 248)       95.7 % (270 of 282)
All RTL folders    98.9 % (5825 of 5887)     99.3 % (6543 of 6590)
=================  ========================  ========================

Without these points, only ``rtl/seq`` stays below 90 % of its line points,
mostly because of the rail faults and illegal states of ``msk_seq_rail.sv``.

The ten RTL files with the lowest coverage of line and branch points
together, outside ``rtl/checkers`` and without the points above, are listed
below. "Never" marks code that no test reaches in any instance, "missed at
the top" code that only the unit tests reach, and "missed in the unit tests"
code that only the top-level tests reach.

===================================  ===========  =============  ==============================================================
File                                 Line points  Branch points  Uncovered code
===================================  ===========  =============  ==============================================================
``idle/msk_idle_states.sv``          100.0 %      50.0 %         An ``IDLE_TIMEOUT`` of 0 (line 39), never. The idle states
                                                                 have no unit testbench.
``seq/msk_seq_rail.sv``              80.8 %       100.0 %        Rail fault while the frequencies are lowered (line 261) or
                                                                 raised (line 281), never. Rail fault while the voltage is
                                                                 raised (line 270), missed at the top, and while it is lowered
                                                                 (line 292), missed in the unit tests. Illegal phase and mode
                                                                 (lines 301 and 305), never.
``seq/msk_seq_vreg_channel.sv``      92.0 %       95.0 %         Slew step of zero (line 84), never. Acknowledge held past the
                                                                 timeout after the request falls (line 92), never. Illegal
                                                                 handshake and wait states (lines 148 and 201), never.
``regs/msk_regs_apb.sv``             85.7 %       100.0 %        Illegal bus state (line 134), never.
``telemetry/msk_tel_read.sv``        97.4 %       89.8 %         Package word select (line 118) and the answer of a package or
                                                                 rail word (line 195), missed at the top of the large build,
                                                                 which has no energy test. Answer of zero for a word that is
                                                                 not a counter (line 197), missed at the top. Misc item past
                                                                 the table (line 165), never. Block past the last group (line
                                                                 179), never, and out of reach in both builds.
``ramp/msk_ramp_wait.sv``            100.0 %      90.0 %         Wait counter saturated at 65535 cycles (line 35), never.
``alloc/msk_alloc_scan.sv``          93.0 %       100.0 %        Hold, cut or raise price below the floor price (lines 135 to
                                                                 146), missed in the allocator unit tests and reached in the
                                                                 scan unit tests and at the top.
``seq/msk_seq_clk_channel.sv``       91.7 %       98.5 %         Acknowledge held past the timeout after the request falls
                                                                 (line 57), missed at the top. Illegal handshake state (line
                                                                 110), never.
``regs/msk_regs_obs.sv``             100.0 %      91.7 %         Rail index past the last rail (line 132), reached in the small
                                                                 build and out of reach in the large build, whose 8 rails fill
                                                                 the index field.
``alloc/msk_alloc_inputs.sv``        95.9 %       98.1 %         Activity above its maximum (line 130), never. Table voltage
                                                                 above the leakage grid (line 157), never. ``POL_COUNT`` above
                                                                 the core count (line 197), reached only in the small build's
                                                                 allocator unit tests.
===================================  ===========  =============  ==============================================================

Formal proofs
-------------

``make formal`` runs every ``.sby`` file in ``dv/formal/`` with SymbiYosys,
from that folder, ``FORMAL_JOBS`` files at once (the number of cores unless
you set it). It fails if a task fails or ends without a verdict, and a file
stopped at ``FORMAL_TIMEOUT`` (3,600 s) has none. The log of each file is
``build/formal/<file>.log``, and the run prints each file's verdict, its wall
clock time and the processor time that SymbiYosys reports.
Every file runs even when another has failed, and ``make formal`` fails at
the end if any file's verdict is not ``passed``. The verdict line is also
kept in ``build/formal/<file>.verdict``, and the lines of the log that give
each task's result follow it. ``make formal`` fails at once if
``dv/formal/`` holds no ``.sby`` file.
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
``cap_floor``      ``msk_cap_pi_chk``              ``integ_full_step_up``, ``integ_rises_up``
``cap_history``    ``msk_capping_loop_chk``        ``history_written_before_use``,
                                                   ``busy_after_start``
``cap_recover``    ``msk_cap_pi_chk``              ``integ_never_falls_up``,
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

For ``cap_floor`` the checker states the part that holds in each step: an
upward step that is not blocked lands its whole integral step, or the max.
The bound of ``K`` steps depends on the harness's constants and is left to
the proof.
``rail_voltage_safe`` compares each rail with a worst-case regulator model,
in which a lower code lands as soon as it is requested and a higher one
slews at ``slew_step`` from its acknowledge. The helper assertions that the
harnesses add to close an induction (for example those under
``SEQ_HELPERS``) are not mirrored in the checkers. ``seq_cover`` proves no
property and has no row.

The energy proof ``tel_energy`` stays bounded, at depth 18 with a 1-bit
scale and 24-bit counters. An unbounded proof at the small build's own
widths was tried once, by k-induction at depth 16 with bitwuzla, and gave no
answer in 45 minutes.

The proofs were timed on commit c2fc7d1 beside other engineers' jobs, with a
load average of 30 to 80 on the 8 cores, so the wall-clock times are far
longer than on an idle machine and the processor time that SymbiYosys
reports is the figure to use. ``alloc_budget``, ``cap_floor`` and
``cap_history`` ran under ``make formal`` (before the proofs ran side by
side), and ``seq_safety`` and ``tel_energy`` were started by hand with the
same ``sby`` command at the same time.

====================  ==============================  ===============  ===================
File or task          Result                          Processor time   Wall clock
====================  ==============================  ===============  ===================
``alloc_budget``      proved by k-induction           199 s            2,390 s
``cap_floor``         ``gap`` and ``positive``        9 s, 20 s
                      proved, ``positive_cover``
                      reached                         65 s
``cap_history``       proved by PDR                   3 s              73 s
``seq_safety``        ``one_rail`` and                197 s, 324 s
                      ``small_build`` proved
====================  ==============================  ===============  ===================

``cap_floor``'s ``gap_cover`` (solver at 228 s of processor time),
``seq_safety``'s ``two_rails`` (223 s) and ``tel_energy`` (214 s, at step 14
of 18) had not ended when this page was written, and ``cap_recover``,
``seq_cover`` and ``seq_handshake`` were not run.

The floor recovery proof ``cap_floor`` was run task by task, one task at a
time on one core, on commit ea06f8d. Its proof tasks use smtbmc with
bitwuzla.

==================  =====================  =====================================================  =====
Task                Mode                   Result                                                 Time
==================  =====================  =====================================================  =====
``positive``        k-induction, depth 12  proved, ``K = 2`` for leaving 0                        9 s
``gap``             k-induction, depth 12  proved, ``K = 4`` above ``F = 767``                    5 s
``positive_cover``  cover, depth 24        ``K - 1`` steps at 0, reached in step 21               35 s
``gap_cover``       cover, depth 46        ``K - 1`` steps at or below ``F``, reached in step 41  201 s
==================  =====================  =====================================================  =====

The proof tasks were also run as bounded model checks to depth 50 on a copy
of ``msk_cap_pi.sv`` that drops every step while the scope is blocked upward
or downward. Both failed in step 21, with the integrator held at 0 by the
floored flag or by the ``low`` flag of an output at 0. The other files of
``dv/formal/`` were not run for this page.

Mutants
-------

``make mutants`` runs ``dv/mutants/run.py`` on every row of the units listed
in ``dv/mutants/enabled.txt``, as ``dv/mutants/README.rst`` describes. The
telemetry unit is listed now, because both of its rows are proved
equivalent. M041 is proved at ``msk_tel_read``. M040 loads the lane's select
registers in every cycle instead of only with ``feed``. They are read only
in the cycle after a ``feed``, when both copies hold the same values, so no
test can kill it. It is proved at ``msk_tel_lane`` with the multipliers cut
(``abc pdr``, 25 s, and 93 s again after the lane's products were split into
12 x 8 parts). Without the cut the same proof was undecided after 800 s
with ``abc pdr`` and after 600 s with ``scorr``, and the proof at
``msk_telemetry`` after 1,202 s. With the cut, k-induction was still
undecided after 600 s.

To check that the cut miter can still fail, three faults that do change the
lane's outputs were planted in copies of it: the select registers never
loaded, the select valid held high, and the power of slot 0 loaded for every
core. Each gave a counterexample within 8 s and was reported as
``undecided``.

.. code-block:: none

   python3 dv/mutants/run.py --id M040 --id M041 -j 1

This run, limited to 2 cores with ``taskset``, passed the four catching
tests on the unmutated tree and reported both rows as equivalent (47 s and
45 s, on commit 351de1d). The whole ``make mutants``, run by ``.ci/run`` on a
clean clone of commit 5ba43bb, gave 32 killed, 5 equivalent and 2 waived of
the table's 39 rows.

New rows for telemetry and the allocator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both units were reworked after their first rows were drawn, so four more rows
were drawn for each, which brings the table to 47 rows. The allocator's
pricing passes were being changed at the time of the draw, so its rows were
drawn only from the sources whose lines that change was not expected to
touch, with ``draw.py --file``: the job sequencer, the scan tree, the demand
total reciprocal and the rail sum tree. The draw gave three rows in the job
sequencer and one in the scan tree. The table was committed with the
catching tests before any row was run.

======  ===========================================  ==========================================
Row     Change                                       Result
======  ===========================================  ==========================================
M042    ``msk_tel_read``: the request is decoded     equivalent at ``msk_tel_read``, ``abc
        in every cycle, not only with ``start``      pdr``, 37 s
M043    ``msk_tel_lane``: the products are loaded    equivalent at ``msk_tel_lane`` with the
        in every cycle, not only after a select      multipliers cut, ``abc pdr``, 46 s
M044    ``msk_tel_split_add``: the low half resets   equivalent at ``msk_tel_energy`` at 2
        to all ones                                  cores on 1 rail with narrow counters,
                                                     ``abc pdr``, 116 s
M045    ``msk_tel_energy``: the window's scale       equivalent at 2 cores on 1 rail with
        resets to all ones                           narrow counters, ``abc pdr``, 137 s
M046    ``msk_alloc_sequencer``: the rotation        killed by ``alloc_small``,
        never steps                                  ``alloc_random_small``,
                                                     ``alloc_rotation_small`` and
                                                     ``alloc_reset_small``
M047    ``msk_alloc_sequencer``: no price pass       killed by the same four tests
        issues
M048    ``msk_alloc_scan_tree``: the tree subtracts  killed by ``alloc_small``,
        the right node                               ``alloc_random_small`` and
                                                     ``alloc_scan_small``
M049    ``msk_alloc_sequencer``: the rotation        killed by the same four tests as M046
        count never steps
======  ===========================================  ==========================================

No test can kill the four telemetry rows. In M042 and M043, a register that
is loaded only with a valid strobe is loaded in every cycle instead, and it is
read only in the cycle after the strobe, when both copies hold the same value.
M044 and M045 change a reset value that is never read: the low half of the
split adder is read only after an add has loaded it, and the window's scale
only after a ``window_done`` has loaded it. M044 is proved at
``msk_tel_energy``, which holds every instance of the adder, because the
adder's own output shows the reset value.

M044 and M045 are proved with the counter and scale widths of the energy
proof (``INT_W`` 8, so 24-bit counters, and ``SCALE_WIDTH`` 1) at 2 cores on
1 rail. Like the proof of M014, they do not cover the small build. At the
small build, ``abc pdr`` had no answer within 2,700 s for either row with
the narrow widths, nor within 1,200 s for M045 at full width with the
multipliers cut. These limits are wall-clock times on a machine with a load
average of 20 to 47, where each proof got a small share of a core.

.. code-block:: none

   python3 dv/mutants/run.py --id M042 --id M043 --id M044 --id M045 -j 1
   python3 dv/mutants/run.py --id M046 --id M047 --id M048 --id M049 -j 1
   python3 dv/mutants/equiv.py M042 --record
   python3 dv/mutants/equiv.py M043 --cut-multipliers --record
   python3 dv/mutants/equiv.py M044 --scope M044=msk_tel_energy \
       --build NUM_CORES=2 --build NUM_RAILS=1 \
       --build SCALE_WIDTH=1 --build INT_W=8 --record
   python3 dv/mutants/equiv.py M045 \
       --build NUM_CORES=2 --build NUM_RAILS=1 \
       --build SCALE_WIDTH=1 --build INT_W=8 --record

Both runs were limited to 2 cores with ``taskset`` and passed every catching
test on the unmutated tree first, on commit ab63766. The telemetry rows all
survived their five catching tests, and the allocator rows were all killed.
The table now holds 47 rows: the 39 earlier ones, 4 new rows killed and 4
new rows proved equivalent, with the two earlier waivers (M002 and M015). A
full ``make mutants`` over the 47 rows was not run for this page.

Thermal events, queued targets and table banks
----------------------------------------------

Three tests close the first three gaps of the next section. You run them
with their inputs as follows:

.. code-block:: none

   python3 dv/run_tests.py -k '^characterize$' -k '^top_prepare$' \
       -k '^top_hot_critical_' -k '^seq_replace_queued_' \
       -k '^regmap_expect$' -k '^regblock_table_banks_' -j 2

=============================  ================================================================
Test                           Stimulus and check
=============================  ================================================================
``top_hot_critical_*``         The loop runs uncapped and ``ext_hot_async`` is raised for six
                               periods with a hot level of 3 and a hold of 500 cycles. Every
                               core must be at or below level 3 130 cycles after the rise.
                               ``IRQ_STATUS.EXT_HOT`` and ``irq`` must be set, and the bit must
                               stay clear after a clear while the input is still high. A sample
                               of core 1 above the critical limit must raise ``crit_shutdown``
                               exactly one cycle later and send every core to level 0, where it
                               stays after the sensor cools, and ``IRQ_STATUS.CRITICAL`` is set
                               once. Only a reset ends the shutdown. In the cycles that the test
                               watches, which leave out its register accesses, no new clock
                               request may ask for more than the cap from 8 cycles after it
                               falls until the hold ends, or for the critical cap until six
                               periods after the sensor cools. Every core's ``TEL_THR_HOT`` counter,
                               read from snapshots, must grow by the input's high time plus the
                               hold, and by every cycle from the rise of ``crit_shutdown``.
``seq_replace_queued_*``       Every core is raised from level 2, and in rail 0's slew wait
                               targets of 15 and then of a third level are sent 8 cycles apart.
                               No new request may ask for level 15, for a clock level above the
                               third level, or for a regulator code above the table voltage of
                               the higher of the running plan and the third level. Every core
                               must end at the third level. The test runs once with 9 above a
                               running plan of 6 and once with 4 below a plan of 12.
``regblock_table_banks_*``     3,000 random steps of shadow writes to every table (coefficients,
                               level frequencies, leakage grid and retention fraction), swap
                               requests and window closes, some of them in the completing cycle
                               of a write. After every step each active word on ``cfg`` must
                               equal the active bank of the testbench's register model, and
                               ``TABLE_CTRL`` is read every 500 steps.
=============================  ================================================================

The figures below come from that command with ``--build-dir`` set and
``taskset -c 0-5``, on commit 9e8a598, where all six tests passed. The HOT
counts are the rise of each core's counter between two snapshots, and every
core of the build rose by the same count.

=============================================  =======================  =======================
Figure                                         Large build              Small build
=============================================  =======================  =======================
``crit_shutdown`` after the critical sample    1 cycle                  1 cycle
Cores above level 3 before, during and after   64, 0, 64                16, 0, 8
the external hot
HOT counts, external hot (2,840 and 2,841      3,340                    3,341
cycles high, hold 500)
HOT counts, critical shutdown to the first     139 and 3,738            140 and 2,971
snapshot and between two later snapshots
New requests watched in ``replace_queued``,    128 and 8, then 64 and   32 and 2, then 16 and 2
clock and regulator, both rounds               8, none above the limit  none above the limit
Table steps: writes, swap requests, swaps      1,496, 613, 375          1,528, 599, 351
Active table words unequal to the model        0                        0
=============================================  =======================  =======================

None of the three tests failed, so none is listed in ``dv/known_issues.txt``.

Requirements without a test that asserts them
---------------------------------------------

Each requirement that simulation or a proof can check (functions, figures,
latencies, reset behaviour, register behaviour and limits) was traced to the
test or proof that checks it. The table lists the requirements that no test
asserts, or whose test does not measure the requirement's own figure, with a
test that would cover each. A check inside a test that ``dv/known_issues.txt``
lists is counted as not asserted, because a fault it finds is reported as the
expected failure. The requirements are named by their part and item. The
first three rows are covered by the tests of the section above.

=====================================  ===============================================  ===============================================
Requirement                            What is missing                                  Test that would cover it
=====================================  ===============================================  ===============================================
Units, thermal manager: external hot   No top-level test takes a sample to the          ``top_hot_critical_*`` (added)
input and critical shutdown            critical limit, so ``crit_shutdown``, the caps
                                       of 0 and ``IRQ_STATUS.CRITICAL`` are checked
                                       only in the thermal unit testbench. External
                                       hot sets the caps of ``ramp_stagger``, but its
                                       hold and ``IRQ_STATUS.EXT_HOT`` are not checked
                                       at the ports.
Units, operating-point sequencer: a    The sequencer tests change caps in mid-sequence  ``seq_replace_queued_*`` (added)
new request arriving mid-sequence      and check the settled state, but none sends two
replaces the queued one                targets during one sequence and checks that the
                                       first is never asked for.
Units, register block: tables          Only two coefficient words are checked on        ``regblock_table_banks_*`` (added)
double-buffered and swapped only at    ``cfg`` before a swap. The level frequencies,
window boundaries                      the leakage grid and the retention fraction are
                                       checked only after one, and ``coef_swap``
                                       changes only the coefficients, so a table
                                       written straight into the active bank would
                                       pass.
Units, budget allocator: operating     The allocator unit tests assert 200 cycles       A top-level test that selects each policy in
points within 200 cycles               under every policy. At the top every period is   turn with the loop running, steps the cap every
                                       timed only by the settling tests and             few periods and requires every ``target.valid``
                                       ``hybrid_trim``, and all settling tests but      within 200 cycles of its ``budget.valid``.
                                       those of equal share and demand on the large
                                       build are known failures. Priority, Power and
                                       Gradient are timed in no passing top-level
                                       test, and the small build only under the
                                       hybrid policy.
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
                                       limiter are not checked. HOT is now read by
                                       ``top_hot_critical_*``.
Units, telemetry: energy counters in   ``energy`` runs in the small build only, and     A large-build energy test that reads the 64
the large build                        the large build's counters are checked in the    core powers over two windows, half in each.
                                       unit testbench alone.
Corner cases: a thermal trip           ``thermal_trip`` runs in the small build only.   ``top_thermal_trip_large`` in the testlist.
mid-transition, large build
Units, register block: error and       No top-level test takes a rail or thermal scope  A rail current limit below the sum of its
interrupt reporting                    to its floor, so ``RAIL_FLOORED``,               cores' floors and a thermal limit below a
                                       ``THERM_FLOORED`` and their ``IRQ_STATUS`` bits  core's floor, with the flags, ``irq`` and the
                                       are checked only in the unit testbenches.        clears read back.
Proofs at small-build sizes            ``tel_energy`` is bounded at depth 18 with a     The energy proof by k-induction at the small
                                       1-bit scale and 24-bit counters. The             build's widths, and the small-build sequencer
                                       small-build tasks of ``seq_handshake`` and       tasks with every timeout, table code and slew
                                       ``seq_safety`` hold for timeouts of at most 3    free.
                                       cycles, a table top of code 2 and fast slews.
=====================================  ===============================================  ===============================================

Every other requirement of that kind has a test or proof that can fail on it.
The settling target, which most policies miss in one build or both (see
``dv/known_issues.txt``), is a missed target and not a missing test.

What this page does not claim
-----------------------------

- Any result of the top-level tests added in this round: ``reset_traffic``,
  ``capped_price`` and its offline checks ``top_capped_pricing_equal`` and
  ``top_capped_pricing_priority``, the ``rv_*`` and ``seq_*`` tests, and
  ``wake_all`` with its settling measured from the end of the wake hold.
  ``dv/known_issues.txt`` gives the reason for every test that is expected
  to fail.
- Any result of ``make sim-checks``, or of a CI run that includes it.
- Coverage of ``top_droop_escalate_small`` and ``top_ramp_stagger_small`` in
  the run of commit 87a37a6, which stopped at their error limit before they
  wrote their data.
- Any result of the three tests of *Thermal events, queued targets and table
  banks* beyond that section's run, or that they would fail on a faulty
  design. No mutant was run against them. The rest of the suite was run on
  commit 9e8a598 only as far as ``top_smoke_*``, ``top_thermal_trip_small``,
  ``top_trip_control_small``, every ``seq_*`` test and ``regblock_*``, which
  all passed.
- Toggle, expression and FSM coverage, and any gate-level simulation.
