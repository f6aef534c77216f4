============
Verification
============

Every top-level test is a Python scenario that builds a memory image and a test program for one
build, and runs them on the RTL in the top-level testbench. The reference model works out every
pooled row, completion record and updated table row from the same inputs, bit for bit, and the
testbench compares the block's output with it. Unit testbenches check the larger units alone,
bounded proofs check the ordering rules at small sizes, and mutants and planted bugs check that
the tests catch faults.

Test plan
=========

Reference model
---------------

The forward model (``dv/model/sls_model.py``) widens or dequantizes each row to FP32, pools each
bag chunk by chunk and combines the chunk results in the specified pairwise order. It works on
NumPy float32 arrays, with ``ml_dtypes`` for FP16 and BF16, and makes every NaN canonical.
``model_selfcheck`` compares it with SoftFloat and a scalar float32 loop. The backward model
(``dv/model/bwd_model.py``) applies SGD and row-wise Adagrad in batch order, running each
operation in SoftFloat on bit patterns in the specified order of roundings, and the
``backward_model`` unit test compares it with a scalar SoftFloat loop. Both checks run in
``make test``.

A scenario (``dv/model/scenario.py``) writes three files for each run: the memory image
(``mem.hex``), the test program of APB accesses, memory timing and checks (``program.txt``), and
the expected output stream and records (``expect.txt``). It also names the figures that the run
must report and the limit of each.

Testbench
---------

The top-level testbench (``dv/tb/tb_top.sv``) drives the APB port from the test program and
serves every AXI port from its own memory model. The memories return reads after a latency drawn
for each burst (100 to 600 cycles by default), in any order between IDs, with gaps in every
ready signal, and answer SLVERR on the address ranges that the program sets. The training
variant's write memory answers after its own drawn latency and keeps the written image. A run
fails on the first of these:

- a beat of the output stream or a completion record that differs from the model, or in the
  training variant a byte of memory that differs from the model's image once the jobs before
  the compare have completed;
- an assertion in the RTL, or in the protocol and ordering checkers bound into the merge unit,
  the splitter and every cache (``dv/tb/tb_binds.sv``);
- a write sequence of the update unit that breaks batch order for a row (``tb_write_log``);
- a cycle watchdog that the scenario sizes for its run;
- a reported figure that misses its limit, or is not reported.

The testbench asserts rst_ni at time 1, before the first rising edge at time 5, and releases it
after ten edges. It forces both flops of the reset synchronizer (``u_rst_sync``) high at time 0
and releases them just before it asserts rst_ni, because the simulator clears the block's flops
only when the synchronizer's output falls, and from a random start that output can already be
low. Gate-level runs start from X, where the fall from X clears the flops, and skip the force.
The reset checks are sampled at every clock edge of reset, from the first one.

In simulation the fill checker bound into every cache (``cur_cache_fill_props``) looks up each
memory beat in a log of the snoops completed since the beat's read left, where the proofs sweep
every line of every outstanding read. The proof of the 8-line cache compiles both forms and
checks that they agree on every memory beat (see Limits of the checks). A read that meets more
than 4,096 snoops fails ``a_log_depth`` rather than going unchecked.

Test groups
-----------

