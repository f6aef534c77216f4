============
Verification
============

``make test`` is the test command. It runs the unit scripts and top-level tests together,
longest first by the processor times in ``dv/tests/run_times.txt``, one simulation per usable core, and compiles each
build once into ``build/dv/cache``. Each simulation ends at its testbench's cycle watchdog, and a
wall-clock limit of 30 minutes (``CUR_WALL_LIMIT``) only catches a stalled simulator and fails
the run. A run stopped at this limit is killed with every process that it started, so a wrapper
script's simulator does not outlive it.

Continuous integration
======================

``.ci/run`` installs the Python packages into ``build/venv`` and runs six stages (lint, elab,
test, formal, coverage and mutants) from one pool of jobs, with one job for each core. A stage
runs as many processes at a time as it holds jobs, so the stages together never run more
processes than there are cores. The stages start in a fixed order whenever a job is free:
formal, coverage, mutants, lint, elab and last the tests. Each takes enough jobs to end by the
time at which all stages would end if the cores shared the work evenly, but no more than are
free, and the test stage takes every free job. Once the tests run, each stage that ends hands
its jobs to them (``build/ci/test.jobs``, which ``dv/run_tests.py`` reads again before it starts
each run), because the tests are many short runs that can fill any core, where a proof or a
coverage build holds its core to the end. When a stage ends, its log and wall time are printed.
The run ends with a line ``N passed, N failed``, which counts each test of the test stage and
each other stage. Tests listed in ``dv/tests/known_issues.txt`` run and report but do not fail
CI. The tools that run each step, and their versions, are listed in Tools.

The processor times that size the stages' shares are set in ``.ci/run``. Inside a stage, the
test runs and the mutants start longest first. The test runs are ranked by
``dv/tests/run_times.txt``, which ``dv/run_tests.py --times-from-log build/ci/test.log`` writes
from the test log of a full run, and the mutants by the kill times in
``dv/mutants/mutants_times.txt``, which ``MUTANT_TIMES_FROM=build/ci/mutants.log bash
dv/mutants/run.sh`` writes. You should refresh all three after a change that moves a stage's
time by much. Note that the coverage stage builds its two simulations side by side even with one
job, so for the length of its builds it runs one process more than it holds.

CI prints the free disk of the build folder and the available memory when it starts and after
each stage, and the test runner prints the same after every failed run. A failed compile or
proof prints its own error lines (a killed compiler, a full disk, a fatal or internal compiler
error), not only the end of its log. A full run used to leave about 13 GB in ``build/``, most of
it the mutants' copies of the tree and the simulator's compiled images. Each mutant's copy is now
removed once its verdict is in, the test stage runs with ``CUR_DROP_IMAGES=1``, which deletes the
images of a build once its last run is done, and each coverage build deletes its objects and
precompiled headers as soon as its binary exists (783 MB down to 199 MB for the two builds).
A sampled 8-core run of the tree before these changes peaked at 5.9 GB of resident memory over
all of its processes, during the lint of ``train_largest``, and 7.3 GB in ``build/``.

.. list-table::
   :header-rows: 1

   * - Tree
     - Cores
     - Wall time
     - Processor time (user and system)
     - Result
     - Command
   * - this tree
     - 6 (cores 2 to 7)
     - 42 min 13 s
     - 200 min (11,677 s user, 345 s system)
     - 142 passed, 0 failed
     - ``taskset -c 2-7 /usr/bin/time -v bash .ci/run``
   * - this tree
     - 2 (cores 0 and 1)
     - 94 min 55 s
     - 182 min (10,621 s user, 320 s system)
     - 142 passed, 0 failed
     - ``taskset -c 0,1 /usr/bin/time -v bash .ci/run``
   * - before the mutant, reset and cache overlap changes
     - 8
     - 26 min 26 s
     - 164 min (9,513 s user, 328 s system)
     - 135 passed, 0 failed
     - ``/usr/bin/time -v bash .ci/run``
   * - before the mutant, reset and cache overlap changes
     - 2
     - 78 min 37 s
     - 155 min (8,994 s user, 297 s system)
     - 135 passed, 0 failed
     - ``taskset -c 0,1 /usr/bin/time -v bash .ci/run``

The two runs of this tree were made at the same time on fresh clones with an empty ``HOME``, on
two disjoint sets of cores of one machine, before ``dv/tests/run_times.txt`` and
``dv/mutants/mutants_times.txt`` were written again from the 6-core run's logs, so each shared the memory and disk with the other
for the 42 minutes of the 6-core run and took longer than it would alone. This tree adds about
330 s of processor time in new test runs and 170 s in two proof tasks, and its mutant stage's
test runs took 635 s against 921 s. A 2-core run of this tree with nothing else running was not
made. The two runs of the tree before were made on fresh clones with nothing else running, the
2-core run first. In the 6-core run the stages ended after these wall times: elaboration 479 s,
lint 413 s, mutants 809 s, coverage 1,793 s, tests 2,514 s and formal 2,229 s, and the proofs took
3,095 s of processor time. In the 2-core run: coverage 2,071 s, mutants 2,852 s, lint 3,121 s,
elaboration 3,162 s and formal 3,533 s (2,975 s of processor time), and the tests ran with one job
from 3,162 s and with both from 3,533 s to 5,677 s.

In the 8-core run of the tree before, the stages ended after these wall times: elaboration
81 s, lint 371 s, mutants 932 s, tests 1,091 s, coverage 1,461 s and formal 1,568 s. Its 191 test
simulations took 3,282 s of processor time, the proofs 2,683 s, the coverage builds 665 s and
1,005 s of wall time and their 44 runs 600 s, and the mutants' test runs 921 s. The formal
stage sets its wall time, because it runs two proofs at a time from the start.

In the 2-core run of the tree before, the stages ended after these wall times: coverage 1,551 s, mutants 2,456 s,
formal 2,516 s, elaboration 2,569 s, lint 2,796 s and tests 4,702 s. The tests ran with one job
from 2,569 s and with both from 2,796 s. Its 191 test simulations took 3,571 s of processor time
(1,533 s of them on the full training build), the proofs 2,265 s, the coverage builds 572 s and
849 s of wall time and their 44 runs 501 s, and the mutants' test runs 863 s.

