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
              +---------+                              +-------------+  AR   P x 512-bit
              |  split  |                              |  gather[p]  |-----> AXI4 read
              +---------+                              +-------------+         |
                   | admissions                        |   rob[p]    |<--------+ R
                   |                                   +-------------+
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
make pnr      # synthesis and layout of the reduced build at both corners (outside CI)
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

Both were measured on a fresh clone with an empty `HOME`. The 8-core run is of the release tree,
and the 2-core run of the tree just before it, which lacked only the cycle watchdog of the three
update arithmetic testbenches. Both ended with 111 passed, 0 failed. Before these changes one
run took 46 minutes of wall time and 242 minutes of processor time on 8 cores.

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
| Target 3: idle engine, one-row bag, D = 64, FP32 output | at most 40 cycles | 28 cycles | `target_idle_latency` |
| Training variant, the same case to the first AW of the pooled row | no target | 32 cycles | `train_idle_latency` |
| Round-robin over a port's reducers, one reducer with two thirds of the chunks | at least 90% | 98% (reduced build 97%) | `round_robin_ports` |
| Three reducers and four ports, one-beat FP32 rows, 800-cycle memory: reads on each port | at least 7,541 of 60,335 | 11,024, 19,382, 18,922, 11,007 | `three_reducer_ports` |
| The same run: read-port beat slots against 32% allowed by each reducer's ports | at least 25% | 25% | `three_reducer_ports` |
| Backward read-modify-writes in flight, distinct rows, 400-cycle memory | at least 64 | 154 | `bwd_inflight` |
| One bag of 2^24 indices at C = 16 (2^20 chunks) through the merge unit | completes, exact | 4,719,089 cycles | `make deep-bag` |
| One bag of 2^24 indices at C = 4,096 through the smallest build, fixed 100-cycle memory | completes, exact | 55,575,078 cycles (66 minutes of simulation) | `make deep-bag-top` |
| Line and branch coverage of the RTL, the runs of `dv/coverage/runs.txt` on the default and training builds | 90% each | 99.2% lines, 98.5% branches, 144 of 144 cover points (inference 119, training 25) | `make coverage` |

### Synthesis

`make synth` synthesizes one shipped build at the ASAP7 slow corner and times it against the
synthesis tool's estimate of the layout (wires, clock tree and port buffers). It passes only
where that estimate meets the clock. No synthesis warning is reported on these four builds.

| Build | Cells | Registers | Clock of 1,739 ps (575 MHz) | Command |
|---|---|---|---|---|
| Default inference | 2,312,316 | 388,390 | met with 30 ps to spare | `make synth` |
| Default training | 2,879,159 | 521,010 | met with 28 ps to spare | `make synth SYNTH_TOP=cur_build_train_default` |
| Reduced inference | 519,375 | 105,569 | missed by 12 ps | `make synth SYNTH_TOP=cur_build_reduced` |
| Reduced training | 1,141,542 | 237,565 | met with 14 ps to spare | `make synth SYNTH_TOP=cur_build_train_reduced` |

The reduced inference build's latest path runs through the exponent stage of an FP adder in
the unpack unit's dequantization (`u_unpack.g_lane[1].u_bias`).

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
| SGD | FP32 | 64 | sum | 245,210 | row port beats | 247,983 | 101.1% | the bound |
| SGD | FP32 | 64 | weighted sum | 245,210 | row port beats | 247,983 | 101.1% | the bound |
| SGD | FP32 | 1,024 | sum | 15,380 | row port beats | 15,625 | 101.6% | the bound |
| SGD | FP32 | 1,024 | weighted sum | 15,380 | row port beats | 15,625 | 101.6% | the bound |
| SGD | BF16 | 64 | sum | 320,000 | hazard entries | 248,786 | 77.7% | row path, 16 elements a cycle |
| SGD | BF16 | 64 | weighted sum | 320,000 | hazard entries | 248,786 | 77.7% | row path, 16 elements a cycle |
| SGD | BF16 | 1,024 | sum | 30,288 | row port beats | 15,625 | 51.6% | row path, 16 elements a cycle |
| SGD | BF16 | 1,024 | weighted sum | 30,288 | row port beats | 15,625 | 51.6% | row path, 16 elements a cycle |
| Adagrad | FP32 | 64 | sum | 160,000 | write commands | 157,048 | 98.2% | the bound |
| Adagrad | FP32 | 64 | weighted sum | 160,000 | write commands | 62,512 | 39.1% | sum of squares, 4 elements a cycle |
| Adagrad | FP32 | 1,024 | sum | 15,147 | row port beats | 15,625 | 103.2% | the bound |
| Adagrad | FP32 | 1,024 | weighted sum | 15,147 | row port beats | 3,906 | 25.8% | sum of squares, 4 elements a cycle |
| Adagrad | BF16 | 64 | sum | 160,000 | write commands | 163,650 | 102.3% | the bound |
| Adagrad | BF16 | 64 | weighted sum | 160,000 | write commands | 62,506 | 39.1% | sum of squares, 4 elements a cycle |
| Adagrad | BF16 | 1,024 | sum | 29,398 | row port beats | 15,625 | 53.1% | row path, 16 elements a cycle |
| Adagrad | BF16 | 1,024 | weighted sum | 29,398 | row port beats | 3,906 | 13.3% | sum of squares, 4 elements a cycle |

