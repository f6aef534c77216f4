# Curassow-SLS

Curassow-SLS is an embedding-bag gather and reduction engine in SystemVerilog. It reads
embedding rows through up to four 512-bit AXI4 read ports, reduces each bag of indices into
one pooled row on a set of FP32 reducers, and combines the reducers' chunk results in a fixed
pairwise order. Every pooled row is bit-identical for a given job and chunk size, whatever the
build, the load or the memory timing. The inference variant (`cur_sls_infer`) streams the
pooled rows in bag order on a 512-bit AXI4-Stream port. The training variant
(`cur_sls_train`) writes them to memory through a 512-bit AXI4 write port and also runs
backward jobs, which update FP32 or BF16 tables with SGD or row-wise Adagrad.

```
   APB4 ----->+---------+-----> irq[3:0]
              |  regs   |
              +---------+
  descriptor    |     ^  descriptors,
  reads, job    |     |  completion
  starts and    |     |  responses
  records       v     |
              +---------+<----> 128-bit AXI4: descriptors, completions,
              |   idx   |       offsets, indices, weights
              +---------+--------------------------------------+
                |     ^                                        | index quads
    bag lengths v     | fetches, grants                        v
              +---------+                              +-------------+
              |  split  |                              |  gather[p]  |
              +---------+                              +-------------+
                   | admissions                        |   rob[p]    |<--> cache[p] <--> P x 512-bit
                   |                                   +-------------+      AR, R        AXI4 read
                   |                                          | rows in issue order
                   |                           +--------------+--------------+
                   |                           v                             v
                   |                    +-------------+               +-------------+
                   |                    |  unpack[r]  |      ...      |  unpack[r'] |
                   |                    |  reduce[r]  |               |  reduce[r'] |
                   v                    +-------------+               +-------------+
              +---------+  chunk partials      |                             |
              |  merge  |<---------------------+-----------------------------+
              +---------+
                   | pooled rows in bag order
              +---------+      +---------+
              |  post   |----->|   out   |----> AXI4-Stream, or AXI4 write (training)
              +---------+      +---------+
                                    ^
              +---------+   writes  |
              | update  |-----------+
              +---------+
                   ^ backward index positions from idx, reads through rob[0] (training)
```

Each row port's hot-row cache sits between its reorder buffer and the port. It answers reads
of the lines it holds and passes every other read to memory unchanged. The training variant's
write port sends every written burst to all caches as a snoop before it acts on the write
response. A build without cache lines wires the port straight through.

## Features

- Four descriptor rings in memory with doorbells, in-order completion queues, error records,
  one interrupt and one software abort per ring, behind an APB4 register block
  (`sw/cur_sls_regs.h`) that also holds the hot-row cache's control, command, pin window and
  counter registers.
- Tables at any base, row count and byte stride, dimension 1 to 1,024, 32- or 64-bit offsets
  and indices, optional FP32 per-sample weights, a padding index, and a per-job bounds policy
  (zero the row and flag it, or abort the job).
- Rows in FP32, FP16 and BF16, and row-wise INT8 and INT4 with a trailing FP16 scale and
  bias. Sum, weighted sum, mean and max pooling. Output in FP32, BF16
  or FP16 with round to nearest even and canonical NaNs.
- Bags cut into chunks of C = 16 to 4,096 indices, spread over the reducers with the least
  outstanding work, and combined pairwise level by level in chunk order.
- Training variant: pooled rows written at output base + bag x output stride at any byte
  alignment, and backward jobs that apply SGD or row-wise Adagrad to FP32 or BF16 tables in
  batch order. A 256-entry row-hazard table with a 64-place parked store keeps updates of one
  row in batch order while other rows proceed, and the Adagrad sum, square root and divide
  follow the specified order of roundings.
- Hot-row cache (version 1.1): a four-way read cache of 64-byte lines on each row port
  (1,024 lines, 64 KB, in the default build), which answers reads of lines it holds without
  a memory read and passes every other read to memory unchanged. Four pin windows keep the
  hottest rows resident, a descriptor bit stops a job from allocating, and another
  invalidates every cache before its job starts. Each port counts lines looked up, beats hit
  and pin overflows. The training variant's own writes are snooped at their write response,
  and results are specified to be the same with the cache absent, disabled, cold or warm.
- Build parameters: 1, 2 or 4 read ports, 2 to 16 reducers, 8, 16 or 32 lanes, 32 to 256
  reads in flight per port, 2 to 8 jobs in flight, and no cache or 256 to 4,096 cache lines
  per port. The shipped builds are the default, reduced, smallest and largest builds of each
  variant (`syn/builds`), and seven more inference builds across the range are linted,
  elaborated and compared with the default build.

The interface specification, the design review, the ordering models and the formal proofs
are in `doc/`.

## Running the checks

```
make lint     # Verilator -Wall and slang on each shipped build
make test     # unit and top-level tests against the reference model
make elab     # latches, loops, undriven and multiply driven nets
make formal   # bounded proofs of merge ordering, split credits and hazard-table ownership
make coverage # line, branch and cover point coverage under Verilator
make mutants  # the one-line RTL faults of dv/mutants/mutants.tsv, each on a copy
make planted  # deliberate test bugs of dv/mutants/planted.tsv, each on a copy (outside CI)
make synth    # synthesis of the default build at the stated clock (outside CI)
make signoff  # equivalence and gate-level run of one netlist (outside CI)
make pnr      # synthesis, layout and equivalence of each unit of the reduced build (outside CI)
make deep-bag # one bag of 2^24 indices through the merge unit testbench (outside CI)
make deep-bag-top # one bag of 2^24 indices at C = 4,096 through the smallest build (outside CI)
make model    # Murphi ordering models (outside CI)
```

`make test` is the test command. It runs the unit scripts and top-level tests together,
longest first by `dv/tests/run_times.txt`, one simulation per usable core, and compiles each
build once into `build/dv/cache`. Each simulation ends at its testbench's cycle watchdog, and a
wall-clock limit of 30 minutes (`CUR_WALL_LIMIT`) only catches a stalled simulator and fails
the run. `make deep-bag` stays out of CI because its point is the length of the run
(4.7 million cycles, about three processor minutes).

`.ci/run` installs the Python packages into `build/venv`,
runs lint, elab, test, formal, coverage and mutants side by side, each on a share of the
cores, and ends with a line
`N passed, N failed`. Tests listed in `dv/tests/known_issues.txt` run and report but do not
fail CI. The tools that run each
step, and their versions, are listed in `tools/`.

| Cores | Wall time | Processor time (user and system) | Command |
|---|---|---|---|
| 8 | 14 min 14 s | 87 min (5,012 s user, 202 s system) | `/usr/bin/time -v bash .ci/run` |
| 2 | 45 min 25 s | 89 min (5,134 s user, 207 s system) | `taskset -c 0,1 /usr/bin/time -v bash .ci/run` |

Both were measured on a fresh clone with an empty `HOME`, on the tree of release 1.0, before
the hot-row cache. The 2-core run lacked only the cycle watchdog of the three update
arithmetic testbenches. Both ended with 111 passed, 0 failed. The cache made every simulation
of a build with cache lines slower, even with the cache disabled (see Hot-row cache line
state for the time after the line state was reworked), and adds 15 top-level tests,
a unit test, three proof tasks and four coverage runs. No complete run of `.ci/run` on this
tree has been timed to its end. One run on 8 cores, started on a fresh clone with an empty
`HOME` while synthesis and other simulations loaded the machine, finished lint and elaboration
after 18 minutes, the tests and proofs after 68 minutes and coverage after 80 minutes. The
coverage stage now runs three simulations at a time on 8 cores.