The last run before these cuts, on the release's tree, took 43 min 38 s and 271 minutes of
processor time on 8 cores, and did not end within 100 minutes on 2. A run on 8 cores after all
but the last of the cuts below took 27 min 25 s and 189 minutes of processor time, with its test
stage at 4,819 s and its mutants' test runs at 938 s. These changes took the processor time down,
each measured as the sections below describe:

* The fill checker's simulation form (Checker cost in simulation) cut the simulations of every
  cache build, most of all on the training builds, where a run of ``bwd_random`` fell from 100 s
  to 29 s. The test stage fell from 7,089 s to 4,819 s of processor time and the mutants' test
  runs from 1,444 s to 938 s, both on 8 cores.
* Faster engines for five proof tasks (Proof engines) cut the formal stage from 3,765 s to
  2,683 s on 8 cores and 2,265 s on 2, with every property and depth kept.
* Verilator's lint at ``-O0`` (Lint) halved the lint stage, and the default coverage build's
  model at -Og (Coverage) cut its compile by about 280 s.
* ``bwd_compare_builds`` runs 15 bags a job instead of 30, and ``bwd_same_row`` two mean-pooled
  bags instead of four. Each still fills the parked store and releases an entry in the cycle it
  is looked up, at its own seed and at least two others, and kills the deliberate test bugs.
* The eight backward-only tests ``bwd_same_row``, ``bwd_same_row_late_response``,
  ``bwd_hash_collide``, ``bwd_parked_full``, ``bwd_mean_count``, ``bwd_zero_policy``,
  ``bwd_reset_mid`` and ``same_row_release`` run on the reduced training build alone. In the
  8-core run of 27 min 25 s every backward-only test that leaves the cache off printed the same
  cycle counts on both training builds, because the specification fixes the update unit's sizes
  and backward reads use port 0 alone, and their runs on the full build took 662 s. ``bwd_random``,
  ``bwd_sw_abort``, ``bwd_bounds_abort``, ``bwd_read_error`` and ``bwd_write_error`` keep both
  builds, because the coverage runs use them on the full build.
* The stages share one pool of jobs, and the tests take over the cores of the stages that end,
  so that no core waits while work remains.

Three other cuts were tried and not taken. The simulator keeps the code that it compiles during
a run, and a second run of the same test costs far less than the first (``bwd_random`` on
``train`` took 89 s, 63 s, 26 s and 23 s of processor time in four runs in a row). A different
test gains little from it, so running the first three runs of each build alone before the rest
gave no cut (the 39 runs on ``train`` took 1,915 s against 1,940 s, two jobs). Halving
``cache_train_fwd_bwd_fwd`` and ``bwd_hash_collide`` lost the states that they exist to reach
(the parked store filling), so they keep their length. ``same_row_release`` kept its length too,
although its sweep of that time never reached the case that it names (Same-row release). Indexed writes in place of the reorder buffer's per-entry loops made
Verilator runs 10 to 17% faster but the test simulator no faster, so the RTL was left as it is.

Before the hot-row cache, on the tree of release 1.0, ``.ci/run`` took 14 min 14 s on 8 cores and
45 min 25 s on 2 (87 and 89 minutes of processor time), with 111 passed, 0 failed.

Checker cost in simulation
--------------------------

The simulator compiles a build's image during the first run of that build and keeps it in
``build/dv/cache``, so the first run of each build, and the run of each mutant, takes more
processor time than the runs after it. The checkers bound into every cache
(``formal/cache_victim_props.sv``) add to both.

``cur_cache_fill_props`` used to sweep every line of every outstanding memory read in each cycle,
which is 256 reads of 64 lines in each cache. In simulation it now looks up each memory beat in a
log of the snoops completed since the beat's read left, and the proofs keep the sweep. The table
gives the processor time (user and system) of the simulator command that ``make test`` writes at
the top of the run's ``sim.log``, for the tree before and after the change. The first run of each
pair starts from an empty cache folder, and the second reuses its image. Both trees ran at the
same time on a machine shared with other jobs, where runs of the same tree and test varied by up
to half, so a difference of a few seconds is noise.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Before, first run
     - Before, second run
     - After, first run
     - After, second run
   * - ``sum_random_a``
     - ``default``
     - 47.4 s
     - 17.7 s
     - 36.2 s
     - 12.3 s
   * - ``bwd_random``
     - ``train``
     - 115.7 s
     - 100.5 s
     - 76.1 s
     - 29.3 s

The runs' inputs were written by ``make test TEST_ARGS="--no-unit --only sum_random_a --build
default --jobs 1"`` and the same for ``bwd_random`` on ``train``. A further pair of second runs of
``sum_random_a`` took 18.0 s before and 15.2 s after. In another pair, the tree before the change
took 63.7 s and 19.8 s on ``sum_random_a``, and the same tree without the fill checker took 37.1 s
and 13.2 s. A first form of the lookup in an ``always_comb`` block, which waited on the whole log,
took 4 s to 7 s more than the sweep in each of three pairs of second runs of ``sum_random_a``
(and 40 s less in one pair and 25 s more in another on ``bwd_random``), and was dropped. The
shares of the other checkers and of the testbench's own monitors were not measured with enough
repeats to tell them from the noise, and neither ``target1_cache`` nor a coverage build was
timed.

The coverage builds compile the same form of the checker. The cache unit testbench (1,024 lines,
all scenarios, 4,000 reads, seed 1), built by Verilator at -O1 with the checkers bound and
without coverage, took 41.0 s and 48.6 s of processor time in two runs with the sweep and 3.7 s
and 3.3 s with the lookup, with the same output. The unit testbench's own file list does not
bind the checkers, so these builds used a copy of it.

The lookup gives the same stale bit as the sweep. A copy of the checker that keeps both forms
and compares them at every memory beat ran the cache unit testbench (256 lines, all scenarios,
4,000 reads, seed 1) and found them equal on 156,469 beats, 38,812 of them stale. With a
deliberate test bug on a copy of the line state, in which a snoop or an invalidate does not mark
a pending line drop, the same run found both forms equal on 155,734 beats and
``a_stale_not_valid`` failed 1,739 times. Neither copy is part of the tree. With the lookup,
``sum_random_a`` and ``target1_cache`` on ``default`` and ``bwd_random`` and
``cache_train_snoop_backward`` on ``train`` pass. The other top-level tests were not run.

