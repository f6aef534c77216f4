# Curassow-SLS

Curassow-SLS is an embedding-bag gather and reduction engine in SystemVerilog. It reads
embedding rows through up to four 512-bit AXI4 read ports, reduces each bag of indices into
one pooled row on a set of FP32 reducers, combines the reducers' chunk results in a fixed
pairwise order, and streams the pooled rows in bag order on a 512-bit AXI4-Stream port. Every
pooled row is bit-identical for a given job and chunk size, whatever the build, the load or
the memory timing.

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
           |                   |   post    |----->|    out    |----> AXI4-Stream
           |                   +-----------+      +-----------+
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
- Build parameters: 1, 2 or 4 read ports, 2 to 16 reducers, 8, 16 or 32 lanes, 32 to 256
  reads in flight per port, 2 to 8 jobs in flight.

The specification is `doc/interface.rst`. The design review is `doc/design_review.rst`, the
ordering models are described in `doc/models.rst` and the proofs in `doc/formal.rst`.

## Running the checks

```
make lint     # Verilator -Wall and slang on each shipped build
make test     # unit and top-level tests against the reference model
make elab     # latches, loops, undriven and multiply driven nets
make formal   # bounded proofs of merge ordering and split credits
make coverage # line, branch and cover point coverage under Verilator
make mutants  # the one-line RTL faults of dv/mutants/mutants.tsv, each on a copy
make synth    # synthesis of the default build at the stated clock (outside CI)
make model    # Murphi ordering models (outside CI)
```

`make test` is the test command. `.ci/run` installs the Python packages into `build/venv`,
runs lint, elab, test, formal, coverage and mutants, and ends with a line
`N passed, N failed`. Tests listed in `dv/tests/known_issues.txt` run and report but do not
fail CI. The tools that run each
step, and their versions, are listed in `tools/README.rst`.

## Measured results

Figures from `make test` on the default build unless named otherwise. Each row names the
test that measured it.

| Requirement | Target | Measured | Test |
|---|---|---|---|
| Target 1: FP16 rows, D = 64, bags of 1 to 160, 400-cycle memory, C = 256 | at least 90% of read-port beat slots | 99% | `target1_c256` |
| Target 1 workload at C = 16 | at least 90% | 56% (missed) | `target_beat_slots` |
| Target 1 workload with 64-bit indices and FP32 weights, C = 16 and 256 | at most the stated 67% bound | 51%, 59% | `target1_index64`, `target1_index64_c256` |
| Target 2: 2,048 bags of 1 to 40 plus one of 65,536, C = 256 | at most 1.2 x (row beats / 4) + 2,000 = 131,585 cycles | 110,616 cycles | `target_long_bag` |
| Target 2 workload at C = 16 | at most 130,240 cycles | 119,574 cycles | `target2_c16` |
| Target 3: idle engine, one-row bag, D = 64, FP32 output | at most 40 cycles | 28 cycles | `target_idle_latency` |
| Round-robin over a port's reducers, one reducer with two thirds of the chunks | at least 90% | 98% (reduced build 97%) | `round_robin_ports` |
| Line and branch coverage of the RTL, default and reduced builds | 90% each | 99.3% lines, 98.1% branches, 116 of 119 cover points | `make coverage` |
| Clock of the default build, ASAP7 slow corner, synthesis estimate | 575 MHz (1,739 ps) | met with 12 ps of slack (2.19 million cells, 444,772 um2 with macros) | `make synth` |

## Known issues

- Target 1 at C = 16 is missed (56% against 90%). Merge now keeps up, and the oldest chunk
  finishing late is what holds the window. At C = 256 the same workload reaches 99%.
- The training variant (`cur_update`, the AXI4 write output and the backward pass) is not built.
  Its ports, descriptor fields and rules are specified, and the hazard-table protocol is
  model-checked, but no RTL or test exists yet.
- `make pnr` (place and route of the reduced build, equivalence of the routed netlist, and the
  gate-level test started from X) has not been set up or run.
- `make synth` meets the clock by an estimate of the layout, with 12 ps to spare on a gather
  address path. Hold timing is not checked before layout, and `make synth` is not part of CI.
- The formal proofs are bounded (depths 9 to 17 cycles, listed in `doc/formal.rst`). The merge
  proofs do not reach a combine, so deep stacks and window wrap are checked only by simulation
  with the same properties bound in.
- An INT8 or INT4 row costs its unpack one extra cycle, because the beat that carries the scale
  and bias carries no line.
- Synthesis warns that some job-table and merge-stack reads may pass the end of their arrays.
  The indices in use are always in range, which the units' assertions check in simulation.
- Under Verilator the job-table stability assertion of the register block fires although the
  entry is unchanged, so the coverage run waives that one assertion (`dv/coverage/sim.sh`).
  `make test` still checks it.
- Three cover points are not hit: SLVERR seen on ports 2 and 3, and a reset while the stream
  is valid.
- Two mutants (m22, m25) are waived because they change only when a weighted chunk takes its
  slot, never a result. Two more (m02, m20) are proved equivalent by `dv/mutants/equiv.sh`.
