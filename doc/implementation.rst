==============
Implementation
==============

Every shipped build is a top in ``syn/builds`` (``cur_build_<build>``) that sets the
configuration struct of the block, and each is implemented on ASAP7 for a clock of 1,739 ps
(575 MHz). You synthesize the two default builds whole with ``make synth``, lay out the two
reduced builds one unit at a time with ``make pnr``, and check a netlist against its RTL with
``make signoff``. None of these runs in CI. The tools that run each step, and their versions,
are listed in Tools.

Synthesis
=========

``make synth`` synthesizes the default inference and the default training build, one after the
other, at the ASAP7 slow corner, and times each against the synthesis tool's estimate of the
layout, which covers the wires, the clock tree and the port buffers. ``SYNTH_TOP`` names a
single build instead (``make synth SYNTH_TOP=cur_build_reduced``), and ``make pnr`` synthesizes
the two reduced builds in the same way. The run fails where an estimate misses the clock, but it
still writes each netlist and a summary of cells, registers and slack (``summary.txt``) to
``build/syn/<top>/``. Set ``SYNTH_STAGES`` to a folder to keep the inner stages of synthesis,
which the equivalence check takes as hints (see Netlist sign-off).

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Clock of 1,739 ps
     - Latest path
     - Command
   * - Default inference
     - 2,532,896
     - 444,400
     - met with 7 ps to spare
     - a reducer's free slots into the splitter's work counts (``g_reducer[5].u_reduce.slot_free_o`` into ``u_split.u_grant.work_q``)
     - ``make synth``
   * - Default training
     - 3,152,041
     - 562,679
     - met with 12 ps to spare
     - the index unit's chunk fetch (``u_idx.u_chunks.cand_group_q`` into ``cand_count_q``)
     - ``make synth``
   * - Reduced inference
     - 606,276
     - 129,581
     - met with 21 ps to spare
     - the offsets reader's element select into its subtraction (``u_idx.u_offs.u_data.read_ptr_q`` into ``c1_low_q``)
     - ``make pnr``, or ``make synth SYNTH_TOP=cur_build_reduced`` alone
   * - Reduced training
     - 1,184,537
     - 260,589
     - met with 26 ps to spare
     - the weight reader's address stage (``u_idx.u_weight_burst.s1_q`` into ``s2_low_q``)
     - ``make pnr``, or ``make synth SYNTH_TOP=cur_build_train_reduced`` alone

The plain ``make synth`` of both default builds took 22 minutes on 8 threads. In earlier runs
the reduced builds took under 4 minutes each at 3 or 4 threads, and the default training build
peaked at 10 GB of memory.

The estimate moves by tens of picoseconds with changes elsewhere in the netlist. In the release
before, the default inference build missed by 71 ps in the index unit's chunk fetch and the
reduced inference build by 47 ps in an unpack unit's line buffer. Neither path was changed, and
with the repairs of this release in the index unit, the write port and the update unit every
build meets the clock, with 7 to 26 ps to spare.

Timing structure
----------------

Keep these cuts when you change the RTL:

* The unpack unit loads the line size of its row (``line_bytes_q``) at the row's first beat, and
  compares and subtracts it from the held byte count ahead of the emit decision, which then only
  selects the new count. Its enable is registered from the output buffer's next count, and the
  line buffer's emit takes a copy of that register of its own (``line_en_q``) instead of a
  branch of the enable tree that stalls every pipeline stage.
* The FP adder takes its far-path normalizing shift from a compare of the aligned operands, and
  its near-path exponent from one subtraction of the leading zero count, so that the count and
  the carry chain do not feed the exponent register in series.
* The gather unit adds the table base to the row product in 32-bit halves over three stages,
  with the carry into the high half last. The update unit's job control (``row_addr_q`` in
  ``cur_update_ctl_job``) adds the cross terms and the low base in 16-bit halves with their
  carries a stage later, and reads the table and state bases from the job table a cycle ahead.
* The index unit's offset check compares the high halves of each 64-bit offset with those of
  the previous offset (less, equal, and equal to the previous plus one, which is kept with it)
  beside the subtraction of the low halves, so the bag check only picks between these bits by
  the low borrow and no carry chain runs into it.
* The post unit registers its delay line's read data before the mean multipliers and reads the
  line one word ahead, because the register files' read data arrives late in the cycle.