The "limit reached" column names the unit inside the block that sets the rate where the
bound is not reached, as worked out from the update unit's widths and queue depths. A rate a
few percent over a row-port bound comes from each bag's gradient read, which the bound counts
and which falls outside the measured window. Why BF16 Adagrad at D = 64 passes its
write-command bound by 2.3% has not been traced. The SGD figures are from `make test`, and the Adagrad
figures from `bwd_rate_adagrad` run alone with `make test TEST_ARGS='--only bwd_rate_adagrad'`.

## Layout

`make pnr` lays out one shipped build on ASAP7. It synthesizes the build, keeps the inner
stages of synthesis beside the netlist for the equivalence check, and then runs the stock
OpenROAD flow scripts with the team's router in place of OpenROAD. The tools, and the make
variables that choose the build, the output folder and a lock for shared machines, are
described in `tools/README.rst`. The layout reads one configuration, `syn/pnr/config.mk`, and
the constraints of synthesis, `syn/constraints.sdc`, and both keep to OpenROAD's own commands
and variables.

```
make pnr                              # reduced inference build
make pnr PNR_BUILD=train_reduced      # reduced training build
make pnr-report                       # the table below, from the last run
```

The clock is 1,739 ps (575 MHz) and is timed at two corners, WC (slow cells, 0.63 V, 100 C)
and BC (fast cells, 0.77 V, 25 C). Every input has a maximum delay of 20% and a minimum of 5%
of the period, and every output a maximum of 20% and a minimum of 0%. The one timing
exception is the false path from `rst_ni`, whose release passes through the reset
synchronizer. The reset nets are not buffered until placement, so the stages before it time
data pins only, and recovery and removal checks count from the placement repair on
(`syn/pnr/data_pins.tcl`). Synthesis for layout runs under a 5% late derate, as room for what
layout loses against the estimate of synthesis. The layout is timed without it.

Every array over 4,096 bits is a macro behind the RAM wrappers. The reduced inference build
holds 20 `fakeram7_256x256`, 125 `fakeregfile_128x64` and 9 `fakeregfile_32x46`.

A build passes when every net is routed, the router reports no DRC violation, no setup or hold
slack is negative at WC or BC, and the routed netlist is proved equal to its RTL. `make
pnr-report` prints the figures below from the flow's reports and fails on a missing report or
section, an unparsed line or a failed criterion. It reads the equivalence result from
`build/signoff/cur_build_<build>/routed/equivalence.txt`, which the sign-off run writes.

A run leaves its files in `build/pnr/cur_build_<build>/`, outside the repository. No pictures
of the layout are drawn or kept.

| File | Contents |
|---|---|
| `synth/cur_build_<build>.v`, `synth/stages/` | synthesized netlist and the inner stages of synthesis |
| `cur_build_<build>_routed.v`, `cur_build_<build>_routed.def` | routed netlist without fill and tap cells, and routed layout |
| `flow.log`, `logs/`, `reports/`, `results/` | the flow's log, logs of each stage, reports and databases |

The reduced inference build was laid out from an earlier tree, before the in-range reads of the
post unit and the stream port and the reset of TLAST. It has about 525,000 cells after
synthesis, past the 40,000 at which a build may be laid out in parts, and it is laid out whole
from one configuration. The flow took 35 minutes up to global routing. Its detailed routing did
not close (see the known issues), so the row below gives slack after global routing, with wires
estimated from the placement and the clock tree propagated, and not at the end of the flow. The
slack figures come from `syn/pnr/summary.tcl`, run by hand on the database that `make pnr` wrote
after global routing, and the violation count from the router's report of `make pnr`, resumed
from global routing with `DETAILED_ROUTE_END_ITERATION=6`.

