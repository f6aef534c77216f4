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
          APB4                                               irq[3:0]
           |                                                    ^
      +---------+   descriptors, completions (128-bit AXI4)     |
      |  regs   |<------------------------------+---------------+
      +---------+                               |
           | jobs                               |
      +---------+  bag lengths  +---------+     |   index quads
      |   idx   |-------------->|  split  |-----+------------------+
      +---------+               +---------+  fetch, grants         |
           ^ offsets, indices        | admissions        +-------------+  AR   P x 512-bit
           | (128-bit AXI4)          |                   |  gather[p]  |-----> AXI4 read
           |                         |                   +-------------+          |
           |                         |                   |    rob[p]   |<---------+ R
           |                         |                   +-------------+
           |                         |                          | rows in issue order
           |                         |           +--------------+--------------+
           |                         |           v                             v
           |                         |    +-------------+               +-------------+
           |                         |    | unpack[r]   |      ...      | unpack[r']  |
           |                         |    | reduce[r]   |               | reduce[r']  |
           |                         |    +-------------+               +-------------+
           |                         v           | chunk partials              |
           |                   +-----------+<----+-----------------------------+
           |                   |   merge   |  pairwise combine, bag order
           |                   +-----------+
           |                         | pooled rows
           |                   +-----------+      +-----------+
           |                   |   post    |----->|    out    |----> AXI4-Stream, or
           |                   +-----------+      +-----------+      AXI4 write (training)
           |                                            ^
           |  backward index positions  +-----------+   | table and state writes
           +--------------------------->|  update   |---+
                                        +-----------+
                                  reads and rows via port 0 (training)
```

## Features

- Four descriptor rings in memory with doorbells, in-order completion queues, error records,
  one interrupt and one software abort per ring, behind an APB4 register block
  (`sw/cur_sls_regs.h`).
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
- Build parameters: 1, 2 or 4 read ports, 2 to 16 reducers, 8, 16 or 32 lanes, 32 to 256
  reads in flight per port, 2 to 8 jobs in flight. The shipped builds are the default,
  reduced, smallest and largest builds of each variant (`syn/builds`), and seven more inference
  builds across the range are linted, elaborated and compared with the default build.

The specification is `doc/interface.rst`. The design review is `doc/design_review.rst`, the
ordering models are described in `doc/models.rst` and the proofs in `doc/formal.rst`.

## Running the checks

```
make lint     # Verilator -Wall and slang on each shipped build
make test     # unit and top-level tests against the reference model
make elab     # latches, loops, undriven and multiply driven nets
make formal   # bounded proofs of merge ordering, split credits and hazard-table ownership
make coverage # line, branch and cover point coverage under Verilator
make mutants  # the one-line RTL faults of dv/mutants/mutants.tsv, each on a copy
make synth    # synthesis of the default build at the stated clock (outside CI)
make signoff  # equivalence and gate-level run of one netlist (outside CI)
make deep-bag # one bag of 2^24 indices through the merge unit testbench
make model    # Murphi ordering models (outside CI)
```

`make test` is the test command. `.ci/run` installs the Python packages into `build/venv`,
runs lint, elab, test, formal, coverage and mutants, and ends with a line
`N passed, N failed`. Tests listed in `dv/tests/known_issues.txt` run and report but do not
fail CI. The tools that run each
step, and their versions, are listed in `tools/README.rst`.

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

`make synth` fails where the estimate misses the clock (by 20 ps on `cur_build_reduced` and
5 ps on `cur_build_train_reduced`), but it still writes the netlist that these checks read.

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
| Backward read-modify-writes in flight, distinct rows, 400-cycle memory | at least 64 | 141 | `bwd_inflight` |
| One bag of 2^24 indices at C = 16 (2^20 chunks) through the merge unit | completes, exact | 4,719,089 cycles | `make deep-bag` (also in `dv/unit/merge`) |
| Line and branch coverage of the RTL, default, reduced and training builds | 90% each | 99.4% lines, 98.5% branches, 144 of 144 cover points (inference 119, training 25) | `make coverage` |
| Clock of the default inference build, ASAP7 slow corner, synthesis estimate | 575 MHz (1,739 ps) | met with 15 ps of slack (2.24 million cells) | `make synth` |
| Clock of the default training build, ASAP7 slow corner, synthesis estimate | 575 MHz (1,739 ps) | met with 4 ps of slack (2.86 million cells) | `make synth SYNTH_TOP=cur_build_train_default` |

## Known issues

- `make pnr` (place and route of the reduced build, equivalence of the routed netlist, and the
  gate-level test started from X) has not been set up or run.
- Equivalence of the netlists with their RTL has not been proved. On the shared machine the
  checker's stage-by-stage proof was stopped by the kernel for want of memory (twice on the
  reduced inference build, once on the reduced training build), and the whole proof without
  it gave no answer before it was stopped. `tools/README.rst` gives the details. No open tool
  has stood in yet, and no build has been proved unit by unit.
- The routed netlists have not been checked, because no layout had finished. Layout so far
  started from RTL in which TLAST and WLAST were not yet reset, and the X check fails on a
  netlist of that RTL (TLAST was X in the first cycle after reset).
- `make synth` meets the clock by an estimate of the layout, with 15 ps (inference) and 4 ps
  (training) to spare. Hold timing is not checked before layout, and `make synth` is not part
  of CI. The two figures were measured on the tree before the last changes to the one-way
  arbiter and the one-reducer gather, which the default builds do not instantiate, and before
  the software-abort guard in split was committed (it was read from the working tree).
- The formal proofs are bounded (depths 9 to 20 cycles, listed in `doc/formal.rst`).
- Backward throughput has no target, and no test measures its rate beyond the updates in
  flight. Updates of one row run one after another, each a full memory round trip (two with
  Adagrad), because the written row is read again from memory.
- The hazard table's entry is the XOR of the index bytes, so a stride such as 257 maps
  distinct rows to one entry and serializes them. Results are unaffected.
- After a pooled-row write error, a row whose first burst is already out still sends its
  second burst when it crosses 4 KB. The specification lets rows after the failing bag land.
- The write side of the testbench's memory applies data when the W beats arrive, not when the
  response is sent, so a read that overtook a write response would still see new data. The
  backward tests check read order against pending writes separately (`dv/tb/tb_update_flight.sv`).
- A bag of 2^24 indices has run through the merge unit only. At the top level (C = 4,096) it
  would take about 8.4 million cycles and hours of simulation, so it was not run.
- Synthesis still warns that a line part-select in `cur_post` and a read in `cur_out_stream`
  may pass the end of their arrays. The job-table and merge-stack reads no longer do.
- An INT8 or INT4 row costs its unpack one extra cycle, because the beat that carries the scale
  and bias carries no line.
- Two mutants (m22, m25) are waived because they change only when a weighted chunk takes its
  slot, never a result. Two more (m02, m20) are proved equivalent by `dv/mutants/equiv.sh`.