* The hazard table hashes a row index with one parity a bit over masks worked out at
  elaboration, which synthesis builds as balanced XOR trees.
* The splitter chooses a chunk's reducer in two cycles (``cur_split_grant``). The first
  registers each reducer's free slot group and the work compare of every pair of reducers, and
  the second picks the least work in a balanced tree of those compares, the lower reducer
  winning a tie. Each reducer writes its slot tables at its own free group, so the choice only
  selects which reducer writes.

Hot-row cache line state
========================

The line state of each cache (``cur_cache_state``) holds four bits a line (valid, pending, drop
and pinned) and three pseudo-LRU bits a set. In each cycle it writes only the lines that the
cycle names, which are the allocated line, the filled line and the snooped ways of one set, and
each of them takes in every other event of the cycle on the same line. Only the invalidate and
unpin commands, and clearing the enable, act on every line at once.

Queued hits are not counted per line. A ring of 64 entries holds the set and way of every queued
hit in hit order, which is all the hit queue's credits allow, and a way is busy while a live
entry names it. Releases come in hit order, so each one retires the oldest entry
(``a_release_counted``). The lookup sees an entry from the cycle after its hit's commit and adds
the hit of the last commit itself.

Every array of the line state is held in flops, because the commands clear every line in one
cycle and the lookup reads a set, and compares every ring entry, in the cycle it asks. At 256,
1,024 and 4,096 lines the pseudo-LRU bits take 192, 768 and 3,072 flops and the ring 512, 640
and 768, so no array is over 4,096 bits. The cache synthesized alone, under the derate of
synthesis for layout (see Layout, Constraints), gives these figures. The cache of the default
build is synthesized from ``syn/units/cur_unit_cache_default.sv`` and is not laid out. Its
figure is from the cache's last RTL change, and the reduced build's from the layout runs of
this release.

.. csv-table::
   :header: Cache, Cells, Registers, "Clock of 1,739 ps", Command

   "Reduced build, 256 lines", "126,311", "38,025", met with 17 ps to spare, ``make pnr-synth PNR_UNIT=cache``
   "Default build, 1,024 lines", "75,761", "14,644", met with 37 ps to spare, ``make pnr-synth PNR_UNIT=cache_default``

Layout
======

The default builds hold 2.5 and 3.1 million cells and are only synthesized. Layout takes the
reduced builds (one port, two reducers, eight lanes), which still hold 0.6 and 1.2 million cells,
so ``make pnr`` lays them out unit by unit. It lays out every unit of both reduced builds, the
units that the two builds share only once, and runs two jobs at a time (``PNR_JOBS``), each on
three threads (``PNR_THREADS``). For each unit it synthesizes the unit alone from the sources of
its build, places and routes it with the OpenROAD flow scripts, and proves the routed netlist
equal to the unit's RTL. Before the units it synthesizes each whole reduced build, as ``make
synth`` does, for the report. A unit or build that fails stops none of the others, and the run
ends with the layout report of each build and fails unless both pass. ``PNR_BUILD`` names a
single build. The layout reads one configuration (``syn/pnr/config.mk``) and the constraints of
synthesis (``syn/constraints.sdc``), and both keep to OpenROAD's own commands and variables. The
make variables that choose the unit, the threads and the output folder are described in Tools,
Layout.

::

  make pnr                              # every unit of both reduced builds
  make pnr PNR_BUILD=train_reduced      # every unit of the reduced training build
  make pnr-unit PNR_UNIT=rob            # one unit: synthesis, layout and equivalence
  make pnr-synth PNR_UNIT=rob           # synthesis of one unit alone
  make pnr-report                       # the table of every unit of PNR_BUILD, from the last runs

Units
-----

Each unit is synthesized from a wrapper in ``syn/units`` that sets the configuration struct,
the interface types and the depths as its build does, and adds no logic.
``cur_unit_<unit>.sv`` holds a unit of the reduced build (``CfgReduced``) and
``cur_unit_train_<unit>.sv`` one of the reduced training build (``CfgTrainingReduced``). Most
units hold the module of the same name (``idx`` holds ``cur_idx``, ``train_out_axi`` holds
``cur_out_axi``). ``gather``, ``rob`` and ``cache`` are those of port 0, and ``unpack`` and
``reduce`` stand for the two instances of the reduced builds. ``glue`` holds the reset
synchronizer and the row arbiters, and ``core_merge`` the core's two stream merges
(``cur_stream_merge``), which take the update unit's reads into port 0 and its completions into
those of the forward path. These are the only logic of the tops outside the other units. The
inference build ties the merges' second inputs to zero, which still leaves an AND gate on each
data bit, so ``core_merge`` is laid out once with the second inputs as ports and reported in
both builds. Its wrapper sets no configuration.

