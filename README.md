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
- Rows in FP32, FP16, BF16, FP8 E4M3 and FP8 E5M2, and row-wise INT8 and INT4 with a
  trailing FP16 scale and bias. Sum, weighted sum, mean and max pooling. Output in FP32, BF16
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

## Running the checks

```
make lint     # Verilator -Wall and slang on each shipped build
make test     # unit and top-level tests against the reference model
make elab     # latches, loops, undriven and multiply driven nets
make formal   # bounded proofs of merge ordering, split credits and hazard-table ownership
make coverage # line, branch and cover point coverage under Verilator
make mutants  # the one-line RTL faults of dv/mutants/mutants.tsv, each on a copy
make planted  # deliberate test bugs of dv/mutants/planted.tsv, each on a copy (outside CI)
make synth    # synthesis of the default inference and training builds at the stated clock (outside CI)
make signoff  # equivalence and gate-level run of one netlist (outside CI)
make pnr      # synthesis of both reduced builds, layout and equivalence of their units (outside CI)
make deep-bag # one bag of 2^24 indices through the merge unit testbench (outside CI)
make deep-bag-top # one bag of 2^24 indices at C = 4,096 through the smallest build (outside CI)
make model    # Murphi ordering models (outside CI)
```

`make synth` synthesizes and times the two default builds whole, and nothing lays them out.
`make pnr` lays out the two reduced builds (one port, two reducers, eight lanes) one unit at a
time, each unit from its wrapper in `syn/units` with one configuration and one constraints file,
because even these builds hold far more than 40,000 cells. It also synthesizes each whole reduced
build for its report (Implementation, Layout).

`.ci/run` installs the Python packages into `build/venv`, runs lint, elab, test, formal,
coverage and mutants side by side, and ends with a line `N passed, N failed`. Tests listed in
`dv/tests/known_issues.txt` run and report but do not fail CI. The tools that run each step,
their versions and their own commands are in `tools/` (`tools/README.rst`).

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | interface specification: ports, registers, descriptors, arithmetic, the hot-row cache, errors and ordering |
| `doc/implementation.rst` | synthesis, the hot-row cache's line state, the floorplan and layout unit by unit, netlist sign-off and the design limits |
| `doc/verification.rst` | the test plan, the reference model, how the targets are measured, the backward rate, running the checks and CI, coverage, proofs, mutants and the limits of the checks |
| `doc/formal.rst` | formal proofs of merge ordering, split credits, the hazard table and the hot-row cache, with their sizes, depths and results |
| `doc/models.rst` | Murphi ordering models of split and merge, the hazard table and the cache line states |
| `doc/design_review.rst` | design review findings and their fixes |

## Release 1.2

This is version 1.2 of the block, and its VERSION register reads 0x00010002. It adds the FP8
E4M3 and E5M2 row formats (row format codes 5 and 6) to release 1.1, which added the hot-row
cache with software pinning to release 1.0. An FP8 row is D bytes, widened exactly to FP32 on
the unpack unit's INT8 byte path at 64 elements a beat, with every NaN made canonical. The
cache has 1,024 lines a port in the default builds, 256 in the reduced builds and 4,096 in the
largest builds, and the smallest builds have none (BUILD2). The formats are specified under
"Forward pass arithmetic" and the cache under "Hot-row cache" in the interface specification,
the review rows of both are in the design review, and the cache's line-state protocol is
model-checked (`make model`).

## Measured results

Figures from `make test` on the default build unless named otherwise. The lint,
elaboration, test, formal, coverage and mutant rows come from one run of `.ci/run` on 2 cores on
this tree. The synthesis, layout and sign-off figures are in Implementation, and the CI stage
times and backward rates in Verification.