The proofs still read the sweep, which only moved inside the file. Every task that reads the
file passed with ``FORMAL_TASKS="..." bash formal/run.sh``, the ``fill`` tasks of ``cache_small``
and ``cache_victim`` (338 s and 184 s of processor time) before the lookup moved into a function,
which changed only the simulation form, and the other five after it (1,055 s).

The proof of the 8-line cache now also compiles the log, with 16 entries, and checks that the log
and the sweep give the same answer on every memory beat, to 11 cycles (``cache_small log``, in
Formal proofs). With the fifth completed snoop left out of the log, or with an off-by-one in its
lookup, that task fails at step 10 (deliberate test bugs on copies of the checker). On
``cache_train_snoop_forward`` (``train_reduced``) four back-to-back pairs of runs gave no
measurable change of processor time from compiling the log into the proof build.

Lint
====

``make lint`` runs Verilator with ``-Wall`` and slang on each of the 15 shipped builds.
Verilator's lint converts the whole design to C++, as a simulation build does, and roughly half
of its processor time went to optimizing that C++, which raises no warning. Verilator therefore
lints at ``-O0``. Two probe modules with 21 deliberate faults of 16 warning rules (among them
``UNOPTFLAT``, ``LATCH``, ``MULTIDRIVEN``, ``ALWCOMBORDER``, ``WIDTHTRUNC`` and
``CASEINCOMPLETE``) gave the same warnings at ``-O0`` as at the default level. The probes are
not kept in the tree. Every build passes at ``-O0`` without a warning.

No single construct sets the lint time. In the stage times that ``--stats`` gives for the
``twelve_reducers`` build, the scheduling of the NBA region, the output and the data-flow graph
synthesis took the largest shares, and the time grows with the ports, reducers and lanes of a build. Note
that in the CI log a Verilator report follows whichever build ended last, not the build named
on the line above it, because the builds are linted side by side.

Each build's Verilator lint took these processor times (user and system) under
``/usr/bin/time``, with the command of ``make lint-verilator-<build>`` at the default level and
at ``-O0``, one after the other on a machine loaded by other work. The first five builds were
run at the default level a few minutes ahead of their ``-O0`` runs, and the rest in pairs.

.. list-table::
   :header-rows: 1

   * - Build
     - Default level
     - ``-O0``
   * - ``default``
     - 33 s
     - 19 s
   * - ``reduced``
     - 9 s
     - 6 s
   * - ``smallest``
     - 7 s
     - 5 s
   * - ``largest``
     - 110 s
     - 55 s
   * - ``two_ports``
     - 34 s
     - 18 s
   * - ``two_reducers``
     - 17 s
     - 9 s
   * - ``three_reducers``
     - 21 s
     - 11 s
   * - ``twelve_reducers``
     - 50 s
     - 22 s
   * - ``sixteen_reducers``
     - 36 s
     - 19 s
   * - ``reads64``
     - 38 s
     - 18 s
   * - ``reads128``
     - 35 s
     - 18 s
   * - ``train_default``
     - 42 s
     - 19 s
   * - ``train_reduced``
     - 15 s
     - 8 s
   * - ``train_smallest``
     - 13 s
     - 8 s
   * - ``train_largest``
     - 126 s
     - 50 s
   * - All 15
     - 585 s
     - 283 s

Coverage
========

``make coverage`` runs the 44 top-level runs listed in ``dv/coverage/runs.txt``, on the default
and training builds. ``dv/coverage/select.py`` picked them from the coverage data of all 149 runs
on the default, reduced and training builds (``make coverage COV_ALL=1``, and ``oob_abort_ports``
run alone on the same coverage build), as a cheap set that hits all 7,096 lines, branches and
cover points that those runs hit. The 44 runs took 920 of the 2,723 s of simulation processor
time of the full run. The header of ``runs.txt`` names the command that wrote it.

The model's code is compiled at -Og in the default coverage build (``COV_OPT`` of
``dv/coverage/run.sh``) and at -O1 in the training build (``COV_OPT_TRAIN``). The code that runs
once at the start is compiled at -O0 and the simulator's runtime library at -O1. Both builds
were compiled at -O1 before, and at -O0 before that. Three long
coverage runs on the default build (``target2_c16``, ``cache_counter_identity`` and
``cache_pin_window``), with the compile of that build, took these processor times (user and
system) when -O1 was chosen:

.. list-table::
   :header-rows: 1

   * - ``COV_OPT``
     - Compile and the rest
     - The three runs
     - Total
   * - -O0
     - 348 s
     - 889 s
     - 1,237 s
   * - -O1
     - 642 s
     - 216 s
     - 858 s
   * - -O2
     - 1,558 s
     - 257 s
     - 1,815 s

Each total is from ``COV_OPT=-O1 COV_RUNS=list COV_JOBS=2 /usr/bin/time bash dv/coverage/run.sh``
with the three runs in the list, and each run's time is from its simulator's closing line. The
code that runs once at the start was compiled at -O0 in all three. The machine carried a load
of 20 to 40 on 8 cores, so these times are higher than on an idle machine, and ``target2_c16``
took 656 s at -O0 against the 303 s that ``runs.txt`` gives. At -O0 that run was stopped by the
wall-clock limit, and its time was read from its own log after it ended.

The C++ compile sets the build time. For the default coverage build, Verilator's conversion
took 41 s of processor time and the compile 624 s at -O1. Of the compile, 256 s went to the 36
files of the unpack unit, whose byte buffer is one wide vector shifted by a variable byte count,
115 s to the code that runs once at the start and 23 s to the runtime library. The same
conversion was compiled at -O1 and at -Og, and each run was then made on both binaries, one
after the other on a machine loaded by other work:

.. list-table::
   :header-rows: 1

   * - Step
     - -O1
     - -Og
   * - Compile of the default build
     - 624 s
     - 348 s
   * - ``target2_c16``
     - 146 s
     - 177 s
   * - ``target1_c4096``
     - 30 s
     - 34 s
   * - ``cache_invalidate_start``
     - 23 s
     - 27 s
   * - The three runs
     - 199 s
     - 238 s