The update unit has 537,981 cells after synthesis (``make pnr-synth PNR_UNIT=train_update``),
past the 150,000 at which a unit is laid out in parts, and ``cur_update`` holds only the
instances of its parts and their wires. Its units are the front end (``train_update_front``),
the Adagrad control (``train_update_adagrad``), the gradient loader (``train_update_grad``), the
ordered sum of squares (``train_update_sum``), the read and write control
(``train_update_read``, ``train_update_write``), the hazard table (``train_update_hazard``), the
row read queue of 128 reads (``train_update_rows``) and the job control (``train_update_job``,
``cur_update_ctl_job``), which holds the issue pipeline, releases, errors and completion. The
row path (``cur_update_row``) has 189,532 cells (``make pnr-synth PNR_UNIT=train_update_row``),
so its control (``train_update_row_ctl``, 53,619 cells) and its
sixteen lanes, as two halves of eight (``train_update_lanes``, 70,436 cells), are laid out
apart.

The training build shares ``glue``, ``split``, ``gather``, ``rob``, ``cache``, ``unpack``,
``reduce``, ``merge`` and ``post`` with the inference build, because these modules do not read
the training flag of the configuration, and ``core_merge``, whose wrapper sets none. Apart from the cache, whose netlists were not compared,
their netlists from training wrappers are the same gate for gate as those of the inference
wrappers. The index unit of the training build (``train_idx``) adds the backward index stream.

Constraints
-----------

The clock is 1,739 ps and is timed at two corners, WC (slow cells, 0.63 V, 100 C) and BC (fast
cells, 0.77 V, 25 C). Every input of a unit has a maximum delay of 20% and a minimum of 5% of the
period, and every output a maximum of 20% and a minimum of 0%. This is stricter than what a unit
sees inside its build, where most of its ports face registers of the next unit. Synthesis for
layout runs under a 5% late derate (``PNR_SYNTH_DERATE``), as room for what layout loses against
the estimate of synthesis. The layout itself is timed without it.

In every unit but ``glue``, ``rst_ni`` is the output of the build's reset synchronizer, a flop on
the same clock, and it is timed as a data input with the same input delays. The layout therefore
checks recovery and removal at every asynchronous set and clear of the unit, and the paths from
``rst_ni`` through logic to outputs, such as the readies that the reorder buffer, the register
file, the cache and the write port hold low in reset. Both corners check them from the placement
repair on, which buffers the reset nets (``syn/pnr/reset_pins.tcl``). The stages before it time
data pins only (``syn/pnr/data_pins.tcl``), because the unbuffered reset nets would draw the
whole repair effort. Each stage of the flow is a run of its own, so the setting is made in every
stage.

The one timing exception is a false path from ``rst_ni`` to the asynchronous pins of the reset
synchronizer's two flops (``u_rst_sync.sync_q``), in the tops that hold the synchronizer, which
are the whole builds and ``glue``. There the port is asserted asynchronously and released
through the synchronizer, so these two checks have no clock to be timed against. The
synchronizer's output is timed as any flop, into every clear of the build and, in ``glue``, into
the ``rst_no`` output. The constraints find the synchronizer's flops by name and stop with an
error where a build or ``glue`` lacks them, or where another unit holds them. Synthesis only
warns of a constraint that it cannot run, and ``make synth`` and every synthesis under ``make
pnr`` fail on that warning.

Every array over 4,096 bits is a macro behind the RAM wrappers. Without the hot-row cache the
reduced inference build holds 20 ``fakeram7_256x256``, 125 ``fakeregfile_128x64`` and 9
``fakeregfile_32x46``, and its cache of 256 lines adds its data and tag macros.

Floorplan
---------

