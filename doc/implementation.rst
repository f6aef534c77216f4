==============
Implementation
==============

Synthesis
=========

``make synth`` synthesizes one shipped build at the ASAP7 slow corner and times it against the
synthesis tool's estimate of the layout (wires, clock tree and port buffers). It passes only
where that estimate meets the clock.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Clock of 1,739 ps (575 MHz)
     - Latest path
     - Command
   * - Default inference
     - 2,526,351
     - 443,862
     - met with 33 ps to spare
     - weight copy of an unpack unit into its weight multiplier (``g_reducer[0].u_unpack``)
     - ``make synth``
   * - Default training
     - 3,122,802
     - 561,962
     - met with 38 ps to spare
     - inside an unpack lane's weight multiplier (``g_reducer[6].u_unpack.g_lane[13].u_weight``)
     - ``make synth SYNTH_TOP=cur_build_train_default``
   * - Reduced inference
     - 605,539
     - 129,941
     - met with 14 ps to spare
     - the gather unit's low address half (``g_port[0].u_gather.s3_base_q`` to ``s4_low_q``)
     - ``make synth SYNTH_TOP=cur_build_reduced``
   * - Reduced training
     - 1,188,383
     - 260,144
     - met with 0 ps to spare
     - inside a row path lane's scale multiplier (``u_update.u_row.g_lanes[1].u_lanes.g_lane[3].u_scale``)
     - ``make synth SYNTH_TOP=cur_build_train_reduced``

All four figures are from this tree's RTL, with the cache. The runs took 20 min 56 s with a peak
of 19 GB (default training), 2 min 48 s (reduced inference) and 8 min 15 s (reduced training) of
wall time. The default inference build took 7 min 27 s and 7.9 GB in a run before the unpack
change below, and the time of its run after it was not recorded. No synthesis warning is reported. The reduced
training build meets the clock with no margin, and three of the four latest paths lie in the FP
multiplier's first two stages, which are the first place to look when a build misses.

The default inference build missed by 145 ps before the unpack unit registered the line size of
its row (``line_bytes_q``). The row format had chosen the line size, which was compared with
the held byte count, subtracted from it and then used as the shift count of the appended beat
over the whole line buffer. The line size is now loaded with the format at the row's first
beat, and the compare and the subtraction are made ahead of the emit decision, which only
selects the new count. No cycle of the unit changed.

The FP adder's near-path subtract and the multiplier's product sum were also shortened on a
branch, where they met the estimates of the Adagrad control and the row path, but the default
inference build then missed by 88 ps in an unpack unit's weight multiplier, so both were taken
back (see Layout, Results).

The FP adder takes its far-path normalizing shift from a compare of the two aligned operands
instead of the top bit of their difference, and the near-path exponent from one subtraction of
the leading zero count. The count and the carry chain therefore do not feed the exponent
register in series. The plain form missed the clock by 12 ps in the reduced build's unpack
unit. Two million random operand pairs, weighted to subnormal, infinite and near-cancelling
cases, gave the same sums from both forms.

The gather unit adds the table base to the row product in 32-bit halves over three stages, with
the carry into the high half last, so that no stage holds more than one 32-bit add. A single
64-bit add missed the clock by 5 ps in the gather unit of the default build. The update unit's
control between its parts (``row_addr_q`` in ``cur_update_ctl_job``) goes one step further and adds
the cross terms of the row product and the low base in 16-bit halves, with their carries a
stage later, and it reads the state base from the job table a cycle ahead, as it does the table
base. The halves need no extra stage in either unit, and the latency is unchanged.

The hazard table hashes a row index by one parity a bit, each over a mask of index bits worked
out at elaboration, which synthesis builds as a balanced tree. A loop over the remainder had come
out as a chain of about 26 XORs. The hash values are unchanged.

The splitter chooses the reducer of a chunk in two cycles (``cur_split_grant``). The first
registers each reducer's free slot group and the work compare of every pair of reducers. The
second picks the least work in a balanced tree of those compares, and the lower reducer wins a
tie. Each reducer's slot tables are written at that reducer's own free group, so the choice
only selects which reducer writes. A free-group search followed by a chain of least-work
compares in one cycle missed the clock by 132 ps in the default inference build.

Hot-row cache line state
========================

The line state of each cache (``cur_cache_state``) holds four bits a line (valid, pending, drop
and pinned) and three pseudo-LRU bits a set. In each cycle it works out and writes only the
lines that the cycle names: the allocated line, the filled line and the snooped ways of one set.
Each of them takes in every other event of the cycle on the same line, so two writes of one line
agree. Only the invalidate and unpin commands, and clearing the enable, act on every line at
once.

The hits waiting to read each line are not counted per line. The line state keeps the set and
way of every queued hit in a ring of 64 entries in hit order, and a way is busy while a live
entry names it. The hit queue's credits hold at most 64 hits at once, so 64 compares with the
looked-up set cost far less than a counter and its adder on each of 1,024 lines. Releases come
in hit order, so each one retires the oldest entry (``a_release_counted``). The lookup sees an
entry from the cycle after its hit's commit and adds the hit of the last commit itself.