The conversion used the options of ``dv/coverage/run.sh`` with ``--cc --exe --main`` in place of
``--binary``, and ``make -f Vtb_top.mk OPT_FAST=<level> OPT_SLOW=-O0 OPT_GLOBAL=-O1`` compiled it,
with each compiler command timed by ``/usr/bin/time``. Each run's time is from the closing line
of ``dv/run_tests.py``, started as ``make coverage`` starts it. Every run wrote the same
``coverage.dat`` at both levels, byte for byte, and for ``target2_c16`` the summary counts 2,952
of 3,404 lines, 1,008 of 1,258 branches and 32 of 160 cover points at both. At about a fifth
more run time, -Og adds roughly 80 s to the 31 default runs of ``runs.txt`` (387 s) and saves
about 280 s on the default build's compile.

The training build gains much less. Its conversion took 56 s, and the same conversion compiled
in 564 s at -O1 and 519 s at -Og, one after the other with two jobs. Its 13 runs take 532 s
in ``runs.txt``, so a fifth more run time would cost more than the compile saves, and the training build
stays at -O1. The training runs were not timed at -Og, apart from ``train_random_sum``, which
passed on that build in 14 s.

``COV_RUNS=list COV_JOBS=1 /usr/bin/time bash dv/coverage/run.sh``, with ``regs_basic`` and
``cache_invalidate_start`` in the list, built the default build at -Og and ran both in 418 s of
processor time.

GCC stays the compiler, because Clang 14 took 78 s at -O1 on the largest file of the model,
without the precompiled header, where GCC took 30 s with it. The builds carry no debug
information, so ``-fno-var-tracking`` changes nothing, and Verilator's makefile already
compiles through a precompiled header. Other ``--output-split`` sizes and ``--x-assign``
settings were not tried.

The full run (``make coverage COV_ALL=1``) took 2,937 s on 8 cores shared with other work, and
none of its 148 runs failed. ``cache_train_shared_state`` passed under the coverage simulator on the
present stale-fill check, but ``select.py`` did not pick it, because other runs hit all its points.
No run of the full set reached an out-of-range abort on port 2, so ``oob_abort_ports`` puts an
out-of-range index in every chunk of its first bag under the abort policy and reaches that cross on
all four ports. No cover point is waived (``dv/coverage/cover_waivers.txt`` is empty), and the
summary fails on a waiver of a point that is hit or that the coverage data does not hold.

The coverage stage of the 2-core ``.ci/run`` in Continuous integration gave these figures with
this list:

.. list-table::
   :header-rows: 1

   * - Runs
     - Lines
     - Branches
     - Cover points
   * - Merged, 44 runs
     - 99.2% (5,032 of 5,072)
     - 98.6% (1,890 of 1,916)
     - 185 of 185
   * - Inference, 31 runs
     - 98.9%
     - 97.2%
     - 153 of 160
   * - Training, 13 runs
     - 96.8%
     - 95.5%
     - 50 of 66

One file stays below 90% of its branches: ``rtl/post/cur_post.sv`` at 88.8% (71 of 80) in both
runs. In ``fmt_special_values`` the canonical NaN of its format conversion was produced 7,527
times while the ``if`` arm around it counts none, and the other early returns of ``to_fp16`` and
``to_bf16`` show the same, which looks like a miscount of the coverage simulator. No exclusion was
added for it, and it was not looked into further.

The cover points of the cache's line state (``dv/coverage/cover_cache_internal.sv``) keep counts
of the pending lines, the pinned lines and the sets with three pinned ways, instead of sweeping
every set in each cycle. Only the sets that the snoop, the fill and the allocation wrote in the
last cycle change the counts, and every set is counted again in the cycle after an invalidate or
an unpin, because those commands clear pinned bits in every set. In the seven cache runs of
``dv/coverage/runs.txt`` each of the eight points was hit as often as with the sweep. A copy of
the cache unit testbench with both forms bound found them equal in every cycle of two runs
(325,915 cycles), also under two deliberate test bugs on a copy of the line state. Under the
coverage simulator the seven cache runs took 126.8 s and 120.5 s of processor time with the
counts against 142.9 s and 138.6 s with the sweep, in two rounds of back-to-back pairs.

Mutants and planted bugs
========================

``make mutants`` applies each one-line RTL fault of ``dv/mutants/mutants.tsv`` to a copy of the
tree, and the counts are given in the README under Measured results. The rows of m29 and m51 left the table because their lines are
gone, and m55 and m56 were drawn in their place. Rows whose text moved within its file carry its
present line, which ``dv/mutants/apply.py`` uses to pick the nearest copy of a repeated line.

Mutant m22 is waived, because it changes only the cycle in which a weighted chunk takes its slot
and never a result or the order at a port. Delivery still waits for the weight count. The waiver
rests on reading the code, not on a proof. Mutant m25, waived before for the same reason, is now
run against ``weight_read_error``, where the index unit's check of its registered ready report
fails on it. No other test reaches that state. Two more (m02 and m20) are proved equivalent to
the design in every ``make mutants`` run.

The cache's four mutants are all in control logic, because the mutant script's classifier
finds no data line in the cache.

A mutant is killed only by a check of its testbench. The mutant script runs each simulation of
the mutant's test through a wrapper in ``tools/`` that keeps the simulation's log, end status and
exit code, and reads its first failure line. A failed assertion, an ``$error`` or ``$fatal`` of a
testbench (its compare with the reference model included) and a cycle watchdog are kills, and the
killed line names the check with its file and line. The test is stopped at the first such line.
A mutant that does not compile is not built, as before. A test stopped by the wall-clock limit or
a signal, a simulator fault with no failed check before it, a testbench that cannot open its
input and a failure line that the script cannot read are no kill. Such a mutant gets no verdict,
and the stage fails. Each mutant's copy of the tree is removed after its verdict, and its test
log, the outcome of each simulation and the first 5,000 lines of each failing simulation's log
are kept in ``build/mutants/results``. The equivalent mutants (m02 and m20) are proved with
synthesis and the team's equivalence checker, and again with Yosys, and count as equivalent only
when both pass. ``tools/README.rst`` gives the forms that are read and the proof's settings.