The RAM macros carry their pins and power rails on M4, and their obstruction covers M1 to M4.
Every signal pin of ``fakeregfile_128x64`` and ``fakeram7_256x256`` is a 24 nm square at one edge
of the macro, and the macro's own M4 rails begin 24 nm further in, level with many of the pins.
The rails of ``fakeregfile_32x46`` begin 48 nm further in. Where the router drops a via from M5
onto such a pin, the via's M4 enclosure and the patch that gives it the minimum area reach into
the gap to the rail or to the obstruction, and the router is left with M4 shorts and spacing
faults at the macro. Pins that the router enters along M4 from outside the macro route clean,
whatever the macro's orientation and the open core in front of its pins.

The layout therefore keeps M5 clear over every macro's pin column.
``syn/pnr/macro_pin_edges.tcl``, run after the power grid, puts a routing blockage on the layer
above the pins from 48 nm outside the pin edge to 100 nm inside it, where the register files' M4
obstruction begins. The router then enters every pin along M4, where each pin has a track of
its own, because the pins lie three tracks apart. The blockage takes three M5 tracks along each
pin edge and no area. Every unit is laid out with these settings of ``syn/pnr/config.mk``:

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
     - 220 x 220 um die for the update unit's job control
     - its 5,850 pins need about 210 um of each edge
   * - ``CORE_UTILIZATION``
     - 50, and 20 for both index units
     - room for the index units' register files (97 in the inference unit) with their halos
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps for both index units
     - detailed routing takes up to 6 ps of the hold margin that repair leaves at a register file's data pin
   * - ``SETUP_SLACK_MARGIN``
     - 40 ps for the update unit's row path control
     - without it, the hold buffers that repair put on the lane inputs, which share a path with the output queue's data, left WC setup at -17.2 ps after routing

The units on the 170 um die are ``glue``, ``regs``, ``split``, ``gather``, ``reduce``, ``post``,
``out_stream``, ``core_merge``, ``train_regs``, ``train_out_axi`` and the update unit's
front end, gradient loader, read and write control and row path control. Inside the build the
job table is an internal bus, so these dies are larger than the units need.

The router's own check lists, apart from its violation count, up to 16 places in a unit where an
M5 strap of the power grid lies in the blockage. A blockage draws no metal, so these are no
faults.

Results
-------

A unit passes when every net is routed, the router reports no DRC violation, neither corner
has negative setup, hold, recovery or removal slack, every set and clear pin that a signal
drives has a recovery and a removal check at both corners (but the synchronizer's own clears in
``glue``), and the routed netlist is proved equal to its RTL. The layout is timed at the clock
period of the constraints, and the unit fails where any port lacks its minimum or maximum delay,
a register has no clock, an endpoint is not timed or a combinational loop is found (listed in
``6_check_setup.rpt``). The violations of the DRC report must match the router's own count in
the flow's metrics, the clock nets count among the routed nets, and the proof must be of this
unit's routed netlist, which must be the flow's final netlist. A negative slack that rounds to
-0.00 fails, and so does a slack of a microsecond or more, which means that no path was timed.

``make pnr-report`` reads the last run of every unit of ``PNR_BUILD``, prints one row a unit and
fails unless every unit passes. ``make pnr-unit`` deletes the unit's reports and routed netlist
before it starts, and its layout step the last proof, so that a run that fails early leaves
nothing to pass. A summary without recovery or removal figures fails the unit. Slack is the
worst of the unit at each corner, in ps, and utilization is the share of the core that cells and macros take. The worst recovery and
removal paths of each corner, and the paths from ``rst_ni`` to outputs, are written to
``6_reset_checks.rpt`` among the unit's reports. The report does not check that its runs were
made from the present RTL, and the unit lists in the Makefile are kept by hand, so a module
added to a top outside every unit would not be laid out. It takes the proof's verdict from the
equivalence checker's exit code, and reads neither the findings of the reference step nor its
list of modules kept as boxes.

The tables come from one run of ``make synth`` and then ``make pnr`` on a clean checkout, on 8
cores, which took 22 and 44 minutes, and ``make pnr`` passed. The Makefile has since changed only
to drop two deletions that a later step repeats, and the units were not laid out again. Every
unit of both builds has every net routed, no router DRC violation, no negative slack and no gap
in its constraints, and its routed netlist is proved equal to its RTL.

The reduced inference build (``make pnr-report``):