| Build | Laid out | Cells | Core area (um2) | Macros | WC setup WNS / TNS (ps) | WC hold WNS (ps) | BC setup WNS (ps) | BC hold WNS / TNS (ps) | Unrouted nets | Router DRC violations | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|
| Reduced inference (`make pnr`) | whole | 607,548 | 334,883 | 154 | +54.5 / 0 (after global routing) | +43.1 (after global routing) | +592.6 (after global routing) | +12.8 / 0 (after global routing) | not finished | 12,115 after 6 iterations | not run |

The reduced training build has about 1.14 million cells after synthesis. It has not been laid
out whole, because at twice the inference build's size it would take well over the hour that a
whole layout may take here. Its training units are laid out one at a time instead, from the
same configuration and constraints, each synthesized alone with
`make synth SYNTH_TOP=<unit> SYNTH_SOURCES= SYNTH_F=rtl/cur_sls_train.f
SYNTH_OUT=build/pnr/<unit>/synth` and laid out with `make pnr-layout PNR_TOP=<unit>`. Every unit
port gets the constraints' port budgets, which is stricter than the timing it sees inside the
build. A unit alone carries the whole job table on its ports, which is not a port inside the
build, so two units need a larger die (`CORE_UTILIZATION=20` on the make command line) to place
their pins. These layouts were made before WLAST was reset in the write port.

| Unit | Core utilization | Cells | WC setup / hold (ps) | BC setup / hold (ps) | Unrouted nets | Router DRC violations |
|---|---|---|---|---|---|---|
| `cur_update_sum` (ordered sum of squares) | 50% | 65,182 | +172 / +37 | +905 / +16 | 0 | 0 |
| `cur_out_axi` (write port) | 20% | 55,137 | +91 / +48 | +780 / +12 | 0 | 0 |
| `cur_update_ctl_front` (update front end) | 50% | not finished | met after global routing | not finished | not finished | 1,241 (82 shorts), nearly all on M4 near the die edge |
| `cur_update_grad` (gradient loader) | 20% | not finished | met after global routing | not finished | some | 1,586 (199 shorts) |

The rest of the update unit has not been laid out.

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
| `cur_build_train_reduced` | `gls_train` | one forward job, then one Adagrad backward job on the same table |

Both tests also run on the RTL under `make test`. To check a synthesized netlist, synthesize
with `SYNTH_STAGES` so that the stages are kept, then run the checks:

```
SYNTH_STAGES=build/syn/cur_build_reduced/stages make synth SYNTH_TOP=cur_build_reduced
make signoff SIGNOFF_TOP=cur_build_reduced
```

`make synth` fails where the estimate misses the clock (see Synthesis above), but it still
writes the netlist that these checks read.

After layout, point the checks at the routed netlist and at the stages of its synthesis:

```
make signoff SIGNOFF_TOP=cur_build_reduced SIGNOFF_STAGE=routed \
  SIGNOFF_NETLIST=path/to/routed.v SIGNOFF_HINTS=path/to/stages
```

The results go to `build/signoff/TOP/STAGE/`. `equivalence.txt` holds the netlist, the result
(`pass`, `not-equivalent`, `no-answer` or `not-run`), the exit code and the seconds taken, and
the layout report reads it. `gate_level.txt` holds the result, cycles, seconds and the number
of cycles checked for X of each test, and `result.txt` joins both. The gate-level run does not
check timing (no delays are annotated), and it covers only what its two tests exercise.

### Sign-off results