With ``MUTANT_JOBS=2`` on a shared machine, ``make mutants`` gave the same verdict on every row
before and after this change: 47 killed, 2 proved equivalent, 1 waived. The kills were 24
testbench compares or protocol checks, 17 assertions, 5 cycle watchdogs and one ``$fatal``. The
test runs took 677 s of processor time against 881 s, because a test now stops at its first
failed check, and the stage's wall time rose from 16 min 32 s to 20 min 17 s, because the two
equivalence proofs each hold a job for a few minutes. A copy with a syntax error was reported as
not built, and m56 under a wall-clock limit of 60 s, shorter than its watchdog, got no verdict and
failed the stage (scratch tables, not part of the tree). As a check of the equivalence proof,
m17, which its test kills, came out not equivalent.

``make planted`` applies the deliberate test bugs of ``dv/mutants/planted.tsv`` to copies of the
tree and runs each against the test named in its row. These are deliberate test bugs, never
applied to the product. All 14 are killed (``make planted MUTANT_JOBS=2``, 175 s of processor time
in the test runs):

.. list-table::
   :header-rows: 1
   :widths: 6 44 28 22

   * - Id
     - Bug
     - Test
     - First check that fails
   * - p01
     - A hazard entry is released at the last W beat of its row
     - ``bwd_same_row_late_response`` (``train_reduced``)
     - ``a_one_update``
   * - p02
     - p01 without the assertions that tie issues and responses to the wait bits
     - ``bwd_same_row_late_response`` (``train_reduced``)
     - write log
   * - p03
     - A snoop of a pending line leaves its drop bit clear
     - ``cache_train_snoop_backward`` (``train_reduced``)
     - ``a_stale_not_valid``
   * - p04
     - An unpin command keeps the stored pins
     - ``cache_flash_clear`` (``reduced``)
     - ``a_victim_free``
   * - p05
     - The merge window's head is marked done by another entry's last line
     - ``sum_random_a`` (``reduced``)
     - ``a_free_count``
   * - p06
     - A chunk combines with the partial below it at any level of the merge tree
     - ``sum_many_chunks`` (``reduced``)
     - output stream
   * - p07
     - The reorder buffer's beat count is not cleared at RLAST
     - ``rob_same_parity`` (``reduced``)
     - ``a_r_last_at_len``
   * - p08
     - The second piece of a row split at a 4 KB page gets the unsplit row's burst length
     - ``sum_dim_edges`` (``reduced``)
     - ``a_row_bytes_arrive``
   * - p09
     - An index equal to the row count is taken as in range
     - ``oob_zero`` (``reduced``)
     - output stream
   * - p10
     - The Adagrad rate division has its operands swapped
     - ``bwd_random`` (``train_reduced``)
     - write log
   * - p11
     - The gather ignores the upper word of a 64-bit index
     - ``oob_high_word`` (``reduced``)
     - output stream
   * - p12
     - A sum starts at +0 instead of -0
     - ``fmt_special_values`` (``default``)
     - output stream
   * - p13
     - The replacement tree points toward the half just used
     - ``cache_plru_order`` (``reduced``)
     - hit count
   * - p14
     - The update unit ignores the upper word of a 64-bit backward index
     - ``bwd_high_word`` (``train_reduced``)
     - write log

p06 changes only the order in which a bag's chunk sums are added, so it shows that the output
compare is bit-exact (1 to 15 ulps). p11, p13 and p14 survived every test that they were first run
against, and ``oob_high_word``, ``cache_plru_order`` and ``bwd_high_word`` were added for them.
p06 survived ``sum_random_a`` on the reduced build, which was not looked into. The testbench's
write memories make written data visible at the write response, or at a random cycle between
the last W beat and it, so under p01 and p02 a read that overtakes the response reads the old
row.

Formal proofs
=============

The proofs, their sizes, depths and times are described in Formal proofs, and the Murphi
models of the ordering and of the cache line states in Ordering models. ``make model`` runs the
models outside CI.

In the 8-core run of ``.ci/run`` above, all 23 tasks passed at depths of 9 to 20 cycles, among
them the cache's fill task on its checker that looks three cycles after a stale fill.

Proof engines
-------------

Every task keeps its properties, its depth and its mode. Five tasks changed their engine, and
the cache's bounded proofs changed the way their model is built:

* The cover tasks of ``merge_order``, ``merge_deep``, ``split_credit`` and ``cache_small`` run
  btormc on a model whose memories are mapped to registers (``btor --nomem btormc``).
* The ``fill`` task of ``cache_victim`` runs abc ``bmc3``.
* The bounded tasks of ``cache_small`` and the ``fill`` task of ``cache_victim`` map their
  memories in the script (``memory_map -formal``), before the proof tool builds its model.
  The model's own optimization then prunes the memory words. For ``cache_small fill`` the
  model that abc reads shrinks from 59,528 to 11,416 latches, and it is built in about half
  the time. The solver's time does not change.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine before
     - Engine after
     - Before, CI run
     - Before, rerun
     - After
   * - ``cache_small cover``
     - ``smtbmc bitwuzla``
     - ``btor --nomem btormc``
     - 330 s
     - 259 s
     - 52 s
   * - ``merge_deep cover``
     - ``smtbmc bitwuzla``
     - ``btor --nomem btormc``
     - 301 s
     - 276 s
     - 44 s
   * - ``merge_order cover``
     - ``smtbmc bitwuzla``
     - ``btor --nomem btormc``
     - 170 s
     - 171 s
     - 22 s
   * - ``split_credit cover``
     - ``smtbmc bitwuzla``
     - ``btor --nomem btormc``
     - 136 s
     - 143 s
     - 19 s
   * - ``cache_victim fill``
     - ``smtbmc bitwuzla``
     - ``abc bmc3``, memories mapped in the script
     - 199 s
     - 141 s
     - 91 s
   * - ``cache_small fill``
     - ``abc bmc3``
     - ``abc bmc3``, memories mapped in the script
     - 319 s
     - not run
     - 310 s
   * - ``cache_small snoop``
     - ``abc bmc3``
     - ``abc bmc3``, memories mapped in the script
     - 171 s
     - not run
     - 128 s
   * - ``cache_small victim``
     - ``abc bmc3``
     - ``abc bmc3``, memories mapped in the script
     - 100 s
     - not run
     - 55 s
   * - All 23 tasks
     -
     -
     - 3,765 s
     -
     - 2,579 s
   * - Command
     -
     -
     - ``.ci/run``
     - ``FORMAL_JOBS=2 FORMAL_TASKS="cache_small:cover merge_deep:cover cache_victim:fill
       merge_order:cover split_credit:cover" bash formal/run.sh`` on the tree before the change
     - ``make formal FORMAL_JOBS=2``