.. list-table::
   :header-rows: 1

   * - Array
     - Bits at 256, 1,024 and 4,096 lines
     - Held in
     - Reason
   * - valid, pending, drop, pinned
     - 256, 1,024 and 4,096 each
     - flops
     - the commands clear every line in one cycle, and the lookup reads a set in the cycle it asks
   * - pseudo-LRU
     - 192, 768 and 3,072
     - flops
     - the lookup reads a set in the cycle it asks
   * - lines of queued hits
     - 512, 640 and 768
     - flops
     - every entry is compared with the looked-up set at once

No array of the line state is over 4,096 bits, so none goes behind the RAM wrappers.

The table compares this line state with the one it replaced, which worked out every line in
each cycle and kept a count of queued hits on each line. Cells and registers come from the
summary line of the synthesis log (``build/pnr/cur_unit_<unit>/synth/synth.log``). The test
``sum_random_a`` runs the default build with the cache disabled. Its simulation image was compiled
by an earlier run, so the times hold the simulation and the reference model. Its times were
taken on a machine loaded by other work (a load average of 33 to 40 on 8 cores), so each pair
was run back to back. On a quiet machine the run took 32.2 s and 38.0 s of processor time before
the change. On this tree and a quiet machine, three runs of ``make test TEST_ARGS="--no-unit
--only sum_random_a --build default --jobs 1"`` after one that compiled the image took 13.9 s to
15.7 s of wall time (median 14.3 s) and 18.8 s to 20.8 s of processor time (median 20.8 s).

.. list-table::
   :header-rows: 1

   * - Measure
     - Before
     - After
     - Command
   * - Cache of the reduced build, 256 lines: cells, registers
     - 139,995, 38,973
     - 125,925, 37,769
     - ``make pnr-synth PNR_UNIT=cache``
   * - Cache of the default build, 1,024 lines: cells, registers
     - 87,814, 21,096
     - 75,761, 14,644
     - ``make pnr-synth PNR_UNIT=cache_default``
   * - ``sum_random_a``, default build, cache disabled: wall time, median of five pairs (range)
     - 140.6 s (86.4 to 240.8)
     - 49.7 s (36.5 to 218.2)
     - ``/usr/bin/time -v build/venv/bin/python dv/run_tests.py --no-unit --only sum_random_a --build default --jobs 1``
   * - The same: processor time (user and system), median of five pairs (range)
     - 83.7 s (47.1 to 87.2)
     - 34.9 s (21.7 to 46.7)
     - as above

The clock of 1,739 ps is met before and after, with 4 and 5 ps to spare in the reduced build and
27 and 37 ps in the default build. The latest paths of both builds ran into the queued-hit
counts before. The default build's now runs in the data path's decision queue, and the reduced
build's into the pinned bits of an allocated line. The cache of the default build is synthesized
from ``syn/units/cur_unit_cache_default.sv``, which is not laid out.

Layout
======

``make pnr`` lays out every unit of the reduced inference build on ASAP7, one unit at a time, and
``make pnr PNR_BUILD=train_reduced`` does the same for the reduced training build. Each unit is
synthesized alone from the same sources as its build, placed and routed by the stock OpenROAD
flow scripts with the team's router in place of OpenROAD, and its routed netlist is then proved
equal to its RTL. A unit that fails does not stop the others, and the run ends with the report.
The tools, and the make variables that choose the unit and the output folder, are described in
Tools, Layout. The layout reads one configuration, ``syn/pnr/config.mk``, and the
constraints of synthesis, ``syn/constraints.sdc``, and both keep to OpenROAD's own commands and
variables.

::

  make pnr                              # every unit of the reduced inference build
  make pnr PNR_BUILD=train_reduced      # every unit of the reduced training build
  make pnr-unit PNR_UNIT=rob            # one unit: synthesis, layout and equivalence
  make pnr-report                       # the table of every unit of PNR_BUILD, from the last runs