.. csv-table::
   :header: Unit, Cells / flops / macros, Utilization, WC setup / hold (ps), BC setup / hold (ps), "Recovery / removal, WC and BC (ps)", Equivalence

   ``glue``, "11 / 2 / 0", 0.0%, +1022.8 / +68.1, +1022.8 / +31.5, "none, only the synchronizer's clears", pass
   ``regs``, "27,001 / 4,485 / 0", 12.3%, +407.1 / +4.0, +744.2 / +21.1, "+1042.2 / +31.3, +1251.5 / +32.4", pass
   ``idx``, "182,432 / 30,772 / 97", 22.3%, +30.6 / +69.0, +603.3 / +16.9, "+240.2 / +208.2, +860.8 / +114.5", pass
   ``split``, "12,551 / 2,059 / 2", 8.1%, +162.5 / +33.4, +713.2 / +24.6, "+964.3 / +101.7, +1189.8 / +90.1", pass
   ``gather``, "25,701 / 5,377 / 0", 13.1%, +184.7 / +58.1, +871.6 / +30.9, "+1239.5 / +67.9, +1334.9 / +52.7", pass
   ``rob``, "56,842 / 11,373 / 8", 53.4%, +151.8 / +71.3, +658.6 / +15.7, "+668.7 / +204.4, +1048.8 / +123.5", pass
   ``cache``, "155,926 / 38,025 / 10", 54.9%, +271.6 / +45.0, +690.8 / +12.5, "+383.6 / +208.0, +939.2 / +107.2", pass
   ``unpack``, "101,622 / 12,647 / 0", 53.5%, +182.9 / +59.5, +910.2 / +24.4, "+998.1 / +72.5, +1229.5 / +62.1", pass
   ``reduce``, "30,792 / 5,920 / 4", 19.2%, +110.1 / +61.8, +597.6 / +25.9, "+1108.7 / +85.3, +1266.2 / +69.2", pass
   ``merge``, "57,050 / 9,528 / 30", 51.4%, +170.2 / +44.9, +802.5 / +10.7, "+599.7 / +269.6, +1021.8 / +146.9", pass
   ``post``, "53,943 / 6,257 / 9", 27.9%, +116.9 / +37.6, +821.1 / +25.0, "+629.4 / +170.9, +1037.5 / +114.0", pass
   ``out_stream``, "5,731 / 722 / 0", 2.2%, +907.3 / +48.3, +979.5 / +41.4, "+1391.6 / +55.1, +1406.5 / +52.5", pass
   ``core_merge``, "1,253 / 0 / 0", 0.4%, +604.1 / +152.4, +829.3 / +118.5, "none, no flops", pass

The reduced training build (``make pnr-report PNR_BUILD=train_reduced``) also holds the units
``glue``, ``split``, ``gather``, ``rob``, ``cache``, ``unpack``, ``reduce``, ``merge``, ``post``
and ``core_merge``, with the figures of the table above. Its other units:

.. csv-table::
   :header: Unit, Cells / flops / macros, Utilization, WC setup / hold (ps), BC setup / hold (ps), "Recovery / removal, WC and BC (ps)", Equivalence

   ``train_regs``, "32,176 / 5,775 / 0", 15.0%, +284.4 / +73.3, +709.9 / +37.4, "+929.2 / +77.4, +1193.6 / +53.5", pass
   ``train_idx``, "202,228 / 38,863 / 101", 21.6%, +7.2 / +64.4, +594.0 / +16.9, "+588.9 / +193.5, +1046.4 / +89.9", pass
   ``train_out_axi``, "57,060 / 10,334 / 3", 30.4%, +239.7 / +58.8, +705.6 / +16.5, "+939.1 / +175.1, +1188.9 / +111.0", pass
   ``train_update_front``, "53,504 / 11,755 / 12", 40.3%, +191.4 / +44.4, +708.5 / +11.7, "+682.6 / +67.2, +1078.7 / +57.0", pass
   ``train_update_adagrad``, "133,610 / 28,704 / 12", 58.2%, +51.3 / +31.0, +648.6 / +18.0, "+866.0 / +187.0, +1164.6 / +103.0", pass
   ``train_update_grad``, "38,952 / 7,879 / 16", 35.5%, +285.5 / +46.9, +878.0 / +4.6, "+982.5 / +92.2, +1206.2 / +68.1", pass
   ``train_update_sum``, "66,465 / 9,830 / 48", 54.7%, +171.4 / +50.0, +867.2 / +22.1, "+923.8 / +153.5, +1188.6 / +87.2", pass
   ``train_update_row_ctl``, "77,498 / 12,845 / 3", 39.3%, +61.8 / +23.1, +791.6 / +19.6, "+778.7 / +79.1, +1102.0 / +67.3", pass
   ``train_update_lanes``, "77,946 / 9,136 / 0", 53.4%, +163.6 / +45.2, +966.6 / +33.9, "none, no set or clear pins", pass
   ``train_update_read``, "1,544 / 192 / 0", 0.6%, +251.5 / +46.7, +668.2 / +40.9, "+1373.8 / +55.4, +1388.2 / +66.5", pass
   ``train_update_write``, "3,141 / 177 / 0", 1.1%, +470.6 / +53.6, +796.1 / +34.7, "+1383.9 / +53.6, +1393.2 / +65.5", pass
   ``train_update_hazard``, "25,842 / 5,267 / 3", 53.9%, +342.9 / +45.9, +793.1 / +10.8, "+880.5 / +63.4, +1160.3 / +55.5", pass
   ``train_update_rows``, "3,164 / 598 / 3", 53.3%, +756.0 / +20.9, +1075.9 / +21.5, "+1267.6 / +146.8, +1342.3 / +105.5", pass
   ``train_update_job``, "25,505 / 3,866 / 6", 10.6%, +170.7 / +16.2, +655.5 / +15.6, "+1063.0 / +111.3, +1246.1 / +86.8", pass