The times are processor seconds as ``formal/run.sh`` reports them. The first column of times is
the 8-core CI run above. The other two were run on a machine shared with other work, whose load
fell from about 20 to 11 jobs on 8 cores during the runs. The run after the change passed all 23
tasks in 2,568 s of processor time and 37 min 15 s of wall time, and its two jobs ended 5 s
apart. The cover tasks of ``merge_order``, ``merge_deep`` and ``split_credit`` were then run
again with ``vcd_sim on`` (``FORMAL_JOBS=1 FORMAL_TASKS="merge_order:cover merge_deep:cover
split_credit:cover" bash formal/run.sh``), and their figures and the total come from that run.
The replay added 12 s to ``merge_deep cover``. The rerun before the change followed, and its
five tasks took 990 s against 228 s after the change. The tasks whose engine did not change took
1,858 s in the run after the change against 2,039 s in the CI run, and a single task's time
varied by up to a fifth (``split_credit slots`` took 78 s against 101 s). The gain of the three
bounded ``cache_small`` tasks lies within that spread. Run back to back on the same design, the
model scripts of ``cache_small fill`` took 69 s of processor time without the mapping and 37 s
with it.

Each cover trace of btormc is replayed in simulation and checked against the assumptions before
the task passes, and a cover that is not reached fails the task. ``cache_small`` does this because
its ``vcd`` is off, and the merge and split files set ``vcd_sim on`` for their cover tasks. On
the 256-line cache (``cache_victim cover``) btormc returned a trace that broke the assumptions,
with and without ``--nomem``, so that task stays on ``smtbmc`` with Bitwuzla. Without
``--nomem`` the traces of the merge covers could not be read back.

These engines were tried and are not used, because they were slower or could not finish a task
within the processor time that its current engine took in the CI run above. The trials ran while
the machine carried about 20 jobs on 8 cores, so an engine that came close may not be slower on
a quiet machine.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine tried
     - Result
   * - ``merge_order token``, ``split_credit order``
     - btormc, ``smtbmc`` with Yices
     - stopped at the current engine's time, at step 9 of 14 and 9 of 11
   * - ``split_credit order``
     - abc ``bmc3`` with Glucose, CaDiCaL or Satoko (``-g``, ``-c``, ``-s``), or after
       ``dc2``, ``&dc2`` or ``scorr``
     - 18 to 34 s of solver time, against 12 s for plain ``bmc3``
   * - ``hazard_own order``
     - abc ``bmc3``, ``smtbmc`` with Yices
     - both stopped at 45 s, against 38 s for Bitwuzla
   * - ``cache_victim victim``
     - abc ``bmc3``
     - stopped at step 10 of 14 after 131 s, each step taking twice the last
   * - ``cache_small cover``
     - ``smtbmc`` with Yices
     - step 11 after 166 s, where Bitwuzla reaches it within a minute
   * - ``split_credit cover``
     - ``smtbmc`` with Boolector
     - 61 s, against 19 s for btormc

Boolector was not tried on the bounded tasks, btormc not on the cache's bounded tasks, and
``memory_map -formal`` not with ``smtbmc``. No task is a full proof, so abc ``pdr`` did not
apply. ``multiclock`` is already off in every file.

Deliberate test bugs on copies of the RTL in a build folder show that each changed engine and
model still fails on a fault. These runs are not part of ``make formal``.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Task and engine
     - Result
   * - The snoop writes no way that is pending, so it never marks a drop
       (``cur_cache_state``)
     - ``cache_small fill``, abc ``bmc3`` with the memories mapped in the script
     - fails at step 15 on ``a_stale_not_valid``
   * - same
     - ``cache_small snoop``, same
     - fails at step 13 on ``a_no_hit_after_snoop``
   * - Every beat of a burst fills the set of the burst's first line (``cur_cache_data``)
     - ``cache_victim fill``, abc ``bmc3`` with the memories mapped in the script
     - fails at step 12 on ``a_fill_aligned``
   * - A fill ignores the drop mark of its line (``cur_cache_state``)
     - ``cache_victim fill``, same
     - passes, because no fill turns stale within 14 cycles at 256 lines
   * - The grant unit never cancels a chunk of a stopped job (``cur_split_grant``)
     - ``split_credit cover``, ``btor --nomem btormc``
     - fails, with ``c_cancel`` and ``c_blocks_full`` not reached

Hot-row cache tests
===================

Several top-level cache checks are exact only on one-port builds, because the port that reads
a row is not specified. On multi-port builds ``cache_pin_window`` checks only the lines that its
first phase read, ``cache_no_alloc`` bounds the no-allocate job's hits, and the stale half of
``cache_invalidate_start`` accepts the old or the new row. The cache unit testbench cannot see
line state, so in random traffic a hit lost to a spurious miss passes unseen there.

The testbench's row memories take a beat's data when the beat goes out, unless a test has them
take it when the AR is accepted, which only ``cache_train_snoop_backward`` and
``cache_train_snoop_forward`` do. With data taken at the beat, no fill can be older than a write
snooped before its line was looked up, so the other tests cannot show a stale fill of a miss
that went to the port before its lookup ended.

``cache_train_snoop_forward`` counts a row read whose line was written during its lookup. A miss
sends its AR at its first line that is not valid and looks up its later lines behind the AR, so
the lookup ends no later than ARLEN cycles after the AR or the first accepted beat, whichever
comes first. The test counts a write from that latest end less ARLEN + 7 cycles up to the AR.
A write after the AR is not counted, because nothing at the ports shows that the lookup was still
running. A read that misses at its first line therefore counts only a write in the few cycles
before its AR, and most reads of the four rounds that read each pooled row back six and fourteen
bags later miss there. The last round reads one row four times in each of 48 bags, so that the
row stays in every port's cache, and writes every pooled row, all equal, into the same bytes
behind it, so that each write lands on the row's last line while a read that hits the lines
before it is still being looked up. Its write responses take 20 to 80 cycles, because with
faster responses the next bags' reads look the line up only after the snoop. The test requires
at least 10 such reads. No top-level test can see whether a hit was waiting on the way that a
miss needed.

.. list-table::
   :header-rows: 1

   * - Build
     - Seed 325 (CI)
     - Seed 1
     - Seed 2
     - Seed 3
   * - ``train``
     - 84
     - 98
     - 98
     - 94
   * - ``train_reduced``
     - 24
     - 28
     - 26
     - 30

The table gives the reads with a line written during their lookup, from ``make test
TEST_ARGS="--no-unit --only cache_train_snoop_forward --build BUILD --seed SEED"``. Before the
hot-row round the test reached 1 and 3 at seed 325.

``cache_overlap_reset`` runs on ``default``, ``reduced``, ``train`` and ``train_reduced`` and puts
into one run what the other cache tests take one at a time: invalidate, unpin and disable
commands, pin window writes, a row SLVERR and ready gaps on every port, with pin windows above
4 GB and across the top of the address space, jobs with the no-allocate and
invalidate-before-start bits, and 64-line rows so that commands land inside long lookups. It
checks the counter identity over each phase, no hit, no pin overflow and no pinned line read again
after an invalidation, and then resets the block in mid-traffic (inside a backward job on the
training builds). From the first cycle after the reset every cache register and counter must
read 0, and rows rewritten after the reset must read new with no hit. Before it, no top-level run
reset the block with the cache enabled, and every cache table lay below 4 GB.
``cache_overlap_random_init`` runs the same test from a random state of every flop, with a check
that no line is valid before the first invalidation, and ``cache_overlap_reset_range`` runs it
on the largest, two-port, 64-read and largest training builds outside CI. Its exact hit counts
hold only on one-port builds. On four-port builds it checks for each line and port that no pinned
line is read again. ``cache_plru_order`` fills the four ways of two sets on the reduced build,
hits one line and checks which way the next miss replaces, which no other test checked.

In the inference variant memory does not change while jobs run, so a line that a fault leaves
valid or pinned shows only where a test counts hits or pin overflows exactly. ``cache_flash_clear``
does so on every build, and the refill phase of ``cache_fast_memory`` and ``gls_cache`` only on
one-port builds.

On the hot workload (``cache_hot_zipf``) a job takes more cycles with the cache enabled than
disabled, against the specification's rule that it takes no more. At the test's own seed it takes
15,338 against 15,290 cycles (0.3% more), with 38% of row beats hit. Over seeds 1 to 9 and 310 it
takes 0.9% more on average, from 0.6% fewer to 2.2% more, and 8 of the 10 seeds miss (``make test
TEST_ARGS="--no-unit --only cache_hot_zipf --seed N"``).

The spread comes from the testbench's memories, which pick the next due burst of a port at
random. The test has each memory draw its latency, return order and write responses from
streams of its own that restart from the test's seed before each of its two jobs (the ``MEMKEY``
command of the test program), so it gives the same figures on every simulator. The two jobs
still see different return orders, because the cache removes 38% of the reads, and the
difference between them varies by about 100 cycles (0.7%) from seed to seed. A single run
therefore cannot resolve a change of less than about 1%.