The coverage builds are compiled at -O1 (`COV_OPT` of `dv/coverage/run.sh`), where they were
compiled at -O0 before. Three long coverage runs on the default build (`target2_c16`,
`cache_counter_identity` and `cache_pin_window`), with the compile of that build, took these
processor times (user and system):

| `COV_OPT` | Compile and the rest | The three runs | Total |
|---|---|---|---|
| -O0 | 348 s | 889 s | 1,237 s |
| -O1 | 642 s | 216 s | 858 s |
| -O2 | 1,558 s | 257 s | 1,815 s |

Each total is from `COV_OPT=-O1 COV_RUNS=list COV_JOBS=2 /usr/bin/time bash dv/coverage/run.sh`
with the three runs in the list, and each run's time is from its simulator's closing line. The
code that runs once at the start was compiled at -O0 in all three. The machine carried a load
of 20 to 40 on 8 cores, so these times are higher than on an idle machine, and `target2_c16`
took 656 s at -O0 against the 303 s that `runs.txt` gives. At -O0 that run was stopped by the
wall-clock limit, and its time was read from its own log after it ended.

On two cores every stage of `.ci/run` got one job, so the test stage ran its simulations one at
a time and could end alone on one core while the other idled. The tests and the mutants now
run two at a time there. The simulator options of the test stage were measured on one test,
and none of them was taken (see `tools/`). No run of `.ci/run` was timed after these changes.

`make coverage` runs the 37 top-level runs listed in `dv/coverage/runs.txt`, on the default
and training builds. `dv/coverage/select.py` picked them from the coverage data of all 114
runs on the default, reduced and training builds (`make coverage COV_ALL=1`), as a cheap set
that hits every line, branch and cover point that all of them hit. The other runs add only
run time, and the coverage figures below are the same for both.

`make planted` applies the deliberate test bugs of `dv/mutants/planted.tsv` to copies of the
tree and runs each against `bwd_same_row_late_response`. Both release a hazard entry at the
last W beat of its row instead of at the write response, and the second also drops the two
assertions that would catch it inside the update unit. The testbench's write memories make
written data visible at the write response, or at a random cycle between the last W beat and
it, so a read that overtakes the response reads the old row. The second bug was caught by the
memory image comparison and by the write log, and with data made visible at W it was caught
by the write log alone.

## Measured results

Figures from `make test` on the default build unless named otherwise. Each row names the
test or make target that measured it.

| Requirement | Target | Measured | Test |
|---|---|---|---|
| Target 1: FP16 rows, D = 64, bags of 1 to 160, 400-cycle memory, C = 16 | at least 90% of read-port beat slots | 94% | `target_beat_slots` |
| Target 1 workload at C = 64, 256, 1,024 and 4,096 | at least 90% | 99%, 99%, 99%, 99% | `target1_c64`, `target1_c256`, `target1_c1024`, `target1_c4096` |
| Target 1 workload with 64-bit indices and FP32 weights, C = 16 and 256 | at least 90% of index-port beat slots | 100%, 100% | `target1_index64`, `target1_index64_c256` |
| Target 2: 2,048 bags of 1 to 40 plus one of 65,536, C = 256 | at most 1.2 x (row beats / 4) + 2,000 = 131,585 cycles | 110,232 cycles | `target_long_bag` |
| Target 2 workload at C = 16 | at most 130,240 cycles | 109,086 cycles | `target2_c16` |
| Target 3: idle engine, one-row bag, D = 64, FP32 output | at most 40 cycles | 32 cycles | `target_idle_latency` |
| Training variant, the same case to the first AW of the pooled row | no target | 36 cycles | `train_idle_latency` |
| Round-robin over a port's reducers, one reducer with two thirds of the chunks | at least 90% | 98% (reduced build 97%) | `round_robin_ports` |
| Three reducers and four ports, one-beat FP32 rows, 800-cycle memory: reads on each port | at least 7,541 of 60,335 | 11,211, 18,997, 18,891, 11,236 | `three_reducer_ports` |
| The same run: read-port beat slots against 32% allowed by each reducer's ports | at least 25% | 25% | `three_reducer_ports` |
| Backward read-modify-writes in flight, distinct rows, 400-cycle memory | at least 64 | 154 | `bwd_inflight` |
| Target 1 with the hot-row cache enabled, a table of 10^6 rows | at least 90%, hit rate below 1% | 94%, hit rate under 0.1% | `target1_cache` |
| Target 2 with the cache enabled, a table of 10^6 rows | at most 131,784 cycles, hit rate below 1% | 110,348 cycles, hit rate under 0.1% | `target2_cache` |
| Target 3 with the cache enabled | at most 40 cycles | 32 cycles | `target3_cache` |
| Hot workload: FP16 rows of D = 64, Zipf exponent 1.05 over 10^6 rows, 400-cycle memory | no more cycles with the cache than without | 15,320 against 15,116 cycles (missed by 1.3%), 38% of row beats hit, 18,872 memory beats saved | `cache_hot_zipf` |
| Pin window over three quarters of the cache under a uniform stream | no memory read of a window line after its row is filled | none of 2,100 (default) and 192 (reduced build) pinned lines read again | `cache_pin_window` |
| One bag of 2^24 indices at C = 16 (2^20 chunks) through the merge unit | completes, exact | 4,719,089 cycles | `make deep-bag` |
| One bag of 2^24 indices at C = 4,096 through the smallest build, fixed 100-cycle memory | completes, exact | 55,575,078 cycles (66 minutes of simulation) | `make deep-bag-top` |
| Line and branch coverage of the RTL, the runs of `dv/coverage/runs.txt` on the default and training builds | 90% each | 99.2% lines, 98.5% branches, 144 of 144 cover points (inference 119, training 25) | `make coverage` |

### Synthesis

`make synth` synthesizes one shipped build at the ASAP7 slow corner and times it against the
synthesis tool's estimate of the layout (wires, clock tree and port buffers). It passes only
where that estimate meets the clock.

| Build | Tree | Cells | Registers | Clock of 1,739 ps (575 MHz) | Command |
|---|---|---|---|---|---|
| Default inference | this tree, with the cache | 2,614,208 | 468,629 | met with 12 ps to spare | `make synth` |
| Default training | release 1.0 | 2,879,159 | 521,010 | met with 28 ps to spare | `make synth SYNTH_TOP=cur_build_train_default` |
| Reduced inference | before the cache was placed in the builds | 518,933 | 105,609 | met with 6 ps to spare | `make synth SYNTH_TOP=cur_build_reduced` |
| Reduced training | before the cache was placed in the builds | 1,138,195 | 237,628 | met with 43 ps to spare | `make synth SYNTH_TOP=cur_build_train_reduced` |

The default inference build's latest path now runs from the weight copy of an unpack unit into
its weight multiplier (`g_reducer[3].u_unpack`). Two RTL changes came before this figure. The FP
adder takes its far-path normalizing shift from a compare of the two aligned operands instead
of the top bit of their difference, and the near-path exponent from one subtraction of the
leading zero count, so the count and the carry chain no longer feed the exponent register in
series. This cured a miss of 12 ps in the reduced build's unpack unit, and two million random
operand pairs, weighted to subnormal, infinite and near-cancelling cases, gave the same sums
from the old and the new adder. The gather unit adds the table base to the row product in
32-bit halves over three stages, with the carry last, where it made one 64-bit add before and
missed the clock by 5 ps in the default build. The stage count, and so the latency, is the same.

Synthesis results vary from run to run. On the tree with the cache and the old gather stage,
the default inference build missed by 132 ps in the splitter's grant logic
(`u_split.u_grant.g2_log2_group_q` to `quarter_base_q`), a free-slot search followed by a chain
of least-work compares, and that path is not among the latest after the gather change, although
the splitter did not change. The default training build and the reduced builds have not been
synthesized with the cache, because their runs would not have ended in the time left. The
update unit still adds the table base to its row product in one 64-bit add (`row_addr_q`),
the pattern that the gather unit missed with. No synthesis warning is reported.