The worst removal slack is +31.3 ps, at the register block's descriptor registers at WC, and the
worst recovery slack is +240.2 ps, in the index unit. In the reorder buffer the path from
``rst_ni`` to the row port's R ready (``r_ready``) is the worst BC setup path of the unit, at
+658.6 ps. The register block's WC hold slack of +4.0 ps is on a path from the descriptor input
(``desc_beat_i``) into its descriptor registers. In earlier runs every unit took under seven
minutes for ``make pnr-unit PNR_THREADS=3`` (synthesis, layout and proof), and in this one no
step of the flow used more than 3.2 GB.

The units' cells in the two tables add up to 710,855 against the 606,276 cells of the whole
reduced inference build after synthesis, and to 1,294,326 against 1,184,537 for the reduced
training build. The build holds two unpack units, two reducers and
two halves of the row path's lanes where the table lists one of each, and layout adds buffers
and the clock tree. A unit alone also carries port buffers and timing repair that the build
does not need. The row arbiters of a build with one port have a single input each and are only
wiring, so ``glue`` holds little more than the reset synchronizer's two flops.

The wrappers of ``regs`` and ``train_regs`` bring out the register block's cache control,
command and counter ports, as the core connects them. With the counter input left open, the RTL
reference holds X for the counters of port 0, and a read of them loads that X into the read data
capture (``rdata_q`` in ``cur_regs_file``), where the netlist drives a value. The checker cannot
pair a value with an X that it must treat as free, so the proof ran out of its budget. The
capture itself has no reset, because a read whose setup phase falls in reset must return the
registers' reset values. Both proofs now take under 30 s.

Synthesis for layout estimates that three of the units above miss the clock under its derate,
and their layouts meet it: the Adagrad control by 18 ps, inside the FP adder of its state update,
the update unit's job control by 4 ps, in the add of the table base to the high half of the
row address, and the unpack unit by 1 ps, from a lane's operand register into its dequantizing multiplier. The
whole row path, whose control and lanes are laid out apart, meets it with 12 ps to spare
(``make pnr-synth PNR_UNIT=train_update_row``).

The write port's wrapper brings out the port's snoop handshake. With the snoop acknowledge left
open, synthesis removes the payload register file, and the equivalence check then finds the
RTL's register file with no partner in the netlist.

A run leaves its files in ``build/pnr/cur_unit_<unit>/`` and its proof in
``build/signoff/cur_unit_<unit>/routed/``. The first holds the synthesized netlist and the inner
stages of synthesis (``synth/``), the routed netlist without fill and tap cells and the routed
layout (``cur_unit_<unit>_routed.v`` and ``.def``), and the flow's log, logs, reports and
databases. No pictures of the layout are drawn or kept.

Netlist sign-off
================

``make signoff`` checks one netlist of a shipped build against its RTL in two ways, side by
side, and passes only if both pass. ``SIGNOFF_TOP`` names the build (``cur_build_reduced`` by
default).