Most units take the configuration struct as a parameter, and many also take their interface
types or depths. Each unit is therefore synthesized from a small wrapper in ``syn/units/`` that
sets them as the build does. ``cur_unit_<unit>.sv`` holds a unit of the reduced build
(``CfgReduced``) and ``cur_unit_train_<unit>.sv`` one of the reduced training build
(``CfgTrainingReduced``). The wrappers add no logic.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - In the build
   * - ``glue``
     - ``cur_rst_sync`` and one ``cur_row_arb`` per reducer
     - once
   * - ``regs``, ``train_regs``
     - ``cur_regs``
     - once
   * - ``idx``, ``train_idx``
     - ``cur_idx``, with the backward index stream in training
     - once
   * - ``split``
     - ``cur_split``
     - once
   * - ``gather``
     - ``cur_gather``, port 0
     - once per port (1)
   * - ``rob``
     - ``cur_rob``, port 0
     - once per port (1)
   * - ``cache``
     - ``cur_cache``, port 0, 256 lines
     - once per port (1)
   * - ``unpack``
     - ``cur_unpack``
     - once per reducer (2)
   * - ``reduce``
     - ``cur_reduce``
     - once per reducer (2)
   * - ``merge``
     - ``cur_merge``
     - once
   * - ``post``
     - ``cur_post``
     - once
   * - ``out_stream``
     - ``cur_out_stream``
     - once, inference
   * - ``train_out_axi``
     - ``cur_out_axi``
     - once, training
   * - ``train_update_front``
     - ``cur_update_ctl_front``
     - once, training
   * - ``train_update_adagrad``
     - ``cur_update_ctl_adagrad``
     - once, training
   * - ``train_update_grad``
     - ``cur_update_grad``
     - once, training
   * - ``train_update_sum``
     - ``cur_update_sum``
     - once, training
   * - ``train_update_row_ctl``
     - ``cur_update_row_ctl``, the row path without its lanes
     - once, training
   * - ``train_update_lanes``
     - ``cur_update_lanes``, eight lanes of the row path
     - twice, training
   * - ``train_update_read``, ``train_update_write``
     - ``cur_update_ctl_read``, ``cur_update_ctl_write``
     - once, training
   * - ``train_update_hazard``
     - ``cur_update_hazard``
     - once, training
   * - ``train_update_rows``
     - the row read queue, a ``cur_update_queue`` of 128 reads
     - once, training
   * - ``train_update_job``
     - ``cur_update_ctl_job``, the issue pipeline, releases, errors and completion
     - once, training
   * - ``train_core_merge``
     - the training core's two ``cur_stream_merge``
     - once, training

The only logic of the inference tops outside these units is the reset synchronizer and the row
arbiters, which the ``glue`` unit holds, and the rest is wiring. The training core adds two stream
merges (``cur_stream_merge``), which take the update unit's reads into port 0 and its completions
into those of the forward path, and the ``train_core_merge`` unit holds both. In the inference
build their second inputs are tied off, so they reduce to wires.

The training build shares the units ``glue``, ``split``, ``gather``, ``rob``, ``cache``, ``unpack``,
``reduce``, ``merge`` and ``post`` with the inference build, because these modules do not read the training
flag of the configuration. Apart from the cache, their netlists, synthesized from training
wrappers, were the same gate for gate as those of the inference wrappers. The cache was not
compared that way. The update unit has 537,981 cells after
synthesis (``make pnr-synth PNR_UNIT=train_update``), past the 150,000 at which a unit is laid
out in parts, so ``make pnr PNR_BUILD=train_reduced`` lays out its parts: the front end
(``cur_update_ctl_front``), the Adagrad control, the gradient loader, the ordered sum of squares,
the row path's control and lanes, the read and write control, the hazard table, the row read
queue and the control between these parts (``cur_update_ctl_job``). ``cur_update`` itself holds only
their instances and wires. The row path (``cur_update_row``) has 189,182 cells after synthesis
(``make pnr-synth PNR_BUILD=train_reduced PNR_UNIT=train_update_row``), so its sixteen lanes are
laid out as two halves of 70,436 cells apart from its control of 53,470 cells.

The clock is 1,739 ps (575 MHz) and is timed at two corners, WC (slow cells, 0.63 V, 100 C)
and BC (fast cells, 0.77 V, 25 C). Every input of a unit has a maximum delay of 20% and a
minimum of 5% of the period, and every output a maximum of 20% and a minimum of 0%. This is
stricter than what a unit sees inside its build, where most of its ports face registers of the
next unit. The one timing exception is the false path from ``rst_ni``, whose release passes
through the reset synchronizer. The reset nets are not buffered until placement, so the stages
before it time data pins only, and recovery and removal checks count from the placement repair
on (``syn/pnr/data_pins.tcl``). Synthesis for layout runs under a 5% late derate, as room for
what layout loses against the estimate of synthesis. The layout itself is timed without it.

Every array over 4,096 bits is a macro behind the RAM wrappers. Without the hot-row cache the
reduced inference build holds 20 ``fakeram7_256x256``, 125 ``fakeregfile_128x64`` and 9
``fakeregfile_32x46``, and its cache of 256 lines adds its data and tag macros.

Floorplan
---------

The RAM macros carry their pins and power rails on M4, and their obstruction covers M1 to M4.
Every signal pin of ``fakeregfile_128x64`` and ``fakeram7_256x256`` is a 24 nm square at one edge of
the macro, and the macro's own M4 rails begin 24 nm further in, level with many of the pins.
The rails of ``fakeregfile_32x46`` begin 48 nm further in. With the 2 um macro halo of earlier
runs, the whole reduced inference build kept 12,115 router violations, nearly all M4 spacing
faults within 3 um of the macros. A 10 um halo left the reorder buffer clean but not the split
unit, the reducer, the index unit, the merge unit, the cache, the write port or the gradient
loader.

The faults come from the way the router enters a pin. It can run along M4 from outside the
macro and end on the pin, or drop a via from M5 onto it. On a 24 nm pin the via's M4 enclosure
and the patch that gives it the minimum area reach into the gap to the rail or to the
obstruction. Which way the router takes varies from macro to macro with the placement. The
split unit shows this. It was laid out with the earlier settings and the router cut to five
iterations (``make pnr-layout PNR_UNIT=split PNR_ROUTE_ARGS='-droute_end_iter 5 ...'``), and its
violations were classed with ``syn/pnr/drc_classes.py``. Both of its register files are placed
unrotated (R0) with their pins to the left. One faces the back of the other across 10.8 um.
None of its pins was entered from M5, and it had no violation. The other faces 124 um of open
core. It had 126 of its 210 pins entered from M5 and all 308 violations of the unit:

.. list-table::
   :header-rows: 1

   * - Layer
     - Objects that meet
     - Violations
   * - M4
     - signal wire and macro rail (68 shorts, 53 spacing, 54 end of line, 6 corner)
     - 181
   * - M4
     - signal wire and macro obstruction (spacing)
     - 90
   * - M4
     - two shapes of one signal net just outside the pin (end of line, corner)
     - 26
   * - V4
     - two cuts of one signal net at the pin (cut spacing)
     - 11
   * - M4, V4
     - power strap or via of the macro grid
     - 0

The grid's nearest V4 vias on that macro sat 2.3 um from the pin edge. The reorder buffer, the
reducer and the merge unit were laid out the same way, and all three routed clean. Their 42
macros sat in all four orientations that keep the pins on a vertical edge (R0, R180, MX and MY),
with 10.1 um to 141 um of open core in front of the pins and the grid's M5 straps 0.04 um to
2.5 um from the pin edge, so none of these sets them apart from the failing macro. What does is
that every pin of theirs was entered along M4, except for 132 pins of one reorder buffer
register file, whose vias were centred 3 nm outside the macro's edge. The reducer and the merge
unit, which had kept 334 and 1,533 violations in earlier layouts, routed clean with no change
to the layout settings, so their faults came and went with the placement.

The layout therefore keeps M5 clear over every macro's pin column. ``syn/pnr/macro_pin_edges.tcl``,
run after the power grid, puts a routing blockage on the layer above the pins from 48 nm
outside the pin edge to 100 nm inside it, where the register files' M4 obstruction begins. The
router then enters every pin along M4, where each pin has a track of its own, because the pins
lie three tracks apart. The blockage takes three M5 tracks along each pin edge and no area.
Every unit is laid out with these settings of ``syn/pnr/config.mk``:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``POST_PDN_TCL``
     - ``syn/pnr/macro_pin_edges.tcl``
     - M5 blockage over each macro's pin column, so that no via drops onto a pin
   * - ``MACRO_PLACE_HALO``
     - 10 10
     - room beside each macro's pin edge for the wires into its M4 pins
   * - ``DIE_AREA``, ``CORE_AREA``
     - 170 x 170 um die for the units whose pins outgrow their cells
     - a unit alone carries the whole job table on its ports, about 4,400 pins, which need about 160 um of each edge at two tracks a pin
   * - ``DIE_AREA``, ``CORE_AREA``
     - 220 x 220 um die for the update unit's control between its parts
     - its 5,850 pins need about 210 um of each edge
   * - ``CORE_UTILIZATION``
     - 50, and 20 for both index units
     - room for the index units' register files (97 in the inference unit) with their halos
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps for the inference index unit
     - detailed routing lost the hold margin that repair had left at a register file's data pin (see Results)

The units on the 170 um die are ``glue``, ``regs``, ``split``, ``gather``, ``reduce``, ``post``,
``out_stream``, ``train_regs``, ``train_out_axi``, ``train_core_merge`` and the update unit's
front end, gradient loader, read and write control and row path control. Inside the build the
job table is an internal bus, so these dies are larger than the units need.

Results
-------

Every unit of both reduced builds was laid out on this tree, with the blockage over the RAM
macros' pin columns (see Floorplan), and every unit but the two register blocks passes: every
net routed, no router DRC violation, no negative slack at either corner, and a routed netlist
proved equal to its RTL. The proofs of ``regs`` and ``train_regs`` ended with no answer, so
``make pnr-report`` fails on both builds. Slack is the worst of the unit, in ps, with the total
of negative slack beside it, and utilization is the share of the core that cells and macros
take.