### Hot-row cache line state

The line state of each cache (`cur_cache_state`) holds four bits a line (valid, pending, drop
and pinned) and three pseudo-LRU bits a set. In each cycle it works out and writes only the
lines that the cycle names: the allocated line, the filled line and the snooped ways of one set.
Each of them takes in every other event of the cycle on the same line, so two writes of one line
agree. Only the invalidate and unpin commands, and clearing the enable, act on every line at
once.

The hits waiting to read each line are not counted per line. The line state keeps the set and
way of every queued hit in a ring of 64 entries in hit order, and a way is busy while a live
entry names it. The hit queue's credits hold at most 64 hits at once, so 64 compares with the
looked-up set cost far less than a counter and its adder on each of 1,024 lines. Releases come
in hit order, so each one retires the oldest entry (`a_release_counted`). The lookup sees an
entry from the cycle after its hit's commit, as it saw the count, and adds the last commit
itself.

| Array | Bits at 256, 1,024 and 4,096 lines | Held in | Reason |
|---|---|---|---|
| valid, pending, drop, pinned | 256, 1,024 and 4,096 each | flops | the commands clear every line in one cycle, and the lookup reads a set in the cycle it asks |
| pseudo-LRU | 192, 768 and 3,072 | flops | the lookup reads a set in the cycle it asks |
| lines of queued hits | 512, 640 and 768 | flops | every entry is compared with the looked-up set at once |

No array of the line state is over 4,096 bits, so none goes behind the RAM wrappers.

The table gives the cache before and after this change. Cells and registers come from the
FLOW-040 line of the synthesis log (`build/pnr/cur_unit_<unit>/synth/synth.log`). The test
`sum_random_a` runs the default build with the cache disabled. Its simulation image was compiled
by an earlier run, so the times hold the simulation and the reference model. Its times were
taken on a machine loaded by other work (a load average of 33 to 40 on 8 cores), so each pair
was run back to back. On a quiet machine the run took 32.2 s and 38.0 s of processor time before
the change, and it has not been timed on a quiet machine after it.

| Measure | Before | After | Command |
|---|---|---|---|
| Cache of the reduced build, 256 lines: cells, registers | 139,995, 38,973 | 125,925, 37,769 | `make pnr-synth PNR_UNIT=cache` |
| Cache of the default build, 1,024 lines: cells, registers | 87,814, 21,096 | 75,761, 14,644 | `make pnr-synth PNR_UNIT=cache_default` |
| `sum_random_a`, default build, cache disabled: wall time, median of five pairs (range) | 140.6 s (86.4 to 240.8) | 49.7 s (36.5 to 218.2) | `/usr/bin/time -v build/venv/bin/python dv/run_tests.py --no-unit --only sum_random_a --build default --jobs 1` |
| The same: processor time (user and system), median of five pairs (range) | 83.7 s (47.1 to 87.2) | 34.9 s (21.7 to 46.7) | as above |

The clock of 1,739 ps is met before and after, with 4 and 5 ps to spare in the reduced build and
27 and 37 ps in the default build. The latest paths of both builds ran into the queued-hit
counts before. The default build's now runs in the data path's decision queue, and the reduced
build's into the pinned bits of an allocated line. The cache of the default build is synthesized
from `syn/units/cur_unit_cache_default.sv`, which is not laid out.

### Backward rate

`bwd_rate_sgd` and `bwd_rate_adagrad` measure distinct-row updates on the default training
build with reads and write responses of 400 cycles and bags of 64 indices. Each case's bound is
the lowest of the row-port beats, the write-port beats, 256 reads in flight, 256 write IDs,
128 write commands and 256 hazard entries, each over the memory round trips that it is held
for, by Little's law. A hazard entry is held for two round trips under SGD (row read and
write) and three under Adagrad, whose state read comes first. A case passes at 80% of its
bound. Figures are updates per 10^6 cycles.

| Optimizer | Table | D | Pooling | Bound | Bound set by | Measured | Share of bound | Limit reached |
|---|---|---|---|---|---|---|---|---|
| SGD | FP32 | 64 | sum | 245,210 | row port beats | 248,484 | 101.3% | the bound |
| SGD | FP32 | 64 | weighted sum | 245,210 | row port beats | 248,484 | 101.3% | the bound |
| SGD | FP32 | 1,024 | sum | 15,380 | row port beats | 15,625 | 101.6% | the bound |
| SGD | FP32 | 1,024 | weighted sum | 15,380 | row port beats | 15,625 | 101.6% | the bound |
| SGD | BF16 | 64 | sum | 320,000 | hazard entries | 248,887 | 77.8% | row path, 16 elements a cycle |
| SGD | BF16 | 64 | weighted sum | 320,000 | hazard entries | 248,887 | 77.8% | row path, 16 elements a cycle |
| SGD | BF16 | 1,024 | sum | 30,288 | row port beats | 15,625 | 51.6% | row path, 16 elements a cycle |
| SGD | BF16 | 1,024 | weighted sum | 30,288 | row port beats | 15,625 | 51.6% | row path, 16 elements a cycle |
| Adagrad | FP32 | 64 | sum | 160,000 | write commands | 153,404 | 95.9% | the bound |
| Adagrad | FP32 | 64 | weighted sum | 160,000 | write commands | 62,474 | 39.0% | sum of squares, 4 elements a cycle |
| Adagrad | FP32 | 1,024 | sum | 15,147 | row port beats | 15,625 | 103.2% | the bound |
| Adagrad | FP32 | 1,024 | weighted sum | 15,147 | row port beats | 3,906 | 25.8% | sum of squares, 4 elements a cycle |
| Adagrad | BF16 | 64 | sum | 160,000 | write commands | 165,367 | 103.4% | the bound |
| Adagrad | BF16 | 64 | weighted sum | 160,000 | write commands | 62,480 | 39.1% | sum of squares, 4 elements a cycle |
| Adagrad | BF16 | 1,024 | sum | 29,398 | row port beats | 15,625 | 53.1% | row path, 16 elements a cycle |
| Adagrad | BF16 | 1,024 | weighted sum | 29,398 | row port beats | 3,906 | 13.3% | sum of squares, 4 elements a cycle |

The "limit reached" column names the unit inside the block that sets the rate where the
bound is not reached, as worked out from the update unit's widths and queue depths. A rate a
few percent over a row-port bound comes from each bag's gradient read, which the bound counts
and which falls outside the measured window. Why BF16 Adagrad at D = 64 passes its
write-command bound by 3.4% has not been traced. The figures are from `make test` on the tree
with the hot-row cache in the build and disabled, its reset state. Every written burst is then
still snooped by the cache of each port before its write response is acted on.

## Layout

`make pnr` lays out every unit of the reduced inference build on ASAP7, one unit at a time, and
`make pnr PNR_BUILD=train_reduced` does the same for the reduced training build. Each unit is
synthesized alone from the same sources as its build, placed and routed by the stock OpenROAD
flow scripts with the team's router in place of OpenROAD, and its routed netlist is then proved
equal to its RTL. A unit that fails does not stop the others, and the run ends with the report.
The tools, and the make variables that choose the unit and the output folder, are described in
`tools/README.rst`. The layout reads one configuration, `syn/pnr/config.mk`, and the
constraints of synthesis, `syn/constraints.sdc`, and both keep to OpenROAD's own commands and
variables.