The unit tests run every testbench under ``dv/unit``. The top-level tests are defined in
``dv/tests/cases``, one file a group, each test with its builds, its seed and one line that says
what it checks (``make test TEST_ARGS=--list``). Most run on the default and reduced builds, and
the training tests on the default and reduced training builds (``train``, ``train_reduced``) or
on the reduced training build alone.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Group
     - What it checks
   * - Unit tests
     - The cache on three sizes, the hazard table (also on small tables where every index
       collides), the index unit's backward stream, the merge unit (a deep stack, then other lane
       and reducer counts), the write port, the reducer arithmetic and the reducer and unpack
       units at three lane counts, the training register block, the reorder buffer with update
       reads, and the update unit with its arithmetic, gradient buffer, row path, ordered sum and
       write merge, each against a model in its testbench.
   * - Datapath (``sum_*``, ``rob_same_parity``)
     - FP32 sum over bags of 0, 1, C and C + 1 indices, bags of many chunks, chunks beyond every
       reducer's slots, D of 1 to 1,024 at odd addresses and strides across 4 KB, padding,
       two rings, random jobs, and out-of-order returns into the reorder buffer.
   * - Formats (``fmt_*``, ``max_nan_inf_chunks``)
     - FP16, BF16, INT8 and INT4 rows at odd strides, weighted sum, mean and max with padding,
       BF16 and FP16 output with TKEEP, and NaN payloads, infinities, signed zeros and
       subnormals in every mode.
   * - FP8 (``fp8_*``)
     - E4M3 and E5M2 rows in every pooling mode and output format, every class of code, the
       dimensions and chunk sizes at their edges and the descriptor error of row format 7, then
       at system level cache hits, rings that mix formats, the shipped builds and memory timing.
   * - Ranges (``ranges.py``)
     - Address products past 16 bits, weights that answer 700 cycles after their indices, a
       sticky halt, and C = 32 to 2,048 with bags of C - 1, C and C + 1.
   * - Rings, errors and reset (``control.py``, ``errors.py``, ``late_reads.py``)
     - Registers and interrupts, descriptor, offset, index, weight, row and completion errors,
       both bounds policies with 64-bit indices, software abort, a full completion queue, and
       reset at chosen points and from a random state of every flop (``random_init``). The
       ``late_*`` tests end a job by an abort or an error while its offsets, index or weight
       reads are 600 cycles late, with 14 to 17 jobs on another ring behind it, and check that
       the record follows the job's last index-port read and that no read of the job follows
       the record.
   * - Ordering model cases (``models.py``)
     - The counterexamples of the ordering models, repeated at the top level (see the interface
       specification, Ordering inside the block).
   * - Build comparisons
     - The same jobs give identical output on the smallest and largest builds
       (``build_compare``, ``train_compare_builds``, ``bwd_compare_builds``) and on seven
       inference builds across the parameter range against the default build
       (``build_range``).
   * - Training forward (``train_*``, ``abort_points``)
     - Pooled rows written to memory in every format, under slow and failing write responses,
       at high and odd addresses, with aborts at a dozen points, and reset between AW and the
       last W beat. ``train_zeroed_write_error`` checks the record's zeroed bit after a write
       error with zeroed bags before, in and after the failed one, and ``train_write_stop`` the
       cycles from the failed row's last write response to the last later row.
   * - Backward (``bwd_*``, ``same_row_release``)
     - Update order per row, hazard entries shared and full, the parked store, mean counts,
       both bounds policies, read and write errors, software abort, reset, forward jobs between
       backward jobs, and an index looked up in its entry's release cycle. ``bwd_queue_fill``
       fills the update queues to their depth. The ``bwd_stop_*`` tests fail a row, state or
       gradient read and check from the ports that the failed row is not written, that no byte
       of a failed read beat is strobed (``bwd_stop_late_beat``, a later line of a 4 KB row),
       and how many cycles after the failing response row and state writes and reads still
       start.
   * - Hot-row cache (``cache_*``)
     - The same jobs with the cache absent, disabled, cold, warm and pinned, the counter
       identity, pin windows, no-allocate and invalidate-before-start jobs, commands and window
       writes under traffic, replacement order, snoops of the training variant's own writes, and
       reset under cache traffic (``cache_overlap_reset``).
   * - Performance
     - The stated targets and their variants, the round robin over a port's reducers, the port
       use of a three-reducer build, the backward rate and reads in flight, and the FP8 rate
       (``target1_e4m3``).
   * - Gate level (``gls_*``)
     - Forward, cache and backward jobs on the RTL, and on a netlist under ``make signoff-gls``
       (see Implementation, Netlist sign-off).
   * - Deep bag (outside CI)
     - One bag of 2^24 indices at C = 16 through the merge unit testbench (``make deep-bag``),
       and one at C = 4,096 through the smallest build with a fixed 100-cycle memory
       (``make deep-bag-top``). Both must complete with exact results, and both stay outside
       CI because of their length.

Targets and how they are measured
---------------------------------