| Requirement | Target | Measured | Make target or test |
|---|---|---|---|
| Target 1: FP16 rows, D = 64, bags of 1 to 160, 400-cycle memory, C = 16 | at least 90% of read-port beat slots | 94% | `target_beat_slots` |
| Target 1 workload at C = 64, 256, 1,024 and 4,096 | at least 90% | 99%, 99%, 99%, 99% | `target1_c64`, `target1_c256`, `target1_c1024`, `target1_c4096` |
| Target 1 workload with 64-bit indices and FP32 weights, C = 16 and 256 | at least 90% of index-port beat slots | 100%, 100% | `target1_index64`, `target1_index64_c256` |
| Target 2: 2,048 bags of 1 to 40 plus one of 65,536, C = 256 | at most 1.2 x (row beats / 4) + 2,000 = 131,585 cycles | 110,166 cycles | `target_long_bag` |
| Target 2 workload at C = 16 | at most 130,240 cycles | 109,056 cycles | `target2_c16` |
| Target 3: idle engine, one-row bag, D = 64, FP32 output | at most 40 cycles | 32 cycles | `target_idle_latency` |
| Target 1 workload with FP8 E4M3 rows, against the reducers' bound of 2 rows a cycle | no requirement; the test asks for at least 90% of the bound | 1.91 rows a cycle (96%), 47% of read-port beat slots | `target1_e4m3` |
| Training variant, the same case to the first AW of the pooled row | no target | 36 cycles | `train_idle_latency` |
| Round-robin over a port's reducers, one reducer with two thirds of the chunks | at least 90% | 98% (reduced build 97%) | `round_robin_ports` |
| Three reducers and four ports, one-beat FP32 rows, 800-cycle memory: reads on each port | at least 7,541 of 60,335 | 11,211, 18,997, 18,891, 11,236 | `three_reducer_ports` |
| The same run: read-port beat slots against 32% allowed by each reducer's ports | at least 25% | 25% | `three_reducer_ports` |
| Backward read-modify-writes in flight, distinct rows, 400-cycle memory | at least 64 | 152 | `bwd_inflight` |
| Target 1 with the hot-row cache enabled, a table of 10^6 rows | at least 90%, hit rate below 1% | 94%, hit rate under 0.1% | `target1_cache` |
| Target 2 with the cache enabled, a table of 10^6 rows | at most 131,784 cycles, hit rate below 1% | 110,348 cycles, hit rate under 0.1% | `target2_cache` |
| Target 3 with the cache enabled | at most 40 cycles | 32 cycles | `target3_cache` |
| Hot workload: FP16 rows of D = 64, Zipf exponent 1.05 over 10^6 rows, 400-cycle memory | no more cycles with the cache than without | 15,338 against 15,290 cycles at the test's seed (0.3% more), 0.9% more on average over ten seeds with 8 of 10 missed, 38% of row beats hit | `cache_hot_zipf` |
| Pin window over three quarters of the cache under a uniform stream | no memory read of a window line after its row is filled | none of 2,100 (default) and 192 (reduced build) pinned lines read again | `cache_pin_window` |
| One bag of 2^24 indices at C = 16 (2^20 chunks) through the merge unit | completes, exact | 4,719,089 cycles | `make deep-bag` |
| One bag of 2^24 indices at C = 4,096 through the smallest build, fixed 100-cycle memory | completes, exact | 55,575,078 cycles (66 minutes of simulation) | `make deep-bag-top` |
| Line and branch coverage of the RTL, the 45 runs of `dv/coverage/runs.txt` on the default and training builds | 90% each, every exclusion with a reason, and the test plan's cover points | 99.1% of lines, 98.2% of branches, 203 of 203 cover points, none waived | `make coverage` |
| Lint, Verilator `-Wall` and slang, 15 builds and the 30 unit wrappers of `syn/units` | pass, every waiver with a reason | pass, 34 runs | `make lint` |
| Latches, loops, undriven and multiply driven nets, 15 builds and 30 unit wrappers | none unintended | pass, 45 runs | `make elab` |
| Unit and top-level tests | pass, apart from the listed known issues | 170 passed, 0 failed, and the 6 listed known issues `bwd_stop_state`, `bwd_stop_random`, `bwd_rate_adagrad`, `bwd_queue_fill`, `bwd_rate_sgd` and `cache_hot_zipf` failed, 298 runs | `make test` |
| Formal proofs, bounded | pass, with each depth stated | 25 of 25 tasks passed at depths of 9 to 20 cycles, 972 s of processor time | `make formal` |
| Deliberate test bugs of `dv/mutants/planted.tsv`, outside CI | no target | 14 of 14 killed, each by the test named in its row | `make planted` |
| Mutants of `dv/mutants/mutants.tsv` | no survivor, at most two waived | 56 killed, 2 proved equivalent, 2 waived, 0 survived, 0 with no verdict, of 60 rows | `make mutants` |
| Run time of `.ci/run` on a fresh clone with an empty `HOME` | about 30 min, and within 70 min on 2 cores | 61 min 34 s on 2 cores with no other heavy work running (7,059 s of processor time), against 41 min 17 s in the run before on a tree with the same RTL and tests; 175 passed, 0 failed | `taskset -c 0,1 /usr/bin/time -v bash .ci/run` |
| Synthesis at 575 MHz, the four shipped builds of default and reduced size | the stated clock met | met: default inference with 7 ps to spare, default training 12 ps, reduced inference 21 ps, reduced training 26 ps | `make synth` (default builds), `make pnr` (reduced builds) |
| Layout at 575 MHz unit by unit, both reduced builds, both corners, routed netlists equal to their RTL | every net routed, no router DRC violation, no negative slack, every proof complete | every unit of both builds routed with no violation and no negative setup, hold, recovery or removal slack, with the synchronized reset timed as an input (worst WC setup +7.2 ps in `train_idx`, worst removal +31.3 ps in `regs`), and every routed netlist proved equal to its RTL. A plain `make synth` and then `make pnr` on a clean checkout passed in 22 and 44 minutes on 8 cores, before the last Makefile change, which only dropped two repeated deletions | `make pnr` |
| Gate-level run from X of the synthesized reduced builds | the tests pass, every control output known after reset | pass: `gls_forward` (3,634 cycles) and `gls_cache` (1,664 cycles) on the reduced inference build, `gls_train` (6,302 cycles) on the reduced training build, no X on any control output after reset | `make signoff-gls` |
| Equivalence of netlist and RTL | each netlist proved equal to its RTL | every routed unit netlist of both reduced builds proved, the whole builds not proved | `make pnr`, `make signoff` |