The reduced inference build (``make pnr-report``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Utilization
     - WC setup WNS / TNS (ps)
     - WC hold WNS / TNS (ps)
     - BC setup WNS / TNS (ps)
     - BC hold WNS / TNS (ps)
     - Unrouted nets
     - Router DRC violations
     - Equivalence
   * - ``glue``
     - 11
     - 2
     - 0
     - 0.0%
     - +1022.8 / 0
     - +68.1 / 0
     - +1022.8 / 0
     - +31.5 / 0
     - 0
     - 0
     - pass
   * - ``regs``
     - 26,543
     - 4,482
     - 0
     - 12.2%
     - +309.3 / 0
     - +66.2 / 0
     - +693.1 / 0
     - +33.6 / 0
     - 0
     - 0
     - no answer
   * - ``idx``
     - 158,361
     - 30,913
     - 97
     - 21.3%
     - +10.8 / 0
     - +20.8 / 0
     - +647.6 / 0
     - +8.1 / 0
     - 0
     - 0
     - pass
   * - ``split``
     - 12,943
     - 2,059
     - 2
     - 8.2%
     - +80.1 / 0
     - +21.2 / 0
     - +661.8 / 0
     - +25.3 / 0
     - 0
     - 0
     - pass
   * - ``gather``
     - 24,460
     - 5,377
     - 0
     - 12.8%
     - +194.5 / 0
     - +49.4 / 0
     - +881.8 / 0
     - +29.6 / 0
     - 0
     - 0
     - pass
   * - ``rob``
     - 56,617
     - 11,369
     - 8
     - 53.3%
     - +300.3 / 0
     - +72.0 / 0
     - +805.0 / 0
     - +15.9 / 0
     - 0
     - 0
     - pass
   * - ``cache``
     - 153,997
     - 38,025
     - 10
     - 54.6%
     - +273.6 / 0
     - +29.7 / 0
     - +722.8 / 0
     - +19.1 / 0
     - 0
     - 0
     - pass
   * - ``unpack``
     - 99,817
     - 12,645
     - 0
     - 53.3%
     - +157.2 / 0
     - +66.1 / 0
     - +899.1 / 0
     - +23.9 / 0
     - 0
     - 0
     - pass
   * - ``reduce``
     - 30,667
     - 5,920
     - 4
     - 19.2%
     - +124.1 / 0
     - +66.9 / 0
     - +610.0 / 0
     - +27.7 / 0
     - 0
     - 0
     - pass
   * - ``merge``
     - 60,052
     - 9,528
     - 30
     - 51.6%
     - +76.7 / 0
     - +43.2 / 0
     - +720.0 / 0
     - +15.4 / 0
     - 0
     - 0
     - pass
   * - ``post``
     - 47,282
     - 5,859
     - 9
     - 25.5%
     - +206.0 / 0
     - +43.5 / 0
     - +784.5 / 0
     - +28.7 / 0
     - 0
     - 0
     - pass
   * - ``out_stream``
     - 5,715
     - 722
     - 0
     - 2.2%
     - +907.3 / 0
     - +48.5 / 0
     - +979.5 / 0
     - +41.4 / 0
     - 0
     - 0
     - pass

The units of the reduced training build (``make pnr-report PNR_BUILD=train_reduced``), which
shares nine units with the inference build:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Utilization
     - WC setup WNS / TNS (ps)
     - WC hold WNS / TNS (ps)
     - BC setup WNS / TNS (ps)
     - BC hold WNS / TNS (ps)
     - Unrouted nets
     - Router DRC violations
     - Equivalence
   * - ``glue``
     - 11
     - 2
     - 0
     - 0.0%
     - +1022.8 / 0
     - +68.1 / 0
     - +1022.8 / 0
     - +31.5 / 0
     - 0
     - 0
     - pass
   * - ``split``
     - 12,943
     - 2,059
     - 2
     - 8.2%
     - +80.1 / 0
     - +21.2 / 0
     - +661.8 / 0
     - +25.3 / 0
     - 0
     - 0
     - pass
   * - ``gather``
     - 24,460
     - 5,377
     - 0
     - 12.8%
     - +194.5 / 0
     - +49.4 / 0
     - +881.8 / 0
     - +29.6 / 0
     - 0
     - 0
     - pass
   * - ``rob``
     - 56,617
     - 11,369
     - 8
     - 53.3%
     - +300.3 / 0
     - +72.0 / 0
     - +805.0 / 0
     - +15.9 / 0
     - 0
     - 0
     - pass
   * - ``cache``
     - 153,997
     - 38,025
     - 10
     - 54.6%
     - +273.6 / 0
     - +29.7 / 0
     - +722.8 / 0
     - +19.1 / 0
     - 0
     - 0
     - pass
   * - ``unpack``
     - 99,817
     - 12,645
     - 0
     - 53.3%
     - +157.2 / 0
     - +66.1 / 0
     - +899.1 / 0
     - +23.9 / 0
     - 0
     - 0
     - pass
   * - ``reduce``
     - 30,667
     - 5,920
     - 4
     - 19.2%
     - +124.1 / 0
     - +66.9 / 0
     - +610.0 / 0
     - +27.7 / 0
     - 0
     - 0
     - pass
   * - ``merge``
     - 60,052
     - 9,528
     - 30
     - 51.6%
     - +76.7 / 0
     - +43.2 / 0
     - +720.0 / 0
     - +15.4 / 0
     - 0
     - 0
     - pass
   * - ``post``
     - 47,282
     - 5,859
     - 9
     - 25.5%
     - +206.0 / 0
     - +43.5 / 0
     - +784.5 / 0
     - +28.7 / 0
     - 0
     - 0
     - pass
   * - ``train_regs``
     - 30,767
     - 5,772
     - 0
     - 14.5%
     - +413.1 / 0
     - +34.0 / 0
     - +757.8 / 0
     - +33.7 / 0
     - 0
     - 0
     - no answer
   * - ``train_idx``
     - 195,751
     - 39,000
     - 101
     - 21.5%
     - +34.7 / 0
     - +64.4 / 0
     - +602.7 / 0
     - +10.2 / 0
     - 0
     - 0
     - pass
   * - ``train_out_axi``
     - 58,895
     - 10,196
     - 3
     - 30.8%
     - +282.3 / 0
     - +53.5 / 0
     - +881.3 / 0
     - +21.4 / 0
     - 0
     - 0
     - pass
   * - ``train_update_front``
     - 53,345
     - 11,755
     - 12
     - 40.3%
     - +203.2 / 0
     - +39.3 / 0
     - +715.6 / 0
     - +10.9 / 0
     - 0
     - 0
     - pass
   * - ``train_update_adagrad``
     - 133,738
     - 28,704
     - 12
     - 58.3%
     - +82.0 / 0
     - +24.5 / 0
     - +634.9 / 0
     - +12.6 / 0
     - 0
     - 0
     - pass
   * - ``train_update_grad``
     - 38,782
     - 7,879
     - 16
     - 35.4%
     - +265.6 / 0
     - +40.3 / 0
     - +883.0 / 0
     - +8.5 / 0
     - 0
     - 0
     - pass
   * - ``train_update_sum``
     - 64,802
     - 9,830
     - 48
     - 54.1%
     - +206.9 / 0
     - +44.4 / 0
     - +907.8 / 0
     - +21.0 / 0
     - 0
     - 0
     - pass
   * - ``train_update_row_ctl``
     - 77,246
     - 12,828
     - 3
     - 39.0%
     - +315.1 / 0
     - +4.6 / 0
     - +918.6 / 0
     - +12.9 / 0
     - 0
     - 0
     - pass
   * - ``train_update_lanes``
     - 77,946
     - 9,136
     - 0
     - 53.4%
     - +163.6 / 0
     - +45.2 / 0
     - +966.6 / 0
     - +33.9 / 0
     - 0
     - 0
     - pass
   * - ``train_update_read``
     - 1,542
     - 192
     - 0
     - 0.6%
     - +252.5 / 0
     - +46.3 / 0
     - +668.4 / 0
     - +40.9 / 0
     - 0
     - 0
     - pass
   * - ``train_update_write``
     - 3,064
     - 177
     - 0
     - 1.1%
     - +475.3 / 0
     - +60.5 / 0
     - +763.3 / 0
     - +35.4 / 0
     - 0
     - 0
     - pass
   * - ``train_update_hazard``
     - 25,491
     - 5,267
     - 3
     - 53.7%
     - +387.6 / 0
     - +45.9 / 0
     - +791.8 / 0
     - +9.8 / 0
     - 0
     - 0
     - pass
   * - ``train_update_rows``
     - 3,191
     - 598
     - 3
     - 53.4%
     - +761.4 / 0
     - +25.4 / 0
     - +1081.4 / 0
     - +25.7 / 0
     - 0
     - 0
     - pass
   * - ``train_update_job``
     - 27,686
     - 3,864
     - 6
     - 11.1%
     - +195.1 / 0
     - +35.1 / 0
     - +683.6 / 0
     - +16.1 / 0
     - 0
     - 0
     - pass
   * - ``train_core_merge``
     - 1,253
     - 0
     - 0
     - 0.4%
     - +604.1 / 0
     - +152.4 / 0
     - +829.3 / 0
     - +118.5 / 0
     - 0
     - 0
     - pass

The report sets the sum of the cells of the units beside the cells of the whole build after
synthesis: 676,465 against 605,539 for the reduced inference build and 1,279,345 against
1,188,383 for the reduced training build. The build holds two unpack units, two reducers and
two halves of the row path's lanes where the table lists one of each, and layout adds buffers
and the clock tree. A unit alone also carries port buffers and timing repair that the build
does not need. The row arbiters of a build with one port have a single input each and are only
wiring, so the ``glue`` unit holds little more than the reset synchronizer's two flops.

Each unit passed at its first attempt under the blockage, apart from ``idx``. Its first
attempt routed clean and met setup, with ``ready_valid_o`` now driven from a register, but
missed BC hold by 6.0 ps (TNS 6.8 ps), from the index write stage into a data pin of a register
file with a library hold time of 50 ps. Hold repair had reached +0.24 ps after global routing,
and detailed routing lost the rest. The second attempt repairs hold to a margin of 20 ps
(``HOLD_SLACK_MARGIN`` for ``cur_unit_idx`` only), which cost setup 25.8 ps (+36.6 to +10.8).

The proofs of ``regs`` and ``train_regs`` ran out of their budget (2,575 s and 2,659 s) without
pairing every register. The checker left the 32 bits of the read data capture (``rdata_q`` in
``cur_regs_file``), which has no reset, open, and 72 registers of the RTL unknown after reset.
The proof of the synthesized ``train_regs`` netlist gave the same result, so the layout is not
the cause. Both proofs passed in earlier layouts, before the cache's registers (pin windows,
counters and their read decode) were added to the block. The checker's relaxed settings for
registers without reset were not tried, because they weaken the proof.