The equivalence check proves the netlist equal to the RTL of its build, with the RAM macros
compared at their pins. Every power-up state of the netlist must act as some power-up state of
the RTL, and where the RTL holds X the netlist must agree whatever value the X takes. Only a
completed proof passes. A difference, a run that ends without an answer and a run that does not
finish within its budget (``EQ_BUDGET``, 3,600 s by default) all fail. ``EQ_MEMORY`` sets a
memory budget in GB. The inner stages of synthesis guide the search and are not trusted.

The gate-level run drives the netlist from the top-level testbench in place of the RTL. The
netlist uses the PDK's cell models without their timing, and the macros use the behavioural
models in ``syn/models``, so every flop and RAM word starts at X. Its ports are the RTL's
structs as flat vectors of the same widths, so they connect directly. The expected output comes
from the reference model as in ``make test``. From the first cycle after reset ends, the
testbench fails the run on X or Z on any of these outputs:

- the valid, ready and last outputs of the index port, every row port and the stream or write
  port;
- PREADY, and PSLVERR in the last cycle of an APB transfer;
- the interrupts.

The results go to ``build/signoff/TOP/STAGE/``. ``equivalence.txt`` holds the netlist, the
result (``pass``, ``not-equivalent``, ``no-answer`` or ``not-run``), the exit code and the
seconds taken, and the layout report reads it. ``gate_level.txt`` holds the result, cycles,
seconds and the number of cycles checked for X of each test, and ``result.txt`` joins both. The
gate-level run does not check timing, because no delays are annotated, and it covers only what
its tests exercise. To check a synthesized netlist, synthesize with ``SYNTH_STAGES`` so that the
stages are kept, then run the checks::

  SYNTH_STAGES=build/syn/cur_build_reduced/stages make synth SYNTH_TOP=cur_build_reduced
  make signoff SIGNOFF_TOP=cur_build_reduced

``make signoff-eq`` and ``make signoff-gls`` run one check alone. ``make pnr`` runs the
equivalence check on each unit's routed netlist, with the inner stages of that unit's synthesis
as hints (``make pnr-eq PNR_UNIT=<unit>`` alone). You can also point the check at any routed
netlist and the stages of its synthesis::

  make signoff-eq SIGNOFF_TOP=cur_unit_rob SIGNOFF_STAGE=routed \
    SIGNOFF_NETLIST=path/to/routed.v SIGNOFF_HINTS=path/to/stages

The gate-level tests also run on the RTL under ``make test``. On the netlists of the synthesis
table they give these results (``make signoff-gls SIGNOFF_TOP=cur_build_reduced`` and
``SIGNOFF_TOP=cur_build_train_reduced``):

.. list-table::
   :header-rows: 1

   * - Build
     - Test
     - Jobs
     - Result
   * - ``cur_build_reduced``
     - ``gls_forward``
     - five forward jobs, one per row format, with FP32, BF16 and FP16 output and all four pooling modes
     - pass, 3,634 cycles, no X on the 3,625 cycles after reset
   * - ``cur_build_reduced``
     - ``gls_cache``
     - the cache enabled with a pin window over 48 one-line rows, which one job fills and a second job of 256 rows hits, so that the cache drives the row port while its lines are valid
     - pass, 1,664 cycles, no X on the 1,655 cycles after reset, and the second job looked up 256 lines, hit 256 and read no memory beat
   * - ``cur_build_train_reduced``
     - ``gls_train``
     - one forward job, then one Adagrad backward job on the same table
     - pass, 6,302 cycles, no X on the 6,293 cycles after reset

On the netlists of this release, the runs took 24 s (reduced inference, both tests) and 19 s
(reduced training) of simulation, with the same cycle counts as in the release before.
The default builds have not been run at gate level, and no gate-level test has FP8 rows.

Every routed unit netlist of both reduced builds is proved equal to its RTL by ``make pnr``, each
in less than four minutes, so no unit has to be proved by its parts and no open tool stands in
for the equivalence checker. The whole synthesized builds have not been proved equal to their
RTL. Their last checks were made on an RTL before the cache's registers were added to the
register block, and gave no answer within 2,901 s (``make signoff SIGNOFF_TOP=cur_build_reduced``)
and 896 s (``make signoff SIGNOFF_TOP=cur_build_train_reduced EQ_BUDGET=2400``), where they were
stopped. They have not been repeated since the register block's wrappers were fixed.

Design limits
=============