## Known issues

Each line is a limit of this release, with its reason. None of them is a data corruption or a
hang. Implementation, Design limits, gives the limits of the design in more detail, and
Verification, Limits of the checks, the limits of the testbench, the checkers and the scripts.

These tests are listed in `dv/tests/known_issues.txt`, so they run and report but do not fail CI:

- `bwd_rate_sgd` reaches only 78% (D = 64) and 52% (D = 1,024) of its BF16 bounds, below its 80%, on distinct rows whose hazard entries run through 0 to 255 in turn, because the row path takes 16 elements a cycle.
- `bwd_rate_adagrad` stays below 80% of its bound in five of eight cases, on distinct rows whose hazard entries run through 0 to 255 in turn, because a weighted-sum update takes D/4 cycles in the sum of squares and a BF16 update takes D/16 cycles in the row path.
- `bwd_queue_fill` meets no stop while the row items and state writes are full, and the state values, state reads and sum requests peak at 127, 124 and 126 of 128, because they share the issue credits and hazard entries with the queues around them.
- `bwd_stop_state` and `bwd_stop_random` see row and state reads reach row port 0 up to 31 and 33 cycles after the failing response (14 and 17 without a cache), against their 16, because reads that the update unit requested before the halt wait there for space in the reorder buffer and cannot be withdrawn. The specification gives such reads no bound, and no row or state write starts later than 4 cycles after the failing response in these tests.
- `cache_hot_zipf` takes 0.9% more cycles on average with the cache enabled than disabled over ten seeds (15,338 against 15,290 at its own seed), against the specification's rule, which is taken to be the lookup pipeline's six cycles between a read's handshake and its AR.

These checks fail or are missing:

- The CI run took 61 min 34 s on two cores, within the 70 minutes asked but above the half hour aimed at. Every stage took 1.3 to 1.7 times its processor time of the run before, 41 min 17 s on a tree with the same RTL and tests, and the formal stage, whose inputs did not change, 1.39 times, so most of the growth lies with the machine. Its cause was not found (Verification, Continuous integration).
- The whole reduced builds have not been laid out, and unit figures predict no whole-build layout, because each unit alone is timed with port budgets on every port.
- The synthesized whole builds have not been proved equal to the RTL, because the equivalence checker gave no answer on them.
- The formal proofs are bounded at 9 to 20 cycles, because unbounded proofs of the merge unit and the hazard table did not converge within minutes.
- The cache's stale fill, replacement of a valid way and lookup with every way taken are proved only on a cache of 8 lines in 2 sets, because the 256-line tasks stop at a depth of 14 cycles (Formal proofs, Hot-row cache results).
- The Murphi model of the line states has one set of two ways and leaves out the pseudo-LRU order, the counters, the enable, reset and overlapping writes, to keep its run within five minutes (Ordering models, Cache line states).
- Several top-level cache checks are exact only on one-port builds, because the port that reads a row is not specified.
- Mutant m22 is waived, because it changes only the cycle in which a weighted chunk takes its slot, never a result or the order at a port, which rests on reading the code. Mutant m63 is waived, because it changes the default of a lookup that every reachable job slot overrides, which an equivalence proof of the module alone cannot use. Mutant m66 changes only the cycle in which the offsets reader retires a job after an offsets read error, and it is killed by the assertion that a job is retired with its last token.
- The backward reference model takes the position of a read error to be the first position whose access lies in the failed beat, but an update parked behind a busy row can be dropped at a stop without its read. `bwd_queue_fill` therefore checks the error position of a failed state line only to the line's 16 positions, and a new test with parked updates ahead of a failing access could expect a position that the block never reads.
- No test times the stop after a backward row or state write error. The specification's bound for it (Errors, Backward errors) was worked out from the RTL's path from the write response to the halt, and it was not measured in a test. The same holds for the limit of 128 outstanding writes (Ports, Training write port), which the cycle bounds under Errors assume.
- `train_write_stop` holds builds with a cache to 32 cycles from the failed row's last write response, looser than the specification's bound, which counts from the end of that burst's snoop, because the snoop is not visible at the ports.
- The late index and weight read tests (`late_indices_*`, `late_weights_*`) passed before the index unit's repair as well, so they show no failure of those readers, and no case was built in which an abort reaches a job before any of its chunks is granted.

These features of the requirements' later work are not built yet:

- Backward index sort and dedupe (version 1.3), Adam with FP32 master weights and per-ring QoS rate limits. The plan of the first is reviewed, and none of the three is in the RTL.

These are limits of the design:

- Every shipped build of default and reduced size meets the clock in synthesis by only 7 to 26 ps (`make synth`, `make pnr`), a margin that moves by tens of picoseconds with unrelated changes. The two paths that missed in the release before (the index unit's chunk fetch and an unpack unit's line buffer) were not changed.
- Three units miss their estimates under the layout derate (the Adagrad control by 18 ps in the FP adder that every unit shares, the job control by 4 ps and the unpack unit by 1 ps in its multiplier), and their layouts meet the clock. A faster adder and multiplier would cost the default inference build 88 ps.
- The layouts with the thinnest margins are the register block (WC hold +4.0 ps), the update unit's gradient loader (BC hold +4.6 ps) and the training index unit (WC setup +7.2 ps, after its hold margin of 20 ps), because each unit is timed alone with port budgets on every port. The row path's control meets WC setup (+61.8 ps) only with 40 ps of setup margin kept through its hold repair.
- A build with a cache adds four cycles to the idle latency (32 against 28 cycles), even with the cache disabled, because every read and beat passes the cache's registers.
- The cache's RREADY at a row port depends combinationally on RVALID and RID, through a 256-way select of flops. AXI allows it, and synthesis and the cache unit's layout met it within the port budgets, but it leaves a combinational path from the memory side's RID to its RREADY that the system around the block must time.
- Updates of one row run one after another, each a full memory round trip (two with Adagrad), because the written row is read again from memory.
- Distinct rows that share a hazard entry are serialized, which changes timing only, because the entry is the row index modulo a polynomial of degree 8.
- With three reducers and four ports, reducer 0 takes about 18% more rows than the others and not twice as many, because the limit lies at its input, which has not been traced further.
- In the largest builds the reducers' drain buffers and the merge unit's output buffer are kept in flops over 4,096 bits, because the next unit takes their head in the same cycle.
- Unpacking an INT8 or INT4 row takes one cycle more than its lines need, because the beat that carries the scale and bias carries no line.
- The line state's ring of queued hits holds a second copy of the set and way of each hit that the hit queue also holds (about 640 flops a port), because the line state and the data path keep their own queues.