Synthesis for layout estimated that three units would miss the clock under its 5% derate, and
their layouts met it: the Adagrad control by 18 ps (inside the FP adder of its state update,
+82.0 ps after layout), the reduced build's unpack unit by 99 ps (from a lane's bias adder into
its weight multiplier, +157.2 ps after layout), and the whole row path by 16 ps, whose control
and lanes are laid out apart (``make pnr-synth PNR_BUILD=train_reduced PNR_UNIT=<unit>``). A
faster FP adder and multiplier met the first and the last of these estimates on a branch, but
the default inference build then missed by 88 ps (see Synthesis). The update unit's control
between its parts and its hazard table, which had missed by 15 ps and 6 ps, meet the estimate
now with 4 ps and 17 ps to spare.

The router's own check lists, apart from its count, up to 16 places in a unit where an M5 strap
of the power grid lies in the blockage. A blockage draws no metal, so these are no faults.

The write port's wrapper brings out the port's snoop handshake. With the snoop acknowledge left
open, synthesis removes the payload register file, and the equivalence check then finds the
RTL's register file with no partner in the netlist.

A run leaves its files in ``build/pnr/cur_unit_<unit>/`` and its proof in
``build/signoff/cur_unit_<unit>/routed/``, outside the repository. No pictures of the layout are
drawn or kept.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``synth/cur_unit_<unit>.v``, ``synth/stages/``
     - synthesized netlist and the inner stages of synthesis
   * - ``cur_unit_<unit>_routed.v``, ``cur_unit_<unit>_routed.def``
     - routed netlist without fill and tap cells, and routed layout
   * - ``flow.log``, ``logs/``, ``reports/``, ``results/``
     - the flow's log, logs of each stage, reports and databases