A unit alone is timed with the constraints' port budgets on every port, which is stricter than
inside its build, and the units on a fixed die are far larger than they need to be, so unit
figures are no prediction of the whole build's layout. The whole reduced builds have not been
laid out, and their synthesized netlists have not been proved equal to the RTL (see Netlist
sign-off). The layouts with the thinnest margins are the register block (WC hold +4.0 ps), the
update unit's gradient loader (BC hold +4.6 ps) and the training index unit (WC setup +7.2 ps,
after its hold margin of 20 ps).

Every shipped build of default and reduced size meets the clock in synthesis by 7 to 26 ps (see
Synthesis), a margin that moves with unrelated changes. Three units miss their estimates under
the layout derate (the Adagrad control by 18 ps in the FP adder that every unit shares, the job
control by 4 ps and the unpack unit by 1 ps in its multiplier), and their layouts meet the clock.
A faster adder and multiplier would cost the default inference build 88 ps in an unpack unit's
weight multiplier.

A build with a cache adds four cycles to the idle latency even while the cache is disabled
(``target_idle_latency`` reads 32 cycles, against 28 in release 1.0, which had no cache, and
the limit of 40),
because every read and beat passes the cache's registers.

A miss goes to memory at its first line that is not valid, while the lookup of its later lines
goes on. The cache holds RREADY low for a beat of such a read until its lookup ends, taking the
beat's ID straight from the port through a 256-way select of flops. That path from the port's
RID to its RREADY meets the port budgets in the cache unit's layout (WC setup +271.6 ps for the
unit) and in the synthesis of the whole builds. AXI allows it, but inside a chip it leaves a
combinational path from the memory side's RID to its RREADY, which the system around the block
must time.

The cache's snoop acknowledges a written burst in the cycle its last line is issued, two cycles
before that line's state changes. This is safe because a read accepted after the acknowledge
reads the line state four cycles later at the earliest. That margin is checked by a simulation
assertion (``a_no_hit_after_snoop``) and by a bounded proof on a cache of 8 lines only (see
Formal proofs, Hot-row cache). The acknowledge is combinational from the snoop request through
each cache into the write port's join, and the training builds meet the clock with it.

The line state's ring of queued hits holds a second copy of the set and way of each hit that the
hit queue also holds, about 640 flops a port at 1,024 lines, because the line state and the data
path keep their own queues.

In the largest builds (32 lanes) each reducer's four-word drain buffer (4,324 bits) and the
merge unit's four-word output buffer (4,792 bits) are kept in flops over 4,096 bits, because the
next unit takes their head in the same cycle. With eight jobs the register unit's descriptor
table is 8,192 bits of flops.

Unpacking an INT8 or INT4 row takes one cycle more than its lines need, because the beat that
carries the scale and bias carries no line. FP8 rows take the INT8 byte path and are widened
exactly to FP32, and at D = 64 the reducers, not the row ports, bound their rate (see the
interface specification, Performance).

Updates of one row run one after another, each a full memory round trip (two with Adagrad),
because the written row is read again from memory.

Hazard-table entries
--------------------

Distinct rows that share a hazard entry are serialized, which changes timing only. The entry
is the row index modulo x^8 + x^4 + x^3 + x^2 + 1 over GF(2). From row 0, no two of 256 rows
share an entry at a stride of 2^n, or of 2^n + 1 with n of 8 or more (257, 4,097, 65,537), and
exactly two share one at 2^n - 1 with n of 8 or more (255, 4,095, 65,535). Other strides and
start rows collide as random rows do. Across 419 strides (2^n, 2^n + 1, 2^n - 1, small odd
multiples of 2^n and powers of ten), from row 0 and from 40 random start rows, at most 8 of 256
consecutive rows share one entry.

Three reducers and four ports
-----------------------------

In a build of three reducers and four ports, reducer 0 reads through ports 0 and 3 and each
other reducer through one port. Where the ports' reads in flight set the rate, reducer 0 gains
far less than its second port offers. In ``three_reducer_ports`` ports 0 and 3 carry 11,211 and
11,236 reads against 18,997 and 18,891 on ports 1 and 2, so reducer 0 takes about 18% more rows
than the others, not twice as many. Arrived rows wait in the reorder buffers of ports 0 and 3
(about 60 beats for about 300 cycles on average, against none on ports 1 and 2), so the limit
lies at reducer 0's input and not in the ports. It has not been traced further.