```
make pnr                              # every unit of the reduced inference build
make pnr PNR_BUILD=train_reduced      # every unit of the reduced training build
make pnr-unit PNR_UNIT=rob            # one unit: synthesis, layout and equivalence
make pnr-report                       # the table of every unit of PNR_BUILD, from the last runs
```

Every unit takes the configuration struct as a parameter, and most also take their interface
types, so each unit is synthesized from a small wrapper in `syn/units/` that sets them as the
build does. `cur_unit_<unit>.sv` holds a unit of the reduced build (`CfgReduced`) and
`cur_unit_train_<unit>.sv` one of the reduced training build (`CfgTrainingReduced`). The
wrappers add no logic.

| Unit | RTL | In the build |
|---|---|---|
| `glue` | `cur_rst_sync` and one `cur_row_arb` per reducer | once |
| `regs`, `train_regs` | `cur_regs` | once |
| `idx`, `train_idx` | `cur_idx`, with the backward index stream in training | once |
| `split` | `cur_split` | once |
| `gather` | `cur_gather`, port 0 | once per port (1) |
| `rob` | `cur_rob`, port 0 | once per port (1) |
| `cache` | `cur_cache`, port 0, 256 lines | once per port (1) |
| `unpack` | `cur_unpack` | once per reducer (2) |
| `reduce` | `cur_reduce` | once per reducer (2) |
| `merge` | `cur_merge` | once |
| `post` | `cur_post` | once |
| `out_stream` | `cur_out_stream` | once, inference |
| `train_out_axi` | `cur_out_axi` | once, training |
| `train_update_front` | `cur_update_ctl_front` | once, training |
| `train_update_adagrad` | `cur_update_ctl_adagrad` | once, training |
| `train_update_grad` | `cur_update_grad` | once, training |
| `train_update_sum` | `cur_update_sum` | once, training |
| `train_update_row_ctl` | `cur_update_row_ctl`, the row path without its lanes | once, training |
| `train_update_lanes` | `cur_update_lanes`, eight lanes of the row path | twice, training |
| `train_update_read`, `train_update_write` | `cur_update_ctl_read`, `cur_update_ctl_write` | once, training |
| `train_update_hazard` | `cur_update_hazard` | once, training |
| `train_update_rows` | the row read queue, a `cur_update_queue` of 128 reads | once, training |
| `train_update_glue` | `cur_update_glue`, the issue pipeline, releases, errors and completion | once, training |
| `train_core_merge` | the training core's two `cur_stream_merge` | once, training |

The only logic of the inference tops outside these units is the reset synchronizer and the row
arbiters, which the `glue` unit holds, and the rest is wiring. The training core adds two stream
merges (`cur_stream_merge`), which take the update unit's reads into port 0 and its completions
into those of the forward path, and the `train_core_merge` unit holds both. In the inference
build their second inputs are tied off, so they reduce to wires.

The training build shares the units `glue`, `split`, `gather`, `rob`, `unpack`, `reduce`,
`merge` and `post` with the inference build, because these modules do not read the training
flag of the configuration. Their netlists, synthesized from training wrappers, were the same
gate for gate as those of the inference wrappers. The update unit has 537,981 cells after
synthesis (`make pnr-synth PNR_UNIT=train_update`), past the 150,000 at which a unit is laid
out in parts, so `make pnr PNR_BUILD=train_reduced` lays out its parts: the front end
(`cur_update_ctl_front`), the Adagrad control, the gradient loader, the ordered sum of squares,
the row path's control and lanes, the read and write control, the hazard table, the row read
queue and the control between these parts (`cur_update_glue`). `cur_update` itself holds only
their instances and wires. The row path (`cur_update_row`) has 189,182 cells after synthesis
(`make pnr-synth PNR_BUILD=train_reduced PNR_UNIT=train_update_row`), so its sixteen lanes are
laid out as two halves of 70,436 cells apart from its control of 53,470 cells.

The clock is 1,739 ps (575 MHz) and is timed at two corners, WC (slow cells, 0.63 V, 100 C)
and BC (fast cells, 0.77 V, 25 C). Every input of a unit has a maximum delay of 20% and a
minimum of 5% of the period, and every output a maximum of 20% and a minimum of 0%. This is
stricter than what a unit sees inside its build, where most of its ports face registers of the
next unit. The one timing exception is the false path from `rst_ni`, whose release passes
through the reset synchronizer. The reset nets are not buffered until placement, so the stages
before it time data pins only, and recovery and removal checks count from the placement repair
on (`syn/pnr/data_pins.tcl`). Synthesis for layout runs under a 5% late derate, as room for
what layout loses against the estimate of synthesis. The layout itself is timed without it.

Every array over 4,096 bits is a macro behind the RAM wrappers. Without the hot-row cache the
reduced inference build holds 20 `fakeram7_256x256`, 125 `fakeregfile_128x64` and 9
`fakeregfile_32x46`, and its cache of 256 lines adds its data and tag macros.

### Floorplan

The RAM macros carry their pins and power rails on M4, and their obstruction covers M1 to M4.
Every signal pin of `fakeregfile_128x64` and `fakeram7_256x256` is a 24 nm square at one edge of
the macro, and the macro's own M4 rails begin 24 nm further in, level with many of the pins.
The rails of `fakeregfile_32x46` begin 48 nm further in. With the 2 um macro halo of earlier
runs, the whole reduced inference build kept 12,115 router violations, nearly all M4 spacing
faults within 3 um of the macros. A 10 um halo left the reorder buffer clean but not the split
unit, the reducer, the index unit, the merge unit, the cache, the write port or the gradient
loader.

The faults come from the way the router enters a pin. It can run along M4 from outside the
macro and end on the pin, or drop a via from M5 onto it. On a 24 nm pin the via's M4 enclosure
and the patch that gives it the minimum area reach into the gap to the rail or to the
obstruction. Which way the router takes varies from macro to macro with the placement. The
split unit shows this. It was laid out with the earlier settings and the router cut to five
iterations (`make pnr-layout PNR_UNIT=split PNR_ROUTE_ARGS='-droute_end_iter 5 ...'`), and its
violations were classed with `syn/pnr/drc_classes.py`. Both of its register files are placed
unrotated (R0) with their pins to the left. One faces the back of the other across 10.8 um.
None of its pins was entered from M5, and it had no violation. The other faces 124 um of open
core. It had 126 of its 210 pins entered from M5 and all 308 violations of the unit:

| Layer | Objects that meet | Violations |
|---|---|---|
| M4 | signal wire and macro rail (68 shorts, 53 spacing, 54 end of line, 6 corner) | 181 |
| M4 | signal wire and macro obstruction (spacing) | 90 |
| M4 | two shapes of one signal net just outside the pin (end of line, corner) | 26 |
| V4 | two cuts of one signal net at the pin (cut spacing) | 11 |
| M4, V4 | power strap or via of the macro grid | 0 |

The grid's nearest V4 vias on that macro sat 2.3 um from the pin edge. The reorder buffer, the
reducer and the merge unit were laid out the same way, and all three routed clean. Their 42
macros sat in all four orientations that keep the pins on a vertical edge (R0, R180, MX and MY),
with 10.1 um to 141 um of open core in front of the pins and the grid's M5 straps 0.04 um to
2.5 um from the pin edge, so none of these sets them apart from the failing macro. What does is
that every pin of theirs was entered along M4, except for 132 pins of one reorder buffer
register file, whose vias were centred 3 nm outside the macro's edge. The reducer and the merge
unit, which had kept 334 and 1,533 violations in earlier layouts, routed clean with no change
to the layout settings, so their faults came and went with the placement.