Netlist sign-off
================

``make signoff`` checks one netlist of a shipped build against its RTL in two ways. The
equivalence check proves the netlist equal to the RTL of its build, with the RAM macros
compared at their pins. Every power-up state of the netlist must act as some power-up state of
the RTL, and where the RTL holds X the netlist must agree whatever value the X takes. Only a
completed proof passes. A difference, a run that ends without an answer and a run that does not
finish within its budget (``EQ_BUDGET``, one hour by default) all fail. The inner stages of
synthesis guide the search and are not trusted.

The gate-level run drives the netlist from the top-level testbench in place of the RTL. The
netlist uses the PDK's cell models without their timing, and the macros use the behavioural
models in ``syn/models``, so every flop and RAM word starts at X. Its ports are the RTL's structs
as flat vectors of the same widths, so they connect directly. The expected output comes from
the reference model as in ``make test``. From the first cycle after reset ends, the testbench
fails the run on X or Z on any of these outputs:

- the valid, ready and last outputs of the index port, every row port and the stream or write
  port;
- PREADY, and PSLVERR in the last cycle of an APB transfer;
- the interrupts.

.. list-table::
   :header-rows: 1

   * - Build
     - Test
     - Jobs
   * - ``cur_build_reduced``
     - ``gls_forward``
     - five forward jobs, one per row format, with FP32, BF16 and FP16 output and all four pooling modes
   * - ``cur_build_reduced``
     - ``gls_cache``
     - the cache enabled with a pin window over 48 one-line rows, which one job fills and a second job of 256 rows hits, so that the cache drives the row port while its lines are valid
   * - ``cur_build_train_reduced``
     - ``gls_train``
     - one forward job, then one Adagrad backward job on the same table

The tests also run on the RTL under ``make test``. To check a synthesized netlist, synthesize
with ``SYNTH_STAGES`` so that the stages are kept, then run the checks::

  SYNTH_STAGES=build/syn/cur_build_reduced/stages make synth SYNTH_TOP=cur_build_reduced
  make signoff SIGNOFF_TOP=cur_build_reduced

``make synth`` fails where the estimate misses the clock (see Synthesis above), but it still
writes the netlist that these checks read.

After layout, ``make pnr`` runs the equivalence check on each unit's routed netlist, with the
inner stages of that unit's synthesis as hints (``make pnr-eq PNR_UNIT=<unit>`` alone). You can
also point the checks at any routed netlist and the stages of its synthesis::

  make signoff-eq SIGNOFF_TOP=cur_unit_rob SIGNOFF_STAGE=routed \
    SIGNOFF_NETLIST=path/to/routed.v SIGNOFF_HINTS=path/to/stages

The results go to ``build/signoff/TOP/STAGE/``. ``equivalence.txt`` holds the netlist, the result
(``pass``, ``not-equivalent``, ``no-answer`` or ``not-run``), the exit code and the seconds taken, and
the layout report reads it. ``gate_level.txt`` holds the result, cycles, seconds and the number
of cycles checked for X of each test, and ``result.txt`` joins both. The gate-level run does not
check timing (no delays are annotated), and it covers only what its tests exercise.

Sign-off results
----------------