The interface specification, Performance, states the targets, and the README, Measured results,
gives the present figures. The testbench measures each one as this table describes.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Target
     - Measured as
     - Tests
   * - Target 1, read-port beat slots
     - Row-port beats over all ports, counted in buckets of 256 cycles from the first row beat,
       over the middle 80% of the buckets, against the ports' cycles in them. With 64-bit
       indices and weights the index port's beats are counted the same way.
     - ``target_beat_slots``, ``target1_c64`` to ``target1_c4096``, ``target1_index64``,
       ``target1_index64_c256``, ``target1_cache``
   * - Target 2, long bag
     - Cycles from the doorbell write to the job's completion record, against
       1.2 x (row beats / 4) + 2,000, where the model counts the row beats.
     - ``target_long_bag``, ``target2_c16``, ``target2_cache``
   * - Target 3, idle latency
     - Cycles from the last row beat accepted to the first output beat. The training variant
       reports the cycles to its first AW, which has no target.
     - ``target_idle_latency``, ``target3_cache``, ``train_idle_latency``
   * - Cache targets
     - The target workloads on a table of 10^6 rows with the cache enabled, with the hit rate
       read from the cache's counters and required below 1%.
     - ``target1_cache``, ``target2_cache``, ``target3_cache``
   * - Hot workload
     - One Zipf job (exponent 1.05 over 10^6 FP16 rows of D = 64) with the cache disabled, then
       enabled, each from memory draws restarted from the test's seed, and the cycles compared.
     - ``cache_hot_zipf``
   * - FP8 rate
     - The target 1 workload with E4M3 rows, against the reducers' bound of 2 rows a cycle at
       D = 64 on the default build.
     - ``target1_e4m3``
   * - Backward rate
     - Updates per 10^6 cycles between a table's 10% and 90% write responses, against 80% of the
       bound below.
     - ``bwd_rate_sgd``, ``bwd_rate_adagrad``

Backward rate
-------------

``bwd_rate_sgd`` and ``bwd_rate_adagrad`` measure updates of distinct rows whose hazard entries
run through 0 to 255 in turn, on the default training build with reads and write responses of
400 cycles and bags of 64 indices. A case's bound is the lowest of the row-port beats, the
write-port beats, 256 reads in flight, 256 write IDs, 128 write commands and 256 hazard entries,
each over the memory round trips for which it is held, by Little's law. A hazard entry is held
for two round trips under SGD (row read and write) and three under Adagrad, whose state read
comes first. The backward rate has no target in the requirements, and both tests are listed in
``dv/tests/known_issues.txt``. The figures are from
``make test TEST_ARGS="--no-unit --only bwd_rate_sgd --only bwd_rate_adagrad"``, in updates per
10^6 cycles, with the cache in its reset state (disabled).

.. csv-table::
   :header: "Optimizer, table, D", "Bound, set by", "Sum, share of bound", "Weighted sum, share of bound", Limit below the bound

   "SGD, FP32, 64", "245,210, row-port beats", "248,484, 101.3%", "248,484, 101.3%", none
   "SGD, FP32, 1,024", "15,380, row-port beats", "15,625, 101.6%", "15,625, 101.6%", none
   "SGD, BF16, 64", "320,000, hazard entries", "248,887, 77.8%", "248,887, 77.8%", "row path, 16 elements a cycle"
   "SGD, BF16, 1,024", "30,288, row-port beats", "15,625, 51.6%", "15,625, 51.6%", "row path, 16 elements a cycle"
   "Adagrad, FP32, 64", "160,000, write commands", "153,404, 95.9%", "62,474, 39.0%", "sum of squares, 4 elements a cycle (weighted sum)"
   "Adagrad, FP32, 1,024", "15,147, row-port beats", "15,625, 103.2%", "3,906, 25.8%", "sum of squares, 4 elements a cycle (weighted sum)"
   "Adagrad, BF16, 64", "160,000, write commands", "165,367, 103.4%", "62,480, 39.1%", "sum of squares, 4 elements a cycle (weighted sum)"
   "Adagrad, BF16, 1,024", "29,398, row-port beats", "15,625, 53.1%", "3,906, 13.3%", "row path, 16 elements a cycle (sum), sum of squares (weighted sum)"

The last column names the unit inside the block that sets the rate, as worked out from the
update unit's widths and queue depths. The row path takes 16 elements a cycle, so a BF16 update
takes D/16 cycles. The write port keeps 128 commands in flight, two AXI IDs each, so Adagrad's
two writes an update over a 400-cycle response allow about 160,000 updates per 10^6 cycles. The
ordered sum of squares adds four elements a cycle, so a weighted-sum Adagrad update takes D/4
cycles. A rate a few percent over a row-port bound comes from each bag's gradient read, which
the bound counts and which falls outside the measured window. Why BF16 Adagrad at D = 64
passes its write-command bound by 3.4% has not been traced.