The layout therefore keeps M5 clear over every macro's pin column. `syn/pnr/macro_pin_edges.tcl`,
run after the power grid, puts a routing blockage on the layer above the pins from 48 nm
outside the pin edge to 100 nm inside it, where the register files' M4 obstruction begins. The
router then enters every pin along M4, where each pin has a track of its own, because the pins
lie three tracks apart. The blockage takes three M5 tracks along each pin edge and no area.
Every unit is laid out with these settings of `syn/pnr/config.mk`:

| Setting | Value | Reason |
|---|---|---|
| `POST_PDN_TCL` | `syn/pnr/macro_pin_edges.tcl` | M5 blockage over each macro's pin column, so that no via drops onto a pin |
| `MACRO_PLACE_HALO` | 10 10 | room beside each macro's pin edge for the wires into its M4 pins |
| `DIE_AREA`, `CORE_AREA` | 170 x 170 um die for the units whose pins outgrow their cells | a unit alone carries the whole job table on its ports, about 4,400 pins, which need about 160 um of each edge at two tracks a pin |
| `CORE_UTILIZATION` | 50, and 20 for the index unit | room for the index unit's 97 register files with their halos |

The units on a fixed die are `glue`, `regs`, `split`, `gather`, `reduce`, `post`,
`out_stream`, `train_regs`, `train_out_axi` and the update unit's front end, read and write
control. Inside the build the job table is an internal bus, so these dies are larger than the
units need.

### Results

Every figure below is from `make pnr-report` on this tree, after the layout and proof of each
unit under `make pnr-unit` (or its steps `make pnr-layout` and `make pnr-eq`). Slack is the
worst of the unit, in ps, with the total of negative slack beside it, and utilization is the
share of the core that cells and macros take. Units marked with an asterisk were routed before
the router was let move its tracks to pins (see `tools/README.rst`). The blockage over the
macros' pin columns (see Floorplan) changes only units with macros. Of those, `post`,
`train_update_sum` and `train_update_hazard` were laid out before it, and the others after it,
each at its first attempt under it.

| Unit | Cells | Flops | Macros | Utilization | WC setup WNS / TNS (ps) | WC hold WNS / TNS (ps) | BC setup WNS / TNS (ps) | BC hold WNS / TNS (ps) | Unrouted nets | Router DRC violations | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `glue` | 11 | 2 | 0 | 0.0% | +1022.8 / 0 | +68.1 / 0 | +1022.8 / 0 | +31.5 / 0 | 0 | 0 | pass, 3 s |
| `regs`* | 24,548 | 4,108 | 0 | 11.1% | +402.8 / 0 | +83.0 / 0 | +756.1 / 0 | +38.6 / 0 | 0 | 0 | pass, 83 s |
| `split` | 12,319 | 2,055 | 2 | 7.9% | +172.8 / 0 | +21.5 / 0 | +678.8 / 0 | +19.7 / 0 | 0 | 0 | pass, 15 s |
| `gather`* | 25,554 | 5,374 | 0 | 13.1% | +216.2 / 0 | +54.0 / 0 | +865.1 / 0 | +22.6 / 0 | 0 | 0 | pass, 110 s |
| `rob` | 56,617 | 11,369 | 8 | 53.3% | +300.3 / 0 | +72.0 / 0 | +805.0 / 0 | +15.9 / 0 | 0 | 0 | pass, 38 s |
| `cache` | 157,383 | 37,769 | 10 | 55.1% | +266.6 / 0 | +44.5 / 0 | +694.6 / 0 | +12.6 / 0 | 0 | 0 | pass, 151 s |
| `unpack`* | 101,025 | 12,641 | 0 | 53.4% | +169.5 / 0 | +63.4 / 0 | +912.5 / 0 | +24.3 / 0 | 0 | 0 | pass, 561 s |
| `reduce` | 30,667 | 5,920 | 4 | 19.2% | +124.1 / 0 | +66.9 / 0 | +610.0 / 0 | +27.7 / 0 | 0 | 0 | pass, 28 s |
| `merge` | 60,052 | 9,528 | 30 | 51.6% | +76.7 / 0 | +43.2 / 0 | +720.0 / 0 | +15.4 / 0 | 0 | 0 | pass, 47 s |
| `post` | 47,400 | 5,859 | 9 | 25.5% | +175.7 / 0 | +37.1 / 0 | +784.4 / 0 | +21.3 / 0 | 0 | 0 | pass, 212 s |
| `out_stream`* | 5,715 | 722 | 0 | 2.2% | +907.5 / 0 | +48.4 / 0 | +979.6 / 0 | +41.5 / 0 | 0 | 0 | pass, 9 s |
| `train_regs` | 29,207 | 5,398 | 0 | 13.6% | +372.2 / 0 | +63.6 / 0 | +769.2 / 0 | +36.5 / 0 | 0 | 0 | pass, 25 s |
| `train_out_axi` | 58,895 | 10,196 | 3 | 30.8% | +282.3 / 0 | +53.5 / 0 | +881.3 / 0 | +21.4 / 0 | 0 | 0 | pass, 32 s |
| `train_update_grad` | 38,782 | 7,879 | 16 | 35.4% | +265.6 / 0 | +40.3 / 0 | +883.0 / 0 | +8.5 / 0 | 0 | 0 | pass, 48 s |
| `train_update_sum` | 66,490 | 9,830 | 48 | 54.6% | +141.5 / 0 | +48.4 / 0 | +828.0 / 0 | +19.6 / 0 | 0 | 0 | pass, 58 s |
| `train_update_read` | 1,542 | 192 | 0 | 0.6% | +252.5 / 0 | +46.3 / 0 | +668.4 / 0 | +40.9 / 0 | 0 | 0 | pass, 1 s |
| `train_update_write` | 3,064 | 177 | 0 | 1.1% | +475.3 / 0 | +60.5 / 0 | +763.3 / 0 | +35.4 / 0 | 0 | 0 | pass, 1 s |
| `train_update_front`† | 53,345 | 11,755 | 12 | 40.3% | +203.2 / 0 | +39.3 / 0 | +715.6 / 0 | +10.9 / 0 | 0 | 0 | pass, 99 s |
| `train_update_adagrad`† | 133,738 | 28,704 | 12 | 58.3% | +82.0 / 0 | +24.5 / 0 | +634.9 / 0 | +12.6 / 0 | 0 | 0 | pass, 101 s |
| `train_update_hazard` | 25,671 | 5,267 | 3 | 53.7% | +123.8 / 0 | +40.1 / 0 | +785.0 / 0 | +9.2 / 0 | 0 | 0 | pass, 36 s |
| `train_update_rows`† | 3,191 | 598 | 3 | 53.4% | +761.4 / 0 | +25.4 / 0 | +1081.4 / 0 | +25.7 / 0 | 0 | 0 | pass, 4 s |
| `train_update_glue`† | 27,420 | 3,798 | 6 | 11.0% | +132.7 / 0 | +20.6 / 0 | +659.8 / 0 | +12.9 / 0 | 0 | 0 | pass, 19 s |
| `train_update_row_ctl`† | 77,246 | 12,828 | 3 | 39.0% | +315.1 / 0 | +4.6 / 0 | +918.6 / 0 | +12.9 / 0 | 0 | 0 | pass, 27 s |
| `train_update_lanes` | 77,946 | 9,136 | 0 | 53.4% | +163.6 / 0 | +45.2 / 0 | +966.6 / 0 | +33.9 / 0 | 0 | 0 | pass, 94 s |
| `train_core_merge` | 1,253 | 0 | 0 | 0.4% | +604.1 / 0 | +152.4 / 0 | +829.3 / 0 | +118.5 / 0 | 0 | 0 | pass, 3 s |