The proofs of the routed units are in the layout tables under Layout. Every routed unit netlist
but those of the two register blocks was proved equal to its RTL, each in less than four
minutes, so no unit had to be proved by its parts and no open tool stood in for the checker.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Check
     - Result
     - Command
   * - ``cur_build_reduced``, synthesized (605,539 cells)
     - gate-level run, ``gls_forward``
     - pass, 3,634 cycles, no X on the 3,625 cycles after reset
     - ``make signoff-gls SIGNOFF_TOP=cur_build_reduced``
   * - ``cur_build_reduced``, synthesized (605,539 cells)
     - gate-level run, ``gls_cache``
     - pass, 1,664 cycles, no X on the 1,655 cycles after reset; the hit job looked up 256 lines, hit 256 and read no memory beat
     - ``make signoff-gls SIGNOFF_TOP=cur_build_reduced``
   * - ``cur_build_train_reduced``, synthesized (1,188,383 cells)
     - gate-level run, ``gls_train``
     - pass, 6,302 cycles, no X on the 6,293 cycles after reset
     - ``make signoff-gls SIGNOFF_TOP=cur_build_train_reduced``
   * - ``cur_build_reduced``, synthesized, earlier tree (515,432 cells)
     - equivalence
     - not proved: no answer after 2,901 s, then stopped
     - ``make signoff SIGNOFF_TOP=cur_build_reduced``
   * - ``cur_build_reduced``, synthesized, earlier tree
     - equivalence, memory budget of 9 GB, no reset named
     - no answer after 1,163 s (exit 2)
     - ``make signoff-eq SIGNOFF_TOP=cur_build_reduced EQ_BUDGET=1200 EQ_MEMORY=9``
   * - ``cur_build_reduced``, synthesized, earlier tree
     - equivalence, memory budget of 9 GB, reset held for four cycles
     - no answer, wall budget of 540 s used up (exit 2)
     - ``make signoff-eq SIGNOFF_TOP=cur_build_reduced EQ_BUDGET=540 EQ_MEMORY=9``
   * - ``cur_build_train_reduced``, synthesized, earlier tree (1,131,202 cells)
     - equivalence
     - not proved: no answer after 896 s, then stopped
     - ``make signoff SIGNOFF_TOP=cur_build_train_reduced EQ_BUDGET=2400``

The gate-level runs are of the netlists of the Synthesis table, from this tree. They took 40 s
(reduced inference, both tests) and 73 s (reduced training) of wall time. The whole-build
equivalence checks were not run again on this tree, and the default builds were not run at gate
level.

Design limits
=============

A unit alone is timed with the constraints' port budgets on every port, which is stricter than
inside its build, and the units on a fixed die are far larger than they need to be, so unit
figures are no prediction of the whole build's layout. The whole reduced builds have not been
laid out, and their synthesized netlists have not been proved equal to the RTL (the equivalence
checker gave no answer on them, see Netlist sign-off).

A build with a cache adds four cycles to the idle latency even while the cache is disabled
(``target_idle_latency`` reads 32 cycles, against 28 in release 1.0 and the limit of 40), because
every read and beat passes the cache's registers.

A miss goes to memory at its first line that is not valid, while the lookup of its later lines
goes on. The cache holds RREADY low for a beat of such a read until its lookup ends, taking the
beat's ID straight from the port through a 256-way select of flops. That path from the port's
RID to its RREADY is timed within the port budgets in the cache unit's layout (WC setup +273.6 ps
for the unit) and in the synthesis of the whole builds, which met the clock. Inside a chip it
still leaves a combinational path from the memory side's RID to its RREADY.

The cache's snoop acknowledges a written burst in the cycle its last line is issued, two cycles
before that line's state changes. This is safe because a read accepted after the acknowledge
reads the line state four cycles later at the earliest. That margin is checked by a simulation
assertion (``a_no_hit_after_snoop``) and by a bounded proof on a cache of 8 lines only (see
Formal proofs, Hot-row cache). The acknowledge is combinational from the snoop request through
each cache into the write port's join, and the training builds with the join met the clock in
synthesis (see Synthesis).

In the largest builds (32 lanes) each reducer's four-word drain buffer (4,324 bits) and the
merge unit's four-word output buffer (4,792 bits) are kept in flops over 4,096 bits, because the
next unit takes their head in the same cycle. With eight jobs the register unit's descriptor
table is 8,192 bits of flops.

Unpacking an INT8 or INT4 row takes one cycle more than its lines need, because the beat that
carries the scale and bias carries no line.

Hazard-table entries
--------------------

Distinct rows that share a hazard entry are serialized, which changes timing only. The
entry is the row index modulo x^8 + x^4 + x^3 + x^2 + 1 over GF(2). From row 0, no two of
256 rows share an entry at a stride of 2^n, or of 2^n + 1 with n of 8 or more (257, 4,097,
65,537), and exactly two share one at 2^n - 1 with n of 8 or more (255, 4,095, 65,535).
Other strides and start rows collide as random rows do. Across 419 strides (2^n, 2^n + 1,
2^n - 1, small odd multiples of 2^n and powers of ten), from row 0 and from 40 random start
rows, at most 8 of 256 consecutive rows shared one entry.

Three reducers and four ports
-----------------------------

In a build of three reducers and four ports, reducer 0 reads through ports 0 and 3 and each
other reducer through one port. Where the ports' reads in flight set the rate, reducer 0
gains far less than its second port offers. In ``three_reducer_ports`` ports 0 and 3 carry
11,211 and 11,236 reads against 18,997 and 18,891 on ports 1 and 2, so reducer 0 takes
about 18% more rows than the others, not twice as many. Arrived rows wait in the reorder
buffers of ports 0 and 3 (about 60 beats for about 300 cycles on average, against none on
ports 1 and 2), so the limit lies at reducer 0's input and not in the ports. It has not been
traced further.