``bwd_queue_fill`` fills the issue credits, the row contexts and the pending Adagrad updates to
128 and meets a claim, a read response and a stop while each is full. The row items and the
state writes reach 128 and meet a claim and a read response there, but no stop. The state
values, the state reads and the sum requests peak at 127, 124 and 126, because they share the
128 issue credits and the 256 hazard entries with the queues around them.

Running the checks
==================

Each stage has its own make target, which the README lists under Running the checks, and CI
runs six of them (see Continuous integration). ``make lint`` runs Verilator ``-Wall`` and slang
on each of the 15 shipped builds, with every waiver and its reason in ``rtl/lint/waivers.vlt``.
It also reads the unit wrappers in ``syn/units`` that layout takes for the reduced and reduced
training builds and the three wrappers that no unit list names, in two groups by file list.
slang fails on any warning, and on the wrappers it also reports undriven outputs and unread
inputs. ``make elab`` checks each build and each of these wrappers
for latches, loops, and undriven and multiply driven nets, and leaves its log in
``build/elab_<build>.log`` or ``build/elab_unit_<unit>.log``. You can run the wrappers' part alone
with ``make lint-units`` and ``make elab-units``, one group with ``make lint-units-train_reduced``
and one wrapper with ``make elab-unit-rob``. ``make formal`` takes ``FORMAL_JOBS``, the tasks at
a time, and ``FORMAL_TASKS``, the tasks to run (for example ``"cache_small:fill
merge_order:cover"``). ``make mutants`` takes ``MUTANT_JOBS`` and ``MUTANT_UNITS``, the units
whose mutants run, and ``make planted`` takes ``PLANTED_IDS``. ``make planted``, the deep-bag
runs and ``make model`` stay outside CI.

``make test`` runs one simulation per usable core, longest first by the processor times in
``dv/tests/run_times.txt``, and compiles each build once into ``build/dv/cache``. Each
simulation ends at its testbench's cycle watchdog. A wall-clock limit of 30 minutes
(``CUR_WALL_LIMIT``, in seconds) only catches a stalled simulator, fails the run and stops every
process that it started. These options of ``TEST_ARGS`` are the ones you will use most:

::

  make test TEST_ARGS="--list"                                   # each test, its builds and checks
  make test TEST_ARGS="--no-unit --only sum_random_a"            # one test on each of its builds
  make test TEST_ARGS="--no-unit --only cache_hot_zipf --seed 4" # another seed
  make test TEST_ARGS="--no-unit --only fmt_rows --build reduced --jobs 1"
  make test TEST_ARGS="--outside-ci --only cache_overlap_reset_range"

The runner prints one ``PASS`` or ``FAIL`` line for each test, with its figures and times and, on
a failure, the first error line and the log. A top-level run keeps its inputs and its simulator log in
``build/dv/<test>.<build>/`` (``sim.log`` begins with the simulator command, so you can repeat
the run by hand), and a unit test its log in ``build/dv/unit/``. The runner ends with a line
``N passed, N failed``. A test listed in ``dv/tests/known_issues.txt`` runs and reports its
reason but does not count as failed.

Continuous integration
----------------------

``.ci/run`` installs the Python packages into ``build/venv`` and runs the lint, elab, test,
formal, coverage and mutant stages from one pool of jobs, one job a core. A stage runs as many
processes at a time as it holds jobs. The stages start in a fixed order whenever a job is free
(formal, coverage, mutants, lint, elab and last the tests), and each takes enough jobs to end by
the time at which all stages would end if the cores shared the work evenly, but no more than are
free. The test stage takes every free job, and each stage that ends hands its jobs to the tests
(``build/ci/test.jobs``, which ``dv/run_tests.py`` reads before each run), because the tests are
many short runs that can fill any core. The coverage stage builds its two simulations side by
side, so for the length of its builds it runs one process more than it holds.

When a stage ends, its log, its wall time and its processor time (user and system, of the stage
and every process that it waited for) are printed. The run ends with the processor time of every
stage and a line ``N passed, N failed`` that counts each test and each other stage. CI prints the
free disk and the available memory when it starts and after each stage, and a failed compile or
proof prints its own error lines. The test stage deletes a build's compiled images after its last
run (``CUR_DROP_IMAGES=1``), and each mutant's copy of the tree is removed once its verdict is in.

The simulator can mark an image in its cache for a slower form, after which every run of that
image takes about twice the processor time (Tools, Versions). After each run the
test runner deletes a group's images that carry the mark (``SIM_SLOW_MARK``), so that the group's
next run builds them again alone, and its log ends with the count of such groups.

The stage shares are sized by the processor times set in ``.ci/run``. Inside a stage the test
runs start longest first by ``dv/tests/run_times.txt``, and the mutants by
``dv/mutants/mutants_times.txt``. Refresh all three after a change that moves a stage's time by
much, the first with ``dv/run_tests.py --times-from-log build/ci/test.log`` and the second with
``MUTANT_TIMES_FROM=build/ci/mutants.log bash dv/mutants/run.sh``.

The run of the table was made on a fresh clone with an empty ``HOME``, pinned to two cores with
``taskset -c 0,1 /usr/bin/time -v bash .ci/run``, with no other heavy work on the machine. Each
stage's wall time and processor time are the figures that CI prints for it. The stages ran in
this order: coverage and formal from the start, mutants after coverage, lint after formal, elab
after mutants, and the tests on one job after elab and on two after lint.

.. csv-table::
   :header: Stage, Wall time, Processor time

   coverage, "1,009 s", "1,144 s"
   formal, "1,585 s", "1,452 s"
   mutants, 766 s, 464 s
   lint, 226 s, 216 s
   elab, 34 s, 34 s
   test, "1,871 s", "3,648 s in 298 runs"
   Whole run, 61 min 34 s, "7,059 s (6,840 s user, 219 s system), 175 passed, 0 failed"

The run before it, on a tree that differed only in the layout scripts and documents and in
which unit wrapper one lint run reads, took 41 min 17 s and 4,797 s of processor time. In this
run every stage took 1.3 to 1.7 times the processor time of that run, the formal stage 1.39
times, although none of its inputs changed. Most of the growth therefore lies with the machine
rather than the tree, and its cause was not found. The run stays within the 70 minutes, with
8 minutes to spare.

Coverage
========

``make coverage`` builds the default and training builds under Verilator with coverage, runs
the 45 top-level runs of ``dv/coverage/runs.txt`` on them, and merges the data. It fails if a run
fails or writes no data, if line or branch coverage of the RTL falls below 90%, or if a cover
point of the test plan is missed. The cover points are in ``dv/coverage/cover.sv``,
``cover_train.sv``, ``cover_cache.sv`` and ``cover_cache_internal.sv``.

``dv/coverage/select.py`` picked 44 of the runs from the data of all 149 runs on the default,
reduced and training builds (``make coverage COV_ALL=1``) as a cheap set that hits every one of
the 7,096 lines, branches and cover points that those runs hit. The header of ``runs.txt`` names
the command that wrote it, and you should write it again after adding tests.

Two exclusions apply, each with its reason in ``dv/coverage/exclusions.txt``. The code under
```ifndef SYNTHESIS`` holds assertions and their helpers, which are not part of the netlist,
and the constant function ``desc_keep`` of ``cur_regs`` runs only at elaboration. No cover point
is waived (``dv/coverage/cover_waivers.txt`` is empty), and the summary fails on a waiver of a
point that is hit or that the data does not hold.

The configuration file ``dv/coverage/coverage.vlt`` turns off line and branch coverage in the
testbench, the cover modules, the property files of ``formal/`` and the simulator's standard
package, because only the RTL's lines and branches count. The cover properties and covergroups
of the cover modules are still counted. The file takes about 17% of the counters out of the
inference model and 14% out of the training model, and the merged data holds the same RTL lines,
branches and cover points with the same hits as without it.

Both models are compiled at -Og (``COV_OPT`` and ``COV_OPT_TRAIN``), the code that runs once at
the start at -O0 and the simulator's runtime library at -O1. At -Og the training model compiled
in 163 s of processor time against 248 s at -O1, and its 13 runs took 179 s against 161 s. The
models keep ``--x-initial unique``, because ``random_init`` starts from random register values.
A compiler cache does not pay within one CI run, because the two models share no generated code
but the runtime library, which both builds compile at the same time. With ``COV_JOBS=2`` on two
cores, ``make coverage`` took 695 s of processor time, against 818 s with the settings before
the configuration file and -Og for the training model, in a pair of runs made back to back.

The summary is in ``build/cov/summary.txt`` and the missed points in ``build/cov/missed.txt``,
with a summary for each variant beside them. These figures are from the coverage stage of the
8-core CI run of this release:

.. csv-table::
   :header: Runs, Lines, Branches, Cover points

   "Merged, 45 runs", "99.2% (5,066 of 5,108)", "98.2% (1,909 of 1,944)", 203 of 203
   "Inference, 32 runs", "99.0% (3,405 of 3,440)", "96.7% (1,243 of 1,286)", 171 of 178
   "Training, 13 runs", "96.5% (4,886 of 5,064)", "94.5% (1,825 of 1,932)", 50 of 66

Formal proofs and models
========================

``make formal`` runs bounded proofs of merge ordering (``merge_order``, ``merge_deep``), split
credits (``split_credit``), hazard-table ownership (``hazard_own``) and the hot-row cache
(``cache_small`` at 8 lines, ``cache_victim`` at 256). Formal proofs describes each proof, its
sizes, assumptions and depths. Each task runs the engine that ended it soonest. The bounded
tasks run abc ``bmc3``, with CaDiCaL on eight of them, or ``smtbmc`` with Bitwuzla. The merge,
split and ``cache_small`` cover tasks run btormc on a model whose memories are mapped to
registers, and each of its traces is replayed in simulation and checked against the assumptions
before the task passes. The ``hazard_own`` and ``cache_victim`` covers run ``smtbmc``, with
Bitwuzla and Boolector. A cover that is not reached fails its task. A task that cannot run, or
ends without an answer, fails. On two cores (``FORMAL_JOBS=2``), ``make formal`` took 812 s of
processor time, against 936 s with the engines used before. Formal proofs, Engines and run time,
gives each task's figure.
Planted bugs on copies of the RTL, outside ``make formal``, fail ``cache_small fill``,
``cache_small snoop``, ``cache_victim fill`` and ``split_credit cover``, and the snoop bug was
run again on ``cache_small snoop`` after that task moved to CaDiCaL, where it still fails at
step 13. A fill
that ignores its line's drop mark passes ``cache_victim fill``, because no fill turns stale
within 14 cycles at 256 lines.

``make model`` runs the Murphi models of split and merge, the hazard table and the cache line
states, outside CI. Ordering models describes them, and each counterexample that led to a rule
is repeated by a top-level test.

Mutants and planted bugs
========================

``make mutants`` applies each one-line RTL fault of ``dv/mutants/mutants.tsv`` to a copy of the
tree and runs the test named in its row. A mutant is killed only by a check of its testbench,
which is a failed assertion, an ``$error`` or ``$fatal`` of the testbench (its compare with the
model included) or a cycle watchdog. The test stops at the first such line, and the verdict
names the check with its file and line. A mutant that does not compile is reported as not
built. A run stopped by the wall-clock limit or a signal, a simulator fault with no failed check
before it, a testbench that cannot open its input and a failure line that the script cannot read
are no kill. Such a mutant gets no verdict, and the stage fails.

Mutants m02 and m20 are proved equivalent to the design in every run, with synthesis and the
team's equivalence checker and again with Yosys, and count as equivalent only when both pass.
Mutant m22 is waived in ``dv/mutants/waivers.tsv``, because it changes only the cycle in which a
weighted chunk takes its slot and never a result or the order at a port. Mutant m63 is waived,
because it sets the default of a lookup that every job slot the index unit starts overrides, and
a proof of the module alone cannot use that. Rows m61 to m66 were drawn on the lines that this
release changed (``MUTANT_DRAW_SINCE``), and their test column names the test that reaches each
line. Each mutant's test log,
the outcome of each simulation and the first 5,000 lines of each failing simulation's log are
kept in ``build/mutants/results``. Tools, Mutants, gives the forms of failure line that are read
and the settings of the proof.

The script reads the simulation logs every 2 s, and also 0.1 s after a simulation has marked a
failure line, then at doubling gaps until the kill has been read. A killed test therefore stops
within a fraction of a second of its kill. The rows start longest first by
``dv/mutants/mutants_times.txt``, which gives each row's seconds to its kill or proof.

Most of the stage's processor time goes to the three tests that run to their cycle watchdog
(m56, m49 and m07). The simulator builds its image as a run goes, so every mutant builds its own,
and a test killed early builds only part of it. The two proofs take about 25 s and 12 s. With
``MUTANT_JOBS=1`` on one core, the stage took 266 s of processor time, against 308 s before the
early stop, counting also the simulations that lose their parent when a test is stopped at its
kill.

``make planted`` applies the 14 planted bugs of ``dv/mutants/planted.tsv`` to copies of the tree
and runs each against the test named in its row. They are deliberate test bugs, never applied to
the product, and the table's header says what each one does. All 14 are killed. p01, p03, p04,
p05, p07 and p08 are caught first by an assertion (``a_one_update``, ``a_stale_not_valid``,
``a_victim_free``, ``a_free_count``, ``a_r_last_at_len`` and ``a_row_bytes_arrive``), p02, p10
and p14 by the write log, p06, p09, p11 and p12 by the output compare, and p13 by a hit count.
p06 changes only the order in which a bag's chunk sums are added (by 1 to 15 ulps), so it shows
that the output compare is bit-exact.

Limits of the checks
====================

The README, Known issues, lists the failing tests and the limits of the block and of the checks
as a whole. These are the limits of the testbench, the checkers and the scripts:

- The coverage simulator counts no taken arm of an ``if (...) return`` in a function, so
  ``cur_unpack`` stays at 86.7% of its branches under ``make coverage``, with nine such arms in
  the FP8 widening functions and four in the FP16 and integer ones. The FP8 cover points show
  every code class of both formats widened.
- Verilator lints the unit wrappers of one file list in one run, so it reports a package
  parameter as unused only if no wrapper of the group reads it, where a wrapper linted alone
  would report it.
- ``dv/coverage/runs.txt`` was selected before the FP8 formats, and ``fp8_code_classes`` was
  added to it by hand for the FP8 cover points. A full coverage run and a new selection have not
  been made since.
- On builds of more than one port, ``fp8_cache_hits`` bounds the hits of its table of 100-byte
  rows and checks only that no read whose lines its own port filled reaches memory, because the
  port that reads a row is not specified. On the reduced build it counts every hit exactly.
- The four mutants of the FP8 lines of ``cur_unpack`` (m57 to m60) are all in control logic,
  because the mutant script's classifier finds no data line among the changed lines, and all four
  are killed by the unpack unit testbench alone.
- The backward reference model takes the position of a read error to be the first position
  whose access lies in the failed beat, and it does not model updates that wait behind a busy
  row and are dropped at a stop without their reads. ``bwd_queue_fill`` checks the error
  position of a failed state line only to that line's 16 positions, under a mask of the
  record.
- The stop tests see the block only at its ports. ``train_write_stop`` holds builds with a cache
  to 32 cycles from the failed row's last write response, because the end of a burst's snoop,
  from which the specification counts, is not visible there.
- The cache unit testbench cannot see line state, so in random traffic a hit lost to a spurious
  miss passes unseen there.
- On builds of more than one port, ``cache_pin_window`` checks only the lines that its first
  phase read, ``cache_no_alloc`` bounds the no-allocate job's hits, the stale half of
  ``cache_invalidate_start`` accepts the old or the new row, and ``cache_overlap_reset`` checks
  for each line and port that no pinned line is read again instead of exact hit counts, because
  the port that reads a row is not specified.
- The row memories take a beat's data when the beat goes out, unless a test has them take it
  when the AR is accepted, which only ``cache_train_snoop_backward`` and
  ``cache_train_snoop_forward`` do. With data taken at the beat, no fill can be older than a
  write snooped before its line was looked up, so the other tests cannot show a stale fill of a
  miss sent before its lookup ended.
- ``cache_train_snoop_forward`` counts a read whose line was written during its lookup only
  where a write falls in the ARLEN + 7 cycles before the read's AR, because nothing at the ports
  shows that a lookup is still running after its AR. Most reads of its first four rounds miss at
  their first line, so its count (84 on ``train``, 24 on ``train_reduced`` at its CI seed, at
  least 10 required) comes almost all from its hot-row round.
- In the inference variant memory does not change while jobs run, so a line that a fault leaves
  valid or pinned shows only where a test counts hits or pin overflows exactly.
  ``cache_flash_clear`` does so on every build, and ``cache_fast_memory`` and ``gls_cache`` only
  on one-port builds.
- The testbench injects SLVERR by address range for as long as the range is set, so the cases of
  an error on another read's beat of a pending line, beside the owner's OKAY beat, are tested
  only in the cache unit testbench.
- The memories pick the next due burst of a port at random, so the two jobs of
  ``cache_hot_zipf`` see different return orders, and their difference varies by about 100
  cycles (0.7%) from seed to seed. A single run cannot resolve a change of less than about 1%.
- A flop left without its reset fails the random-state tests only from starts that set it, so the
  three CI starts of ``random_init`` (seeds 3, 4 and 6) miss such a flop about once in eight. The
  force of the reset synchronizer names the instance ``u_rst_sync`` and its register ``sync_q``
  in both tops, and the coverage build warns of a second driver on that register.
- ``same_row_release`` infers the lookup cycle of an update from port timing
  (``dv/tb/tb_release_probe.sv``), because the lookup does not show at the ports. It reaches an
  update looked up in its entry's release cycle in one job of an 11-job sweep that covers 5 cycles
  on either side of the release at the test's fixed latencies. A latency change of more than 5
  cycles in the update unit or the cache moves the case out of the sweep, and the test then
  fails, as a sweep that stops short of the release or starts past it does. The test's older
  sweep of bag 1's gradient row delay cannot reach the case, because bag 0's row read returns
  behind bag 1's gradient row on port 0.
- The fill checker's two forms are proved to agree on every memory beat only to 11 cycles from
  reset in the 8-line cache (``cache_small log``), which holds the first stale beats but not the
  16 cycles of the fill proof, because deeper runs did not finish a step in several minutes.
- A trial form of the fill checker that cleared its log entries in a loop gave a wrong model
  under the Yosys SystemVerilog reader, which was not looked into. The committed checker has no
  such loop.
- The cover task of the 256-line cache stays on ``smtbmc`` (with Boolector), because btormc gave a
  trace there that broke the assumptions.
- The cover points of ``dv/coverage/cover_cache_internal.sv`` follow only the sets that a cycle
  writes, and every set after an invalidate or unpin, so a fault that changes a line that the
  cycle does not name shows there only after the next command. A full sweep gave the same counts
  in every run compared, and a fault that clears the next set's pinned bits made them differ.
- No cover point counts a reset while cache reads are in flight, although
  ``cache_overlap_reset`` makes one in every run.
- ``rtl/post/cur_post.sv`` stays at 88.8% of its branches, because the coverage simulator counts
  no hit on the early returns of the FP16 and BF16 conversions whose values the tests produce.
  This was not looked into further, and no exclusion was added.
- slang cannot read ``dv/coverage/cover_cache.sv``, because it does not resolve the bind's type
  parameters, so that file is checked by the coverage simulator alone.
- In the CI log a Verilator lint report follows whichever build ended last, not the build named
  on the line above it, because the builds are linted side by side.
- The mutant script tells a testbench's set-up failure from a failed check by a fixed list of the
  present testbenches' messages, so a new set-up message counts as a kill until it is added to
  the list.
- The mutant script's classifier finds no data line in the cache, so the cache's four mutants
  are all in control logic.
- Mutant m25 is killed only by ``weight_read_error``, because no other test reaches the state
  where the index unit's check of its registered ready report fails.
- The update data testbench stops on an access through a null handle in ``check_gline`` when
  mutant m37 corrupts the slot of a G line. m37 is still killed, because ``a_free_offered`` fires
  first.
- The mutant equivalence proofs have a budget of 600 s each and take 3 to 5 minutes on one
  thread of a loaded machine, so a much busier machine could end one without an answer, which
  fails the mutant stage.
- ``sum_random_a`` on the reduced build does not catch planted bug p06, which ``sum_many_chunks``
  catches. Why the random test misses it was not looked into.
- p04, p05, p07 and p08 are caught first by assertions inside the design, so they do not show
  whether the output compare alone would catch them.
- One of three runs of the Murphi model took 393 s on a loaded machine, over the five minutes
  that the model is sized for, because it explores 1,477,371 states.
- One run of ``.ci/run`` on another machine failed after 796 s, where the coverage stage's compile
  of the default build stopped with an error whose own message was not kept. Two local runs of
  the same tree passed, and a compile on a nearly full disk ends with the same lines, so a full
  disk is the likelier cause, but memory exhaustion is not ruled out. CI now prints the
  compiler's error lines with the free disk and memory.