The report also sets the sum of the cells of the units laid out beside the cells of the whole
build after synthesis. Before the units laid out with the blockage over the pin columns passed,
it gave 262,661 against 518,933 for the reduced inference build (`make pnr-report`) and 332,701
against 1,138,195 for the reduced training build (`make pnr-report PNR_BUILD=train_reduced`),
where the units that did not pass or were not reached counted nothing. The build holds two
unpack units, two reducers and two halves of the row path's lanes where the table lists one of
each, and layout adds buffers and the clock tree. The row arbiters of a
build with one port have a single input each and are only wiring, so the `glue` unit holds
little more than the reset synchronizer's two flops.

These units did not pass, and their best figures are given instead. A flow stops before its
final reports where the router leaves shorts, so the timing of these units is that after global
routing, from the flow's logs.

| Unit | Attempt and settings | Router DRC violations | Setup and hold after global routing (ps) |
|---|---|---|---|
| `split` | 1: halo 10 um, 170 um die, place density 0.55 | 280 after five rounds that no longer reduced the count, all on M4 and V4 at the pin edge of one register file | WC setup +186.1, hold +13.5 |
| `split` | 2: as 1, place density 0.35 | 130 after five rounds, 114 on M4, at the pin edge of one register file | WC setup +152.2, hold +24.7 |
| `idx` | 1: halo 10 um, 50% utilization | 11,018 after two iterations (7,052 M4 spacing), then stopped | WC setup -17.6 (TNS -18.4, 2 endpoints at the output `ready_valid_o`), hold +0.6 |
| `idx` | 2: halo 10 um, 20% utilization | 21,223 after the first iteration (6,898 M4 spacing), then stopped | WC setup -102.0 (TNS -793.9, 9 endpoints at `ready_valid_o`), hold +5.1 |
| `train_out_axi` | 1: 170 um die, tracks moved to pins | 405 after six rounds, 384 on M4, at its register file or its supply rails; not laid out again for want of time | WC setup +282.0, hold +17.0 |
| `train_update_grad` | 1: 50% utilization | not routed: its pins did not fit on the die's edge | none |
| `train_update_grad` | 2: 170 um die, tracks moved to pins | 590 after five rounds, 511 at its 16 register files or their supply rails | WC setup +272.0, hold +8.7 |
| `merge` | 1: halo 10 um, 50% utilization, tracks moved to pins | 1,533 after five rounds, 1,497 on M4, 1,495 of them at macros or their supply rails; not laid out again for want of time | WC setup +57.6, hold +4.7 |
| `cache` | 1: halo 10 um, 50% utilization, tracks moved to pins | 670 after four rounds, 614 on M4, at the macros' pin edges; not laid out again for want of time | WC setup +266.1, hold +4.4 |
| `reduce` | 1: 50% utilization | not routed: its 4,823 pins did not fit on the die's edge | none |
| `reduce` | 2: 170 um die, tracks moved to pins | 334 after five rounds, 302 on M4, at the register files' pin edges | WC setup +102.6, hold +24.5 |
| `train_idx` | 1: 20% utilization, routing blocked over the macros' pin columns | 0, and no unrouted net, among its 101 macros | WC setup -127.2 in the final report (TNS -887.9, 9 endpoints on paths from or to ports, the worst at the output `ready_valid_o`, while every path between registers met with 14.2 ps to spare), hold +58.3, BC setup +567.8, BC hold +1.6; its routed netlist was proved equal to its RTL in 105 s; not laid out again, since the miss is the output path that the inference `idx` also misses |

Every unit of the reduced training build has now been laid out at least once. The synthesis
estimates of three units that passed missed the clock under the 5% derate, and their layouts
met it. The Adagrad control missed by 18 ps on paths inside the FP adder of its state update and
the FP multiplier of its mean, the same modules that the reducers and the row path use.
The update unit's control between its parts missed by 15 ps on the 32-bit add of the table base
to the low product of the row address, and the hazard table by 6 ps on the hash of the index
from its input port (`make pnr-synth PNR_BUILD=train_reduced PNR_UNIT=<unit>`). The whole row
path misses by 16 ps on the same estimate, and its control and lanes meet it apart.

With the blockage over the pin columns, the reorder buffer stayed clean, and the split unit, the
reducer, the merge unit, the cache, the write port and the gradient loader routed clean at
their first attempt, where they had kept 130, 334, 1,533, 670, 405 and 590 violations at their
macros' pin edges before. The router's own check lists, apart from its count, 2 to 15 places in
each of these units where an M5 strap of the power grid lies in the blockage (DRT-9916). A
blockage draws no metal, and the flow removes it before the final layout, so these are no
faults. The write port's wrapper now brings out the port's snoop handshake. With the snoop
acknowledge left open, synthesis had removed the payload register file, and the equivalence
checker found the RTL's register file with no partner in the netlist.

A run leaves its files in `build/pnr/cur_unit_<unit>/` and its proof in
`build/signoff/cur_unit_<unit>/routed/`, outside the repository. No pictures of the layout are
drawn or kept.

| File | Contents |
|---|---|
| `synth/cur_unit_<unit>.v`, `synth/stages/` | synthesized netlist and the inner stages of synthesis |
| `cur_unit_<unit>_routed.v`, `cur_unit_<unit>_routed.def` | routed netlist without fill and tap cells, and routed layout |
| `flow.log`, `logs/`, `reports/`, `results/` | the flow's log, logs of each stage, reports and databases |

## Netlist sign-off

`make signoff` checks one netlist of a shipped build against its RTL in two ways. The
equivalence check proves the netlist equal to the RTL of its build, with the RAM macros
compared at their pins. Every power-up state of the netlist must act as some power-up state of
the RTL, and where the RTL holds X the netlist must agree whatever value the X takes. Only a
completed proof passes. A difference, a run that ends without an answer and a run that does not
finish within its budget (`EQ_BUDGET`, one hour by default) all fail. The inner stages of
synthesis guide the search and are not trusted.

The gate-level run drives the netlist from the top-level testbench in place of the RTL. The
netlist uses the PDK's cell models without their timing, and the macros use the behavioural
models in `syn/models`, so every flop and RAM word starts at X. Its ports are the RTL's structs
as flat vectors of the same widths, so they connect directly. The expected output comes from
the reference model as in `make test`. From the first cycle after reset ends, the testbench
fails the run on X or Z on any of these outputs:

- the valid, ready and last outputs of the index port, every row port and the stream or write
  port;
- PREADY, and PSLVERR in the last cycle of an APB transfer;
- the interrupts.

| Build | Test | Jobs |
|---|---|---|
| `cur_build_reduced` | `gls_forward` | five forward jobs, one per row format, with FP32, BF16 and FP16 output and all four pooling modes |
| `cur_build_reduced` | `gls_cache` | the cache enabled with a pin window over 48 one-line rows, which one job fills and a second job of 256 rows hits, so that the cache drives the row port while its lines are valid |
| `cur_build_train_reduced` | `gls_train` | one forward job, then one Adagrad backward job on the same table |

The tests also run on the RTL under `make test`. To check a synthesized netlist, synthesize
with `SYNTH_STAGES` so that the stages are kept, then run the checks:

```
SYNTH_STAGES=build/syn/cur_build_reduced/stages make synth SYNTH_TOP=cur_build_reduced
make signoff SIGNOFF_TOP=cur_build_reduced
```

`make synth` fails where the estimate misses the clock (see Synthesis above), but it still
writes the netlist that these checks read.

After layout, `make pnr` runs the equivalence check on each unit's routed netlist, with the
inner stages of that unit's synthesis as hints (`make pnr-eq PNR_UNIT=<unit>` alone). You can
also point the checks at any routed netlist and the stages of its synthesis:

```
make signoff-eq SIGNOFF_TOP=cur_unit_rob SIGNOFF_STAGE=routed \
  SIGNOFF_NETLIST=path/to/routed.v SIGNOFF_HINTS=path/to/stages
```