Two arbitrations of the cache's read data path were tried. Alternating hit beats with memory
beats cost 3.9%, because the reorder buffer delivers in order and waits for the misses' beats.
Memory beats first, with a hit beat taking the path after 16 cycles of waiting, is the
arbitration kept. A miss now goes to memory at its first line that is not valid. What is left
is taken to be the lookup pipeline's six cycles between a read's handshake and its AR, which
has not been measured apart.

Reset and random start
======================

The testbench asserts rst_ni at time 1, before the first rising clock edge at time 5, and
releases it after ten clock edges. Inside the block only the two flops of the reset synchronizer
(``u_rst_sync``) see rst_ni, and every other flop is cleared by the synchronizer's output. The
simulator clears a flop only when that output falls. From a random two-state start the output can
already be low, and the flops that it clears then keep their random values up to the first clock
edge, where silicon clears them as soon as the reset is low. To avoid this, the testbench forces
both synchronizer flops high at time 0 and releases them just before it asserts rst_ni.
Gate-level runs start from X, where the fall from X clears the flops, and skip the force. The
reset checks (``a_quiet_in_reset``, the units' other ``*_in_reset`` assertions and the
testbench's own) are sampled at every clock edge of reset, from the first one.

Without the force, ``random_init`` on ``default`` failed at time 5 at seeds 2, 4, 5, 6, 7, 10 and
343 and passed at 1, 3 (its CI seed), 8 and 9, with every port's valid high in reset and nothing
failing later. With it, ``random_init`` passes at seeds 1 to 12 and 343 on ``default`` and
``train``, and ``cache_overlap_random_init`` at seeds 343, 1, 2 and 4 on ``reduced`` and
``train_reduced`` (``make test TEST_ARGS="--no-unit --only NAME --build BUILD --seed N"``).

A flop that lacks its reset is caught only from a start that sets it. With the reset of the index
port's ARVALID removed on a copy of the tree (a deliberate test bug), ``random_init`` on
``default`` failed at seeds 2, 4, 6, 9, 10 and 12 and passed at the others, its CI seed among
them. CI therefore runs the test from three starts (``random_init``, ``random_init_second`` and
``random_init_third``, seeds 3, 4 and 6), which misses such a flop at about one start in eight.

Same-row release
================

``same_row_release`` checks that an index whose hazard entry is released in the cycle it is
looked up is held and then claims the entry. The lookup does not show at the ports, so a
testbench monitor (``dv/tb/tb_release_probe.sv``) infers it for each job that the test names.
Each job updates one row in bag 0 and again at the end of bag 1, after 70 to 80 other rows that
are looked up one a cycle, so that the second update's lookup steps one cycle at a time across
the release of the first. The monitor takes the spacing from the row read just before the
second update to that update's own read. An index that found its entry free gives the smallest
spacing, and an index held in the release cycle gives one cycle more. A parked index can also
give one cycle more, so a job counts only where the job one row later took the free path. The
test requires at least one such job. At its own seed (314) and at seeds 1, 2 and 3 the job with
75 other rows was counted, and no other. Copies of the sweep that stop short of the release (50
to 66 other rows) or start past it (77 to 93) both fail.

The test's older sweep of bag 1's gradient row delay stays in it but cannot reach the case,
because bag 0's row read returns behind bag 1's gradient row on port 0. A later gradient row
delays bag 0's write response by as much, and bag 1's index parks at every delay (in a sweep of
delays 0 to 120 the second update's read always came 26 cycles after the write response). The
run takes 223,478 cycles at seed 314 instead of 217,502, and its processor time did not change
measurably.

Backward rate
=============

``bwd_rate_sgd`` and ``bwd_rate_adagrad`` measure distinct-row updates on the default training
build with reads and write responses of 400 cycles and bags of 64 indices. Each case's bound is
the lowest of the row-port beats, the write-port beats, 256 reads in flight, 256 write IDs,
128 write commands and 256 hazard entries, each over the memory round trips that it is held
for, by Little's law. A hazard entry is held for two round trips under SGD (row read and
write) and three under Adagrad, whose state read comes first. A case passes at 80% of its
bound. Figures are updates per 10^6 cycles.

.. list-table::
   :header-rows: 1

   * - Optimizer
     - Table
     - D
     - Pooling
     - Bound
     - Bound set by
     - Measured
     - Share of bound
     - Limit reached
   * - SGD
     - FP32
     - 64
     - sum
     - 245,210
     - row port beats
     - 248,484
     - 101.3%
     - the bound
   * - SGD
     - FP32
     - 64
     - weighted sum
     - 245,210
     - row port beats
     - 248,484
     - 101.3%
     - the bound
   * - SGD
     - FP32
     - 1,024
     - sum
     - 15,380
     - row port beats
     - 15,625
     - 101.6%
     - the bound
   * - SGD
     - FP32
     - 1,024
     - weighted sum
     - 15,380
     - row port beats
     - 15,625
     - 101.6%
     - the bound
   * - SGD
     - BF16
     - 64
     - sum
     - 320,000
     - hazard entries
     - 248,887
     - 77.8%
     - row path, 16 elements a cycle
   * - SGD
     - BF16
     - 64
     - weighted sum
     - 320,000
     - hazard entries
     - 248,887
     - 77.8%
     - row path, 16 elements a cycle
   * - SGD
     - BF16
     - 1,024
     - sum
     - 30,288
     - row port beats
     - 15,625
     - 51.6%
     - row path, 16 elements a cycle
   * - SGD
     - BF16
     - 1,024
     - weighted sum
     - 30,288
     - row port beats
     - 15,625
     - 51.6%
     - row path, 16 elements a cycle
   * - Adagrad
     - FP32
     - 64
     - sum
     - 160,000
     - write commands
     - 153,404
     - 95.9%
     - the bound
   * - Adagrad
     - FP32
     - 64
     - weighted sum
     - 160,000
     - write commands
     - 62,474
     - 39.0%
     - sum of squares, 4 elements a cycle
   * - Adagrad
     - FP32
     - 1,024
     - sum
     - 15,147
     - row port beats
     - 15,625
     - 103.2%
     - the bound
   * - Adagrad
     - FP32
     - 1,024
     - weighted sum
     - 15,147
     - row port beats
     - 3,906
     - 25.8%
     - sum of squares, 4 elements a cycle
   * - Adagrad
     - BF16
     - 64
     - sum
     - 160,000
     - write commands
     - 165,367
     - 103.4%
     - the bound
   * - Adagrad
     - BF16
     - 64
     - weighted sum
     - 160,000
     - write commands
     - 62,480
     - 39.1%
     - sum of squares, 4 elements a cycle
   * - Adagrad
     - BF16
     - 1,024
     - sum
     - 29,398
     - row port beats
     - 15,625
     - 53.1%
     - row path, 16 elements a cycle
   * - Adagrad
     - BF16
     - 1,024
     - weighted sum
     - 29,398
     - row port beats
     - 3,906
     - 13.3%
     - sum of squares, 4 elements a cycle

The "limit reached" column names the unit inside the block that sets the rate where the
bound is not reached, as worked out from the update unit's widths and queue depths. A rate a
few percent over a row-port bound comes from each bag's gradient read, which the bound counts
and which falls outside the measured window. Why BF16 Adagrad at D = 64 passes its
write-command bound by 3.4% has not been traced. The figures are from ``make test`` on the tree
with the hot-row cache in the build and disabled, its reset state. Every written burst is then
still snooped by the cache of each port before its write response is acted on.

Backward throughput has no target, and 9 of the 16 cases of ``bwd_rate_sgd`` and
``bwd_rate_adagrad`` stay below 80% of their bound (both tests are listed in
``dv/tests/known_issues.txt``). Three units inside the block set these rates. The row path
takes 16 elements a cycle, so a BF16 update of dimension D takes D/16 cycles. The write port
keeps 128 commands in flight, two AXI IDs each, so Adagrad's two writes an update over a
400-cycle response allow about 160,000 updates per 10^6 cycles. The ordered sum of squares
adds four elements a cycle, so a weighted-sum Adagrad update takes D/4 cycles. Updates of one
row run one after another, each a full memory round trip (two with Adagrad), because the
written row is read again from memory. Of two attempts to widen these units, 128 row
contexts and 128 claimed updates (from 64) were kept, and a sum of squares of eight elements
a cycle was taken back, because it raised the weighted-sum rate at D = 64 only from 62,512
to 79,252.

``bwd_queue_fill`` fills the issue credits, the row items, the row contexts and the pending
Adagrad updates to 128 and meets a claim, a read response and a stop while each is full. The
state words and the state writes reach 128 and meet a claim and a read response there, but
no stop. The state reads and the sum requests peak at 127 and 126, because they share the
128 issue credits and the 256 hazard entries with the queues around them. The test is listed
in ``dv/tests/known_issues.txt``.

Deep-bag runs
=============

``make deep-bag`` runs one bag of 2^24 indices at C = 16 (2^20 chunks) through the merge unit
testbench, and ``make deep-bag-top`` one bag of 2^24 indices at C = 4,096 through the smallest
build with a fixed 100-cycle memory. Both must complete with exact results. They stay out of
CI because their point is the length of the run (4.7 million cycles, about three processor
minutes, for ``make deep-bag``).