| Netlist | Check | Result | Command |
|---|---|---|---|
| `cur_build_reduced`, synthesized (515,432 cells) | gate-level run, `gls_forward` | pass, 3,326 cycles in 80 s, no X on the 3,317 cycles after reset | `make signoff SIGNOFF_TOP=cur_build_reduced` |
| `cur_build_reduced`, synthesized | equivalence | not proved: no answer after 2,901 s, then stopped | `make signoff SIGNOFF_TOP=cur_build_reduced` |
| `cur_build_reduced`, synthesized | equivalence, memory budget of 9 GB, no reset named | no answer after 1,163 s (exit 2) | `make signoff-eq SIGNOFF_TOP=cur_build_reduced EQ_BUDGET=1200 EQ_MEMORY=9` |
| `cur_build_reduced`, synthesized | equivalence, memory budget of 9 GB, reset held for four cycles | no answer, wall budget of 540 s used up (exit 2) | `make signoff-eq SIGNOFF_TOP=cur_build_reduced EQ_BUDGET=540 EQ_MEMORY=9` |
| `cur_build_train_reduced`, synthesized (1,131,202 cells) | gate-level run, `gls_train` | pass, 5,928 cycles in 111 s, no X on the 5,919 cycles after reset | `make signoff SIGNOFF_TOP=cur_build_train_reduced` |
| `cur_build_train_reduced`, synthesized | equivalence | not proved: no answer after 896 s, then stopped | `make signoff SIGNOFF_TOP=cur_build_train_reduced EQ_BUDGET=2400` |

Both gate-level runs take as many cycles as the same tests on the RTL. The routed netlists have
not been checked yet.

## Release 1.0

This is version 1.0 of the block, and its VERSION register reads 0x00010000. Every feature of
the requirements is built. The table gives each check that a release passes, with its result
on the release tree and the make target that measured it. The first six are one run of
`.ci/run` on 8 cores.

| Check | Result | Make target |
|---|---|---|
| Lint, Verilator `-Wall` and slang, 15 builds | pass, 30 runs | `make lint` |
| Latches, loops, undriven and multiply driven nets, 15 builds | pass, 15 builds | `make elab` |
| Unit and top-level tests | 106 passed, 0 failed, and the 2 listed known issues `bwd_rate_sgd` and `bwd_rate_adagrad` fail | `make test` |
| Line, branch and cover point coverage | 99.2% of lines, 98.5% of branches, 144 of 144 cover points | `make coverage` |
| Formal proofs, bounded | 16 tasks pass, at depths of 9 to 20 cycles | `make formal` |
| Mutants | 42 killed, 2 proved equivalent, 2 waived, 0 survived | `make mutants` |
| Synthesis at 575 MHz, default inference and training builds | met with 30 ps and 28 ps to spare | `make synth` |
| Layout at 575 MHz, both corners, routed netlist equal to its RTL | not passed: the reduced inference build's detailed routing does not close, and the reduced training build has not been laid out whole | `make pnr` |
| Gate-level run from X of the synthesized reduced builds | pass, no X on any control output after reset | `make signoff` |
| Equivalence of netlist and RTL | not proved | `make signoff` |

## Known issues

Each line is a limit of this release, with its reason. None of them is a data corruption or a
hang.

- `make pnr` does not pass. The reduced inference build's detailed routing did not close after
  two attempts. The router left 12,115 violations at its limit of six iterations, and the flow
  stopped on unrouted nets before its final reports. Nearly all are spacing faults to fixed
  shapes on M4 within 3 um of the RAM macros, whose pins and blockages lie on M4, with the
  required halo of 2 um. Without an iteration limit the router was stopped at 8 GB of memory
  after five iterations with 10,421 violations left. The best figures, after global routing,
  are in the layout table.
- The reduced training build (1.14 million cells) has not been laid out whole, and of its
  units only the sum of squares and the write port have routed clean (see Layout).
- No netlist has been proved equal to its RTL. On the reduced builds the equivalence checker
  gave no answer within its budget, or was stopped for want of memory on a shared machine. No
  unit-by-unit proof and no open tool has been tried.
- No routed netlist exists, so none has had the equivalence check or the gate-level run.
- The reduced inference build misses the clock by 12 ps on the synthesis estimate, in an FP
  adder of the unpack unit. After global routing the same build had 54.5 ps of setup slack at
  WC, on an earlier tree.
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
  11,024 and 11,007 reads against 19,382 and 18,922 on ports 1 and 2, so reducer 0 takes
  about 15% more rows than the others, not twice as many. Arrived rows wait in the reorder
  buffers of ports 0 and 3 (about 60 beats for about 300 cycles on average, against none on
  ports 1 and 2), so the limit lies at reducer 0's input and not in the ports. It has not been
  traced further.
- Unpacking an INT8 or INT4 row takes one cycle more than its lines need, because the beat
  that carries the scale and bias carries no line.
- Two mutants (m22 and m25) are waived, because they change only the cycle in which a weighted
  chunk takes its slot and never a result or the order at a port. Two more (m02 and m20) are
  proved equivalent to the design in every `make mutants` run.