The results go to `build/signoff/TOP/STAGE/`. `equivalence.txt` holds the netlist, the result
(`pass`, `not-equivalent`, `no-answer` or `not-run`), the exit code and the seconds taken, and
the layout report reads it. `gate_level.txt` holds the result, cycles, seconds and the number
of cycles checked for X of each test, and `result.txt` joins both. The gate-level run does not
check timing (no delays are annotated), and it covers only what its tests exercise.

### Sign-off results

The proofs of the routed units are in the layout table under Layout. Every unit that reached a
routed netlist was proved equal to its RTL, each in less than ten minutes, so no unit had to be
proved by its parts and no open tool stood in for the checker.

| Netlist | Check | Result | Command |
|---|---|---|---|
| `cur_build_reduced`, synthesized (518,933 cells) | gate-level run, `gls_forward` | pass, 3,596 cycles in 78 s, no X on the 3,587 cycles after reset | `make signoff-gls SIGNOFF_TOP=cur_build_reduced` |
| `cur_build_train_reduced`, synthesized (1,138,195 cells) | gate-level run, `gls_train` | pass, 6,156 cycles in 615 s, no X on the 6,147 cycles after reset | `make signoff-gls SIGNOFF_TOP=cur_build_train_reduced` |
| `cur_build_reduced`, synthesized, earlier tree (515,432 cells) | equivalence | not proved: no answer after 2,901 s, then stopped | `make signoff SIGNOFF_TOP=cur_build_reduced` |
| `cur_build_reduced`, synthesized, earlier tree | equivalence, memory budget of 9 GB, no reset named | no answer after 1,163 s (exit 2) | `make signoff-eq SIGNOFF_TOP=cur_build_reduced EQ_BUDGET=1200 EQ_MEMORY=9` |
| `cur_build_reduced`, synthesized, earlier tree | equivalence, memory budget of 9 GB, reset held for four cycles | no answer, wall budget of 540 s used up (exit 2) | `make signoff-eq SIGNOFF_TOP=cur_build_reduced EQ_BUDGET=540 EQ_MEMORY=9` |
| `cur_build_train_reduced`, synthesized, earlier tree (1,131,202 cells) | equivalence | not proved: no answer after 896 s, then stopped | `make signoff SIGNOFF_TOP=cur_build_train_reduced EQ_BUDGET=2400` |

The two gate-level runs are of netlists synthesized from the tree before the hot-row cache was
placed in the builds, run with a reference model that expects version 1.1. `gls_cache` has run
on the RTL only, because no netlist of the reduced build with the cache has been synthesized. The whole-build
equivalence checks were not run again.

## Release 1.1

This is version 1.1 of the block, and its VERSION register reads 0x00010001. It adds the
hot-row cache with software pinning, the first item of the requirements' later work, to every
feature of release 1.0. The cache has 1,024 lines a port in the default builds, 256 in the
reduced builds and 4,096 in the largest builds, and the smallest builds have none (BUILD2).
Its specification is the "Hot-row cache" section of the interface specification, its design
review rows are in the design review, and its line-state protocol is model-checked (`make
model`). The table gives each check that a release passes, with its result on this tree and
the make target that measured it. The first six come from one run of `.ci/run` on 8 cores.

| Check | Result | Make target |
|---|---|---|
| Lint, Verilator `-Wall` and slang, 15 builds | pass, 30 runs | `make lint` |
| Latches, loops, undriven and multiply driven nets, 15 builds | pass, 15 builds | `make elab` |
| Unit and top-level tests | 122 passed, 0 failed, and the 4 listed known issues `cache_hot_zipf`, `bwd_rate_sgd`, `bwd_queue_fill` and `bwd_rate_adagrad` failed | `make test` |
| Line, branch and cover point coverage | 99.3% of lines, 98.5% of branches, 183 of 185 cover points, the other two waived with their reasons in `dv/coverage/cover_waivers.txt`. One run, `cache_train_shared_state`, failed on the old stale-fill check (see Formal proofs) and has not been run again with the new one | `make coverage` |
| Formal proofs, bounded | 18 of 19 tasks passed at depths of 9 to 20 cycles. The cache's fill task failed, because its checker expected a stale fill's line to be invalid one cycle after the fill, where the cache now leaves it valid until its snoop's state change two cycles after the acknowledge. The checker now looks three cycles after the fill, and the fill and cover tasks then passed when run alone | `make formal` |
| Mutants | 46 killed, 2 proved equivalent, 2 waived, 0 survived, of 50 rows. The rows of m29 and m51 left the table because their lines are gone, and m55 and m56 were drawn in their place. The five cache and gather rows m52 to m56 were run on this tree, and the other rows on the tree before the cache's line-state rework and early miss, which changed no file of theirs | `make mutants` |
| Synthesis at 575 MHz, the four builds of the Synthesis table | default inference with the cache met with 12 ps to spare; the other three builds not run with the cache (earlier figures met) | `make synth` |
| Layout at 575 MHz unit by unit, both corners, routed netlists equal to their RTL | not passed: the split unit, the reducer, the index unit, the merge unit and the cache keep router DRC violations at their RAM macros, and the training build's own units are not laid out | `make pnr` |
| Gate-level run from X of the synthesized reduced builds | pass, no X on any control output after reset, with the model at version 1.1 | `make signoff-gls` |
| Equivalence of netlist and RTL | every routed unit netlist proved; the whole builds not proved | `make pnr`, `make signoff` |

## Known issues

Each line is a limit of this release, with its reason. None of them is a data corruption or a
hang.

- `make pnr` does not pass. The units that miss, with their best figures, are given under
  Layout. The index unit, the split unit, the reducer and the gradient loader kept router DRC
  violations at the pin edges of their RAM macros after two attempts each, and the merge unit,
  the cache and the write port after one each. The flow stops before its final reports where
  shorts are left, so their timing is known only after global routing. The index unit also
  misses setup by 17.6 ps after global routing, at its output `ready_valid_o`, whose path the
  unit's output budget of 20% makes longer than inside the build. That path has not been
  shortened in the RTL.
- Only the default inference build has been synthesized with the cache. The default training
  build and the reduced builds have figures from earlier trees (see Synthesis), and one run on
  the default inference build missed by 132 ps in the splitter's grant logic before an
  unrelated change, so that path may miss again.
- Units of the reduced training build that are not laid out: `train_idx` and the update unit's
  front end, Adagrad control and row path, because the time went to the inference units and
  the floorplan. Their sizes after synthesis are under Layout. The write port and the gradient
  loader kept router violations at their register files. The update
  unit's hazard table, its row queue and its own logic between its parts have no wrapper and are
  not laid out, and its row path (186,383 cells after synthesis) is past the 150,000 at which a
  unit is laid out in parts. The two multiplexers of the training core that merge the update
  unit's reads and completions into the forward path are not laid out apart.
- A unit alone is timed with the constraints' port budgets on every port, which is stricter
  than inside its build, and the units on a fixed die are far larger than they need to be, so
  unit figures are no prediction of the whole build's layout. The whole reduced builds have not
  been laid out, and their synthesized netlists have not been proved equal to the RTL (the
  equivalence checker gave no answer on them, see Netlist sign-off).
- The hot-row cache (`cache`), laid out alone at the reduced configuration, kept 670 router
  violations at its macros' pin edges after one attempt, so its routed netlist has not been
  proved.
- On the hot workload (`cache_hot_zipf`) a job takes 1.3% more cycles with the cache enabled
  than disabled (15,320 against 15,116), against the specification's rule that it takes no
  more. Two arbitrations of the cache's read data path were tried. Alternating hit beats with
  memory beats cost 3.9%, because the reorder buffer delivers in order and waits for the misses'
  beats. Memory beats first, with a hit beat taking the path after 16 cycles of waiting, gave
  0.8% while a miss went to memory after its last line was looked up. A miss now goes to memory
  at its first line that is not valid, which saves at most one cycle on these two-line rows,
  and the run then took 84 more cycles with 282 fewer hit beats. No beat was held at the port
  in that run, so the change comes from the new timing of the misses' reads. The rest is the
  lookup pipeline's six cycles between a read's handshake and its AR.
- The cache holds RREADY low for a beat whose read is still being looked up, taking the beat's
  ID straight from the port through a 256-way select of flops. That path from the port's RID to
  its RREADY has not been synthesized.
- A build with a cache adds four cycles to the idle latency even while the cache is disabled
  (`target_idle_latency` reads 32 cycles, against 28 in release 1.0 and the limit of 40),
  because every read and beat passes the cache's registers.
- The cache's snoop acknowledges a written burst in the cycle its last line is issued, two
  cycles before that line's state changes, which is safe because a read accepted after the
  acknowledge reads the line state four cycles later at the earliest. That margin is checked
  by a simulation assertion (`a_no_hit_after_snoop`) and by a bounded proof on a cache of
  8 lines only (the formal proofs document). The acknowledge is
  combinational from the snoop request through each cache into the write port's join, and
  the default training build with the join has not been synthesized.
- The cache's formal tasks prove its properties to a depth of 14 cycles at 256 lines, with
  read IDs 0 to 3 and bursts of up to four lines, where no fill turns stale, no valid way is
  replaced and no lookup finds every way taken. Those cases are proved only on a cache of 8
  lines in 2 sets, with read IDs 0 to 7, bursts of up to two lines, addresses below 8 KB and
  pin windows held from reset, to the depths that the formal proofs document gives. The
  Murphi model of the line states has one set of two ways with three
  addresses, two reads and two writes, and leaves out the pseudo-LRU order, the counters, the
  enable, reset and overlapping writes (the ordering models document).
- The cache's four mutants are all in control logic, because the mutant script's classifier
  finds no data line in the cache.
- In `make coverage` a run stopped by the wall-clock limit leaves its simulator running,
  because `dv/coverage/sim.sh` starts the simulator as a child and the limit stops only the
  script. The simulator then runs to its end and writes its coverage data after the run was
  counted as failed.
- Several top-level cache checks are exact only on one-port builds, because the port that reads
  a row is not specified. On multi-port builds `cache_pin_window` checks only the lines that its
  first phase read, `cache_no_alloc` bounds the no-allocate job's hits, and the stale half of
  `cache_invalidate_start` accepts the old or the new row. The cache unit testbench cannot see
  line state, so in random traffic a hit lost to a spurious miss passes unseen there.
- The testbench's row memories take a beat's data when the beat goes out, unless a test has them
  take it when the AR is accepted, which only `cache_train_snoop_backward` and
  `cache_train_snoop_forward` do. With data taken at the beat, no fill can be older than a write
  snooped before its line was looked up, so the other tests cannot show a stale fill of a miss
  that went to the port before its lookup ended. On this tree `cache_train_snoop_forward` has a
  line written during the lookup of only 3 row reads on the training build and 4 on the reduced
  training build, and no top-level test can see whether a hit was waiting on the way that a miss
  needed.
- In the inference variant memory does not change while jobs run, so a line that a fault leaves
  valid or pinned shows only where a test counts hits or pin overflows exactly. `cache_flash_clear`
  does so on every build, and the refill phase of `cache_fast_memory` and `gls_cache` only on
  one-port builds.
- Two test plan cover points are waived (`dv/coverage/cover_waivers.txt`): the cache's
  `c_hit_beside_memory_beat`, which the memory-first arbitration makes rare at the ports, and a
  cross of an out-of-range abort with port 2, which the coverage runs picked on the tree before
  the cache no longer reach. A new pick of the runs was not made.
- The cache makes every simulation of a build with cache lines slower, even with the cache
  disabled, and `.ci/run` now takes longer than the half hour it aims at (see Running the
  checks).
- The formal proofs are bounded, at 9 to 20 cycles from the release of reset, because
  unbounded proofs of the merge unit and the hazard table did not converge within minutes.
  The formal proofs document gives the depth of each task under Results.
- Backward throughput has no target, and 9 of the 16 cases of `bwd_rate_sgd` and
  `bwd_rate_adagrad` stay below 80% of their bound (both tests are listed in
  `dv/tests/known_issues.txt`). Three units inside the block set these rates. The row path
  takes 16 elements a cycle, so a BF16 update of dimension D takes D/16 cycles. The write port
  keeps 128 commands in flight, two AXI IDs each, so Adagrad's two writes an update over a
  400-cycle response allow about 160,000 updates per 10^6 cycles. The ordered sum of squares
  adds four elements a cycle, so a weighted-sum Adagrad update takes D/4 cycles. Updates of one
  row run one after another, each a full memory round trip (two with Adagrad), because the
  written row is read again from memory. Of two attempts to widen these units, 128 row
  contexts and 128 claimed updates (from 64) were kept, and a sum of squares of eight elements
  a cycle was taken back, because it raised the weighted-sum rate at D = 64 only from 62,512
  to 79,252.
- `bwd_queue_fill` fills the issue credits, the row items, the row contexts and the pending
  Adagrad updates to 128 and meets a claim, a read response and a stop while each is full. The
  state words and the state writes reach 128 and meet a claim and a read response there, but
  no stop. The state reads and the sum requests peak at 127 and 126, because they share the
  128 issue credits and the 256 hazard entries with the queues around them. The test is listed
  in `dv/tests/known_issues.txt`.
- In the largest builds (32 lanes) each reducer's four-word drain buffer (4,324 bits) and the
  merge unit's four-word output buffer (4,792 bits) are kept in flops over 4,096 bits, because
  the next unit takes their head in the same cycle. With eight jobs the register unit's
  descriptor table is 8,192 bits of flops.
- Distinct rows that share a hazard entry are serialized, which changes timing only. The
  entry is the row index modulo x^8 + x^4 + x^3 + x^2 + 1 over GF(2). From row 0, no two of
  256 rows share an entry at a stride of 2^n, or of 2^n + 1 with n of 8 or more (257, 4,097,
  65,537), and exactly two share one at 2^n - 1 with n of 8 or more (255, 4,095, 65,535).
  Other strides and start rows collide as random rows do. Across 419 strides (2^n, 2^n + 1,
  2^n - 1, small odd multiples of 2^n and powers of ten), from row 0 and from 40 random start
  rows, at most 8 of 256 consecutive rows shared one entry.
- In a build of three reducers and four ports, reducer 0 reads through ports 0 and 3 and each
  other reducer through one port. Where the ports' reads in flight set the rate, reducer 0
  gains far less than its second port offers. In `three_reducer_ports` ports 0 and 3 carry
  11,211 and 11,236 reads against 18,997 and 18,891 on ports 1 and 2, so reducer 0 takes
  about 18% more rows than the others, not twice as many. Arrived rows wait in the reorder
  buffers of ports 0 and 3 (about 60 beats for about 300 cycles on average, against none on
  ports 1 and 2), so the limit lies at reducer 0's input and not in the ports. It has not been
  traced further.
- Unpacking an INT8 or INT4 row takes one cycle more than its lines need, because the beat
  that carries the scale and bias carries no line.
- Two mutants (m22 and m25) are waived, because they change only the cycle in which a weighted
  chunk takes its slot and never a result or the order at a port. Two more (m02 and m20) are
  proved equivalent to the design in every `make mutants` run.
