===============
Formal proofs
===============

Two properties of the engine are easy to break and hard to hit in simulation:
the merge unit must process every window entry exactly once and release bags
in order, and the splitter must never reserve more window entries or merge
blocks than exist, with exactly one END entry per job. Each is checked by a
checker module that watches the unit's ports only. The same checker runs in
two ways:

* under SymbiYosys, with the unit at small sizes and its inputs held to the
  unit contracts by assumptions;
* in simulation, bound into the testbench, where every property is a
  concurrent assertion.

You run the proofs with ``make formal`` (``formal/run.sh``). The script runs
one task per core (set ``FORMAL_JOBS`` to change it) and starts the longest
tasks first. To run some tasks only, name them in ``FORMAL_TASKS``, for example
``FORMAL_TASKS="cache_small:fill cache_small:cover"``. It prints one ``PASS`` or ``FAIL`` line per task with its kind,
depth, wall-clock time and processor time, and fails on any failed,
undecided or missing proof and on a missing tool. Work folders and logs go to
``build/formal/``.

Merge ordering
==============

The checker (``cur_merge_order_props``, ``formal/merge_order_props.sv``)
mirrors the admission records, the drains and the skips, and follows each job
from its first window entry to its job end token.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Property
     - Holds when
   * - ``a_out_job``
     - Pooled lines and tokens belong to the oldest job not yet ended, so jobs
       end in admission order.
   * - ``a_bag_order``
     - The bags of a job leave in sequence from bag 0, each exactly once.
   * - ``a_bag_whole``
     - A bag leaves only after all of its chunks were admitted.
   * - ``a_bag_good``
     - No bag leaves at or after the first bag with an error or skipped chunk.
   * - ``a_line_order``, ``a_line_last``
     - Lines of a bag leave in order 0 to n - 1, with ``last`` on line n - 1,
       n = ceil(D / L).
   * - ``a_token_bags``
     - The token's bag count equals the bags released, which equals the bags
       admitted whole before the first bad bag.
   * - ``a_token_status``, ``a_token_error``
     - The token carries the first chunk error in window order, else the END
       entry's status, with its bag and position.
   * - ``a_token_blocks``, ``a_token_window``
     - By the time of a job's token, every merge block and window entry
       reserved up to its END has been returned (nothing lost).
   * - ``a_blocks_bound``, ``a_window_bound``
     - Merge never returns more blocks or window entries than were reserved
       (nothing freed twice).
   * - ``a_drain_wait``
     - A drain line waits at most ``DrainBound`` cycles in which the output
       accepts. The default is 2 x 1,024 / (4L) + R + 24 cycles, because a
       list walk of two full-size partials holds the free list that long.
   * - ``a_room``
     - The checker's own table of jobs in flight has room (64 by default).

Split credits
=============

The checker (``cur_split_credit_props``, ``formal/split_credit_props.sv``)
counts reservations from the admission records and returns from
``win_free_i`` and ``blocks_freed_i``, and keeps the slot groups that each
reducer holds.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Property
     - Holds when
   * - ``a_window_cap``
     - Admitted entries not yet freed never exceed the window.
   * - ``a_blocks_cap``
     - Merge blocks reserved and not yet returned never exceed the buffer.
   * - ``a_win_index``
     - Window indices follow the admission count.
   * - ``a_end_owed``
     - An END entry is admitted only for a job whose END the bag stream has
       delivered and which has no END yet, so each job gets exactly one.
   * - ``a_entry_open``
     - Chunk and empty entries belong to a job that is open (no entry after
       its END).
   * - ``a_adm_order``
     - Entries follow job, bag and chunk order: the next chunk of the bag, or
       the next bag from chunk 0, or the END (also in mid-bag after a stop).
   * - ``a_grant_once``, ``a_skip_once``
     - Every ready chunk gets at most one grant or cancel, and a skip to merge
       names a ready chunk that got no slot, once.
   * - ``a_slot_owner``, ``a_slot_place``
     - A granted slot group is free and aligned, lies inside the reducer, and
       its port is the reducer's. Where one port feeds each reducer, a group is
       free again once the gather reports that it has taken its chunk's last
       index, and its base slot holds at most two chunks that the reducer has
       not drained. Where several ports feed one reducer, a group is free again
       only once the reducer drains its chunk.

Proof sizes and assumptions
===========================

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Item
     - Merge proof
     - Deep merge proof
     - Split proof
   * - Build
     - 2 reducers, 8 lanes, 2 jobs, 8 merge blocks, window of 16
     - as the merge proof, with a window of 4, 2-bit window indices and one
       reducer that drains
     - 1 port, 2 reducers, 8 lanes, 2 jobs, 32 merge blocks, window of 4
   * - Rows and chunks
     - D from 1 to 40 (up to 5 lines, 2 blocks), C = 16, up to 4 chunks a bag
     - D from 1 to 8 (one line), C = 16, bags of exactly 4 chunks, one job
       slot
     - D from 1 to 1,024 (every slot group size), C of 16 or 32, bags of up
       to 40 indices
   * - Kind
     - bounded model check (abc ``bmc3``) and covers (btormc), depths below
     - bounded model check (abc ``bmc3``) and covers (btormc), depth below
     - bounded model check (abc ``bmc3``) and covers (btormc), depths below

The window is cut down. In the merge proof it has 16 entries and the
admission count stays below 16, so the window never wraps and the unit sees
exactly the traces of the full window. The deep merge proof (``merge_deep``)
checks the wrap. It sets the window index width to 2 bits with the define
``CUR_FORMAL_WINW`` and the window to 4 entries, so window indices wrap after
four admissions as they do after 256 in the shipped builds. To reach a
combine of combines within its depth it also narrows the environment to one
job slot, bags of four good chunks with data, one reducer that drains, no
empty bags, no skips and an output that is always ready. In the split proof the window has 4 entries, and because the
window credit alone bounds the live entries, a window of 4 behaves as the 256
of the shipped builds at a smaller count, and the window fills within the
proof depth. The floating-point lanes and the merge banks' read data are
cut points, because the properties look at control only, so pooled data is
not checked here (the merge unit test checks it).

The assumptions restate the unit contracts:

* admissions come in window order under window and block credit, with bags
  in order, chunks in order and one END per job (a stop END may come in
  mid-bag with status 0x04, 0x05 or 0x06);
* a job slot is reused only after the previous job's token;
* each reducer drains one admitted, unstarted chunk at a time, lines in order
  with ``last`` on line n - 1 (or one empty record), and holds its payload
  while stalled;
* a skip names an admitted chunk that no reducer has started;
* for the splitter, the bag stream follows the idx contract, ready chunks
  arrive in fetch order, merge frees window entries in order and a chunk's
  entry only after its grant or skip, merge returns no more blocks than it
  holds, each gather reports a granted chunk once, reducers drain only chunks
  that hold a group, idx takes every grant in the cycle it is offered, and
  stops name an open job.

Split pushes a cancel to idx and a skip to merge in the same cycle. If the
cancel waited in split's grant queue, merge could free the skipped entry and
split could fetch a new chunk into it before idx saw the cancel, so the proof
takes every grant at once, as idx does (its grant ready is tied high). The
split proof has one port and two reducers, so it checks early release of slot
groups. Builds in which several ports feed one reducer hold a group until
drain, and that case is checked in simulation, where the checker derives the
condition from the build as the grant unit does.

Each ``.sby`` file splits its properties into groups, one bounded task each,
because the solver reaches a greater depth on a few properties at a time. Each
file also has a ``cover`` task that must reach every cover point (for merge a
job's second bag, an error token, a two-line bag, eight live window entries
and a combine; for the deep merge proof a combine, a window index used a
second time, and a combine at stack level 2 after two earlier combines; for
split a full window, all blocks reserved, a stop END in mid-bag, a group of
eight slots, a cancel, a second job, a grant into a group that still holds an
undrained chunk and a drain while two chunks hold one group), which shows that
the assumptions leave those traces reachable.

abc has no cover mode, so the cover tasks run btormc on a model whose memories
are mapped to registers (``btor --nomem btormc``). Without ``--nomem`` the
traces of the merge covers could not be read back. Each cover trace is replayed
in simulation (``vcd_sim on``) and checked against the assumptions before the
task passes, so a trace that breaks them fails the task.

Simulation
==========

In simulation the checkers are bound to every instance of the units:

.. code-block:: systemverilog

   bind cur_merge cur_merge_order_props #(.Cfg(Cfg)) u_order_props (.*);
   bind cur_split cur_split_credit_props #(.Cfg(Cfg)) u_credit_props (.*);

The assumptions are left out of simulation, where the real neighbours drive
the ports.

Results
=======

Every proof is bounded. An unbounded proof (abc ``pdr``) was tried on the
merge unit and did not converge within minutes, so none is claimed. The depth
counts clock cycles from the release of reset.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Task
     - Properties
     - Depth
     - Result
   * - ``merge_order order``
     - ``a_out_job``, ``a_bag_order``, ``a_line_order``, ``a_line_last``,
       ``a_room``, ``a_drain_wait``
     - 17
     - pass
   * - ``merge_order bags``
     - ``a_bag_whole``, ``a_token_bags``
     - 15
     - pass
   * - ``merge_order good``
     - ``a_bag_good``
     - 12
     - pass
   * - ``merge_order token``
     - ``a_token_status``, ``a_token_error``
     - 14
     - pass
   * - ``merge_order credit``
     - ``a_token_blocks``, ``a_token_window``, ``a_blocks_bound``,
       ``a_window_bound``
     - 16
     - pass
   * - ``split_credit credit``
     - ``a_window_cap``, ``a_blocks_cap``, ``a_win_index``
     - 9
     - pass
   * - ``split_credit order``
     - ``a_end_owed``, ``a_entry_open``, ``a_adm_order``
     - 11
     - pass
   * - ``split_credit grant``
     - ``a_grant_once``, ``a_skip_once``
     - 15
     - pass
   * - ``split_credit slots``
     - ``a_slot_owner``, ``a_slot_place``
     - 16
     - pass
   * - ``merge_deep deep``
     - ``a_out_job``, ``a_bag_order``, ``a_line_order``, ``a_line_last``,
       ``a_bag_whole``, ``a_token_bags``
     - 20
     - pass
   * - ``merge_order cover``
     - all merge covers
     - 18
     - all reached
   * - ``merge_deep cover``
     - a combine, a window wrap, a combine of combines
     - 20
     - all reached
   * - ``split_credit cover``
     - all split covers
     - 16
     - all reached

Engines and run time gives each task's engine and processor time. The cover
tasks show how far the bounds reach. The first combine of two chunks ends at
cycle 9, so every merge task checks traces through combines. In the deep proof
a window index is used a second time at cycle 13, and a combine at stack level
2 whose operands are both combines ends at cycle 19, so its depth of 20 covers
a window wrap and combines at two stack levels. Deeper stacks are checked by the same properties in simulation (the
merge unit test reaches 20 entries).
In the split proof a full window is reached at cycle 8 and all merge blocks at
cycle 5, so both caps are met at their limit within the depth. A grant into a
group that still holds an undrained chunk is first reached at cycle 13, and a
drain while two chunks hold one group at cycle 14, so the ``slots`` task at
depth 16 and the ``grant`` task at depth 15 both check traces in which a second
chunk takes a group and the first drains from it. In a single task the four
grant properties had not passed cycle 15 after six processor minutes, so they
are split into two tasks. The ``grant`` task passes at depth 16 as well, but
cycle 15 alone takes seven processor minutes (574 s in all) with abc's own
solver, so it is run to depth 15 to keep ``formal/run.sh`` within a few
minutes. Depth 16 has not been tried with CaDiCaL, which now runs the task.

In simulation, with both checkers bound, no property failed in:

* the merge unit test in its four configurations (2, 4, 8 and 16 reducers with
  8, 16 and 32 lanes, stacks up to 20 entries);
* the top-level tests sum_bag_sizes, sum_many_chunks, sum_all_reducers,
  sum_padding, sum_two_rings, oob_abort and slverr_row, on the default and
  reduced builds;
* target_beat_slots on the default build, and build_range on its eight builds,
  which include the two_reducers build that holds slot groups until drain.

On a copy of the two_reducers build with early release forced on, build_range
(seed 81) fails. The checker's ``a_slot_owner`` fires at the first grant into a
group that the build still holds, and with the checker also forced to early
release, the reducer's ``a_slot_one_chunk`` fires before the first wrong
output beat (bag 0, beat 0).

Hazard table
============

The update unit's row-hazard table (``cur_update_hazard``) must never let two
updates of one entry run at once, and it must hand a busy entry to its parked
indices in the order they arrived. The checker (``cur_hazard_own_props``,
``formal/hazard_own_props.sv``) watches the table's ports and reads four of its
registers: the busy and parked bits of every entry and the table stage's valid
bit and entry. It counts the indices that enter the table and the claims that
leave it, in total and per entry, and marks an entry as owned from the cycle
its claim leaves until the entry is released.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Property
     - Holds when
   * - ``a_one_owner``
     - A claim leaves only for an entry that is not owned, so at most one
       update owns an entry.
   * - ``a_oldest``
     - The k-th claim of an entry carries the k-th index of that entry in input
       order. The oldest parked index therefore claims the entry, and no parked
       index is skipped or handed out twice.
   * - ``a_conserved``
     - Indices taken less claims handed out equal the indices in the table
       stage, the parked store and the output register, so none is lost or
       duplicated.
   * - ``a_free_empty``
     - An entry that is not busy has no index waiting, other than one in the
       table stage.
   * - ``a_parked_busy``, ``a_owner_busy``
     - An entry with parked indices, or one that a claim owns, is busy.
   * - ``a_release_owned``
     - Only an owned entry is released. This is an assumption of the proof and
       an assertion in simulation.

The proof instance (``cur_hazard_own_formal``) has 2 entries, 3 parked places
and a 3-bit index. The entry is then the parity of the index, so indices 1, 2,
4 and 7 share entry 1. The module takes the entry count, the place count and
the index width as parameters, and the shipped builds use 256, 64 and 64. Each
index carries its ordinal among the indices of its entry as its data, which is
what ``a_oldest`` compares. The assumptions are that reset is released after
the first cycle, that an index which is not taken is held, that the data is the
ordinal, and that a release names an owned entry, at most one a cycle.

The ``cover`` task reaches a full parked store, the second claim of one entry
and an index that is held because its entry is released in the same cycle.

Hazard table results
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Task
     - Properties
     - Depth
     - Result
   * - ``hazard_own own``
     - ``a_one_owner``, ``a_conserved``, ``a_free_empty``, ``a_parked_busy``,
       ``a_owner_busy``
     - 18
     - pass
   * - ``hazard_own order``
     - ``a_oldest``
     - 16
     - pass
   * - ``hazard_own cover``
     - all hazard covers
     - 12
     - all reached

Both proofs are bounded model checks, ``own`` with ``smtbmc`` and Bitwuzla and
``order`` with abc ``bmc3`` and CaDiCaL, the fastest engines for each (see
Engines and run time). The depth counts clock cycles from the release of
reset. An unbounded proof (abc ``pdr``) did not converge within several minutes
at this size. The covers are
reached at cycles 5 (held index), 7 (full store) and 10 (second claim of an
entry), so both depths include a full store and claims handed on through it.

Each property fails on a copy of the table with one rule broken on purpose.
These runs are not part of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule broken
     - Property that fails, at cycle
   * - the table stage does not hold an index whose entry is released in the
       same cycle
     - ``a_free_empty`` and ``a_parked_busy``, 6
   * - a release frees the entry without waking its parked index
     - ``a_free_empty`` and ``a_parked_busy``, 6
   * - the table stage does not stall while the parked store is full
     - ``a_conserved``, 8
   * - a release wakes the newest parked index instead of the oldest
     - ``a_oldest``, 9
   * - a release does not advance the head of the list
     - ``a_oldest``, 13
   * - a busy entry is claimed again instead of parking the index
     - ``a_one_owner``, 5

In simulation the checker is bound into the hazard table's unit testbench
(``dv/unit/hazard/run.sh``), at 256 entries, 64 places and a 64-bit index and
at two smaller sizes, where the testbench puts each index's ordinal in the low
byte of its data. No property failed there. The update unit itself carries the
same rules as concurrent assertions at the end of ``cur_update``: at most one
read-modify-write per entry, claims of an entry in batch order, one release per
claim and nothing issued after a read or write error.

Hot-row cache
=============

The cache must never replace a way that a read still needs, and it must never
keep or hit the data of a fill that may be older than a completed write. Three
checkers watch it, all in ``formal/cache_victim_props.sv``.
``cur_cache_victim_props`` watches the line state (``cur_cache_state``): its
commit, fill, snoop and command inputs, its state flops and the lines of its
queued hits. The proof checks ``a_valid_by_fill`` and ``a_pin_limit`` on every
line. Bound into a simulation, they look only at the lines written in the cycle
before, because a command only clears bits, and so they cost no sweep of the
lines in every cycle.
``cur_cache_fill_props`` watches the memory side, the commands and the snoop
port of ``cur_cache``, keeps for each memory read the beats that a completed
snoop or an invalidate has met since its AR left, and follows each memory beat
to the cycle in which its fill reaches the line state. Bound into a simulation,
it keeps the cycle of each read's AR and a log of the last 4,096 completed
snoops instead, and looks up a beat's line in that log when the beat arrives.
``a_log_depth`` fails a run in which one read meets more snoops than the log
holds. The proof compiles both forms, with a log of 16 entries and cycle
counts of 6 bits, and ``a_log_agree`` checks that they give the same answer on
every memory beat.
``cur_cache_snoop_props`` watches the read handshakes, the snoop port and the
lookup's commits for one line, which the solver chooses and holds for the
whole trace, so the proof covers every line.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Property
     - Holds when
   * - ``a_victim_free``
     - An allocation takes a way that is neither pending nor pinned and has no
       queued hit.
   * - ``a_valid_by_fill``
     - A line becomes valid only through an OKAY fill of its pending way that
       is not marked drop and that no snoop or invalidate meets in the same
       cycle.
   * - ``a_pin_limit``
     - No set has four pinned ways.
   * - ``a_fill_aligned``
     - Every fill of the line state is the memory beat of the same read two
       cycles before, in the set of that beat's line. This keeps the checker in
       step with the fill path, so the next property cannot hold vacuously.
   * - ``a_stale_not_valid``
     - A beat of a line that a snoop met, where the beat's memory read left
       before the write port presented that snoop, does not leave its line
       valid three cycles after its fill. The same holds for a memory read
       that left before an invalidate. Such a beat can carry data from before
       the write. The cache acknowledges a snoop as it issues the burst's last
       line and changes that line's state two cycles later, so a stale fill
       that lands in between leaves its line valid until then.
   * - ``a_log_agree``
     - On every memory beat, the log of completed snoops calls the beat stale
       exactly when the sweep does.
   * - ``a_log_room``
     - The proof's 6-bit cycle count of the log has not run out. Note that
       ``a_log_depth`` cannot fail within the proof, because its log has 16
       entries and at most one snoop completes a cycle.
   * - ``a_no_hit_after_snoop``
     - No read accepted after the acknowledge of a snoop burst hits a line
       whose read was accepted no later than the burst's first cycle. A line
       allocated after that acknowledge, for a read accepted no later than the
       burst's first cycle, counts the same from the acknowledge. This is the
       margin of the snoop, which acknowledges a burst two cycles before its
       last line's state changes, while a read accepted after the acknowledge
       reads the line state four cycles later at the earliest.
   * - ``a_cycle_room``
     - The snoop checker's cycle count, 5 bits wide, has not run out. It fails
       every proof deeper than 30 cycles, which then needs a wider count
       (parameter ``CycleW``).

``a_no_hit_after_snoop`` is also a concurrent assertion at the end of
``cur_cache``, where simulation checks every line at once with cycle numbers
and a history of bursts. That form cannot be proved, so the snoop checker
restates it for one line with a small cycle count, in a form that the proof
takes.

Proof sizes and assumptions
---------------------------

The proof instance (``cur_cache_victim_formal``) takes the cache size, the
number of read IDs, the longest burst and two narrowings as parameters. Two
``.sby`` files run it at two sizes.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Item
     - ``cache_victim``
     - ``cache_small``
   * - Lines
     - 256 in 64 sets of 4 ways, the smallest build with a cache
     - 8 in 2 sets of 4 ways
   * - Reads
     - IDs 0 to 3, bursts of up to 4 lines
     - IDs 0 to 7, bursts of up to 2 lines
   * - Snoops
     - up to 4 lines
     - up to 2 lines
   * - Addresses
     - all 64 bits
     - the low 13 bits (lines 0 to 127 in two 4 KB pages), in reads, snoops
       and pin windows
   * - Pin windows
     - free in every cycle
     - free at reset, then held
   * - Engine
     - abc ``bmc3`` with the memories mapped in the script for the fill task,
       ``smtbmc`` with Bitwuzla for the victim task and with Boolector for the
       cover task
     - abc ``bmc3`` with the memories mapped in the script for the proofs
       (with CaDiCaL for the snoop task), btormc (``btor --nomem btormc``) for
       the covers

Within the depth of the 256-line tasks no fill was seen to turn stale, no valid
way to be replaced and no lookup to find every way taken (see the results). The
small cache reaches all of them within 14 cycles. Its two sets and bursts of up
to two lines keep the rule that the shipped builds follow, where a burst of up
to 64 lines meets each of at least 64 sets at most once, so the small cache
sees the same kinds of traces at a smaller count. Eight IDs let five reads be in flight,
which a lookup that finds four pending ways needs. ``cur_cache_state`` takes
any power of two from 2 sets up. The shipped range of 256 to 4,096 lines a port
is still checked for every build by the configuration check of the top level.

The IDs and the addresses are narrowed in the wiring of the harness, by
passing the cache only the low bits of each, so that the other IDs and the
upper address bits are constant and drop out of the proof.

The assumptions restate the contracts of the neighbours, narrowed to keep the
proof small:

* reset is released after the first cycle;
* the reorder buffer uses read IDs unique among its reads in flight, with INCR
  bursts of 64-byte beats inside a 4 KB page, holds its AR while ARREADY is
  low and keeps RREADY high;
* memory takes or holds off an AR in any cycle and returns beats only for
  reads in flight, from the cycle after the AR on, with RLAST on the last, any
  response, in any order between IDs, and holds a beat while RREADY is low, so
  the shortest latencies are among the traces;
* the write port presents snoops inside a page and holds each until the cache
  takes it;
* the enable and the commands are free, and so are the pin windows, except as
  the table gives.

The data RAM's read data is a cut point, because no property looks at data,
and the data of memory beats is left free while a beat is stalled.

The ``cover`` task of ``cache_small`` reaches every one of its cover points:

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Cover point
     - Trace
     - Step
   * - ``c_snoop_pending``
     - a snoop applied to a pending line
     - 8
   * - ``c_dropped_fill``
     - a fill of a line marked drop
     - 11
   * - ``c_no_candidate``
     - a lookup that wants a way and finds none that it may take
     - 11
   * - ``c_stale_fill``
     - a fill of a beat that a snoop has made stale
     - 12
   * - ``c_fill``
     - a fill that makes its line valid
     - 12
   * - ``c_replace_valid``
     - an allocation that replaces a valid way
     - 13
   * - ``c_late_lookup``
     - a lookup of a line that a snoop made stale, by a read accepted in the
       cycle after the acknowledge
     - 14
   * - ``c_busy_or_pinned``
     - a lookup that wants a way and finds every way pinned or with a hit
       waiting
     - 14

The ``cover`` task of ``cache_victim`` reaches ``c_dropped_fill`` and
``c_fill`` only. The other cover points are taken out of it, because a run to
16 cycles at 256 lines had not finished cycle 14 after 18 minutes.

In simulation the checkers are bound into every cache of the top-level
testbench by ``dv/tb/tb_binds.sv``. ``cur_cache_fill_props`` is bound through
``cur_cache_checks``, which reaches the fill path by upward names and exists
only in builds with a cache:

.. code-block:: systemverilog

   bind cur_cache_state cur_cache_victim_props #(.Sets(Sets), .HitDepth(HitDepth)) u_victim_props (.*);
   bind cur_cache cur_cache_checks #(.Cfg(Cfg)) u_checks (.*);

The cache also carries its own concurrent assertions, among them
``a_victim_free``, ``a_fill_by_owner``, ``a_dropped_stays_invalid`` and
``a_line_state`` in ``cur_cache_state``, which the first checker repeats in a
form that the proof takes.

The write has landed in memory before the write port presents its snoop, so a
memory read whose AR left after that cycle returns the new data, and the
checker does not count it as stale. A first version of the checker counted
every read in flight when the snoop completed. In the cache unit testbench it
failed on snoops of several lines, where a line was allocated after the snoop
had passed it, because such a fill is new data and the cache keeps it, as it
may.

Hot-row cache results
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Task
     - Properties
     - Depth
     - Result
   * - ``cache_small fill``
     - ``a_fill_aligned``, ``a_stale_not_valid``
     - 16
     - pass
   * - ``cache_small snoop``
     - ``a_no_hit_after_snoop``, ``a_cycle_room``
     - 16
     - pass
   * - ``cache_small victim``
     - ``a_victim_free``, ``a_valid_by_fill``, ``a_pin_limit``
     - 15
     - pass
   * - ``cache_small cover``
     - the eight cover points above
     - 16
     - all reached by step 14
   * - ``cache_small log``
     - ``a_log_agree``, ``a_log_depth``, ``a_log_room``
     - 11
     - pass
   * - ``cache_small log_cover``
     - ``c_log_stale``, a beat that both forms call stale
     - 16
     - reached at step 10
   * - ``cache_victim victim``
     - ``a_victim_free``, ``a_valid_by_fill``, ``a_pin_limit``
     - 14
     - pass
   * - ``cache_victim fill``
     - ``a_fill_aligned``, ``a_stale_not_valid``
     - 14
     - pass
   * - ``cache_victim cover``
     - ``c_dropped_fill``, ``c_fill``
     - 13
     - all reached

Every proof is bounded, and the depth counts clock cycles from the release of
reset. Engines and run time gives each task's engine and processor time.

At 256 lines a lookup commits four cycles after the read is accepted and a
fill reaches the line state two cycles after its beat, so the depth of 14
includes allocations, fills and drops (first reached at steps 11 and 12). The
stale fill, the replacement of a valid way and the lookups with no candidate
way were not reached there within 14 cycles when the AR still left with the
commit of a burst's last line, and those cover points have not been tried at
256 lines since a miss leaves at its first line that is not valid.

In ``cache_small`` the depths reach past every cover point. Each proof
therefore checks traces with a stale fill, whose line ``a_stale_not_valid``
looks at by step 14, with the replacement of a valid way (step 13), with a
lookup that finds every way pinned or with a hit waiting (step 14) and with a
lookup of a stale line by a read accepted in the cycle after the acknowledge
(step 14). One more cycle had not finished after about five more minutes of
processor time in any of the three proofs, so the depths stop there. The proofs
use abc ``bmc3``, and the script maps their memories (``memory_map -formal``)
so that the model's own optimization prunes the memory words. In a trial on the
fill task side by side, ``smtbmc`` with Bitwuzla took nine minutes of
wall-clock time for step 13 alone, while abc reached step 14 within a minute.

The ``log`` task stops at 11 cycles. With the agreement check inside the fill
task, abc took 167 s for step 10 and had not ended step 11 when it was stopped,
and a task of its own ended step 11 only after 399 s. It therefore checks the
earliest stale beats (step 10) but not the later reads that the fill proof
reaches. ``c_log_stale`` has a cover task of its own, because in the ``cover``
task the log made the other covers several times slower.

The cover task runs btormc, as the merge and split covers do. On the 256-line
cache btormc returned a cover trace that broke the assumptions, with and
without ``--nomem``, and ``cache_victim cover`` therefore stays on ``smtbmc``,
with Boolector, which reaches both covers in about half the time of Bitwuzla.
Because every btormc trace is replayed in simulation and checked against the
assumptions, such a trace fails its task instead of reaching a cover.

Each bounded proof leaves out:

* traces longer than its depth, among them a full hit queue (64 entries) and a
  hit that waits its 16 cycles behind memory beats;
* at 256 lines, the cases that the small cache reaches (stale fills, valid
  ways replaced, lookups with no candidate way);
* in ``cache_small``, reads and snoops of 3 to 64 lines, read IDs above 7,
  addresses at or above 8 KB, windows that change after reset (so a lookup
  that overlaps a window write), and windows of more than 255 lines;
* in ``cache_small log``, beats after cycle 10, so the agreement of the log
  and the sweep is checked only for the first reads of a trace;
* in both, the data of hits and fills, RREADY held low by the reorder buffer,
  and snoops in the inference variant, where they are tied off.

Simulation checks these cases with the same checkers bound, except for
``a_no_hit_after_snoop``, which simulation checks in its own form in
``cur_cache``.

In the cache unit testbench (256 lines, scenarios ``cache_unit_snoop``,
``cache_unit_cex_snoop_in_pipeline``, ``cache_unit_cex_drop`` and
``cache_unit_random``, seed 1), with both checkers bound, no property failed
over 9,628 fills, 707 of them stale. The top-level test
``cache_train_fwd_bwd_fwd`` and ``cache_train_shared_state`` on the training
build passed with the checkers bound. The unit testbench's own file list does
not yet bind them.

Two copies of the cache with one rule broken ran the first three of those
scenarios. On a copy of the line state in which a snoop or an invalidate does
not mark a pending line drop, ``a_stale_not_valid`` fails 522 times,
from the first stale fill on, and ``a_valid_by_fill`` 11 times, where the snoop
and the fill meet in one cycle. On a copy in which the snoop no longer compares
its line with the allocations of the last two cycles, every property holds
and every scenario passes. That comparison was not needed for coherence in the
RTL of those runs, because a read's AR left with the commit of its last line, so
every allocation whose memory read could predate a snoop was already in the
line state when the write port presented the snoop. A miss now goes to memory
at its first line that is not valid, so such an allocation can be committed
during the snoop, and the comparison is needed. On a copy without it,
``cache_unit_snoop`` fails (seed 1, 256 lines) with 87 stale hit beats and two
hits where a miss was due, and ``a_no_hit_after_snoop`` fails 121 times.
These runs are not part of ``make formal``.

A deliberate test bug on a copy of the line state shows that the small proofs
catch a snoop that forgets a pending line. In the copy, the snoop writes no way
that is pending, so it never marks one drop. The ``cache_small fill`` task
then fails at step 15, where ``a_stale_not_valid`` finds the line of a stale
fill valid three cycles after the fill. The copy ran by hand, from a build
folder with an ``.sby`` file whose file list names it, and is not part of
``make formal``. On the same copy the ``cache_small snoop`` task fails at step
13, on ``a_no_hit_after_snoop``, with abc's own solver. Run again with
CaDiCaL, which the task now uses, it fails at step 13 too (abc writes no trace
there, so the failing assertion was not read).


Engines and run time
====================

Each task runs the engine that ended it soonest, with the same properties and
depth. The table gives the engine and the processor time of each task as
``formal/run.sh`` reports it, with two tasks at a time on two cores, before
and after the engines were chosen per task. ``-c`` makes abc ``bmc3`` use
CaDiCaL in place of its own SAT solver.

.. csv-table::
   :header: Task, Engine, Before, After

   ``cache_small fill``, abc ``bmc3``, 89 s, 96 s
   ``cache_victim victim``, ``smtbmc`` Bitwuzla, 82 s, 85 s
   ``merge_order order``, abc ``bmc3 -c``, 89 s, 80 s
   ``merge_order credit``, abc ``bmc3 -c``, 88 s, 65 s
   ``merge_order bags``, abc ``bmc3 -c``, 80 s, 61 s
   ``cache_small snoop``, abc ``bmc3 -c``, 59 s, 51 s
   ``cache_small log``, abc ``bmc3``, 44 s, 43 s
   ``cache_victim fill``, abc ``bmc3``, 42 s, 40 s
   ``split_credit slots``, abc ``bmc3``, 36 s, 33 s
   ``merge_deep deep``, abc ``bmc3 -c``, 41 s, 32 s
   ``split_credit grant``, abc ``bmc3 -c``, 51 s, 32 s
   ``cache_victim cover``, ``smtbmc`` Boolector, 58 s, 30 s
   ``merge_order token``, abc ``bmc3``, 27 s, 25 s
   ``merge_order good``, abc ``bmc3 -c``, 34 s, 24 s
   ``cache_small cover``, btormc, 22 s, 22 s
   ``cache_small victim``, abc ``bmc3``, 21 s, 21 s
   ``merge_deep cover``, btormc, 11 s, 12 s
   ``hazard_own own``, ``smtbmc`` Bitwuzla, 11 s, 11 s
   ``hazard_own order``, abc ``bmc3 -c``, 14 s, 10 s
   ``split_credit order``, abc ``bmc3``, 8 s, 9 s
   ``merge_order cover``, btormc, 8 s, 8 s
   ``cache_small log_cover``, btormc, 8 s, 8 s
   ``split_credit cover``, btormc, 8 s, 8 s
   ``split_credit credit``, abc ``bmc3``, 5 s, 6 s
   ``hazard_own cover``, ``smtbmc`` Bitwuzla, under 1 s, under 1 s

Both runs were made with ``FORMAL_JOBS=2 make formal``, pinned to two cores of
a machine shared with other work. The tasks took 936 s of
processor time in all before and 812 s after, 13 % less. ``/usr/bin/time``
counted 950 s and 825 s of user and system time, and 9 min 5 s and 7 min 20 s
of wall-clock time. The machine was busier during the second run, with a load
average of about 11 on its eight cores at the end, against about 5 when the
first run started, and load inflates processor time. ``cache_small fill``, whose engine did not change,
took 96 s there, and 82 s in an earlier run of the same engines (but for
``hazard_own order``, then still on Bitwuzla), whose tasks took 782 s in all.
The times of a task therefore vary by several seconds from run to run, and
only the larger changes in the table come from the engines.

The other engines were tried on one task at a time, two at once on the same
two cores, and each trial was stopped once it had run for about the processor
time of the engine in place. The solver options of abc ``bmc3`` were tried by
running ``yosys-abc`` on the task's AIG model from the first run, with the
commands of the abc engine, and the other trials ran through SymbiYosys. None
of these beat the engine of the table:

.. csv-table::
   :header: Task, Engine tried, Result

   ``cache_victim victim``, "abc ``bmc3``, memories mapped in the script", no answer in 150 s
   ``cache_victim victim``, "abc ``bmc3 -c``, memories mapped in the script", no answer in 90 s
   ``cache_victim victim``, "``smtbmc`` Yices, Boolector", no answer in 100 s
   ``cache_victim cover``, "``smtbmc`` Yices", no answer in 70 s
   "``hazard_own own``, ``order``", "``smtbmc`` Yices, Boolector", no answer in 40 s
   ``hazard_own own``, abc ``bmc3``, pass in 23 s
   ``hazard_own own``, abc ``bmc3 -c``, no answer in 15 s
   ``hazard_own order``, abc ``bmc3``, no answer in 40 s
   ``merge_order order``, "abc ``bmc3 -g`` (Glucose)", pass in 89 s
   ``merge_order order``, "abc ``bmc3 -s`` (Satoko)", no answer in 90 s
   ``cache_small fill``, abc ``bmc3 -g``, "pass in 74 s, against 76 s"
   ``cache_small fill``, abc ``bmc3 -c``, no answer in 110 s
   "``merge_order token``, ``split_credit order``, ``slots``, ``cache_small victim``, ``cache_victim fill``", abc ``bmc3 -c``, no answer within the time of ``bmc3``
   ``cache_small log``, abc ``bmc3 -c``, "pass in 27 s, as ``bmc3``"
   ``split_credit credit``, abc ``bmc3 -c``, "pass in 4 s, against 2 s"
   ``split_credit credit``, "``smtbmc`` Yices", "pass in 6 s, against 5 s for the task"
   ``split_credit order``, "``smtbmc`` Yices", no answer in 12 s
   "``split_credit credit``, ``order``, ``cache_small victim``", abc ``pdr``, no answer in 60 s

No full proof is claimed, because abc ``pdr`` did not end within a minute on
the three smallest proofs. It was not tried on the larger ones, where it had
already failed to converge (see Merge ordering and Hazard table). The
``smtbmc`` solvers were not tried on the merge and ``cache_small`` proofs, nor
on the split proofs other than ``credit`` and ``order``. An earlier trial on
``cache_small fill`` found Bitwuzla several times slower than abc (see Hot-row
cache results). The btormc cover tasks (8 to 22 s) were not tried on other
engines.

The abc tasks of both cache files map their memories in the script
(``memory_map -formal``, ahead of the model's own optimization), which lets
the optimization prune the memory words. Without it, ``cache_victim fill`` had
no answer within 50 s (42 s with it) and ``cache_small snoop`` none within
60 s (50 s with it), so the mapping stays. Its price is a larger front end.
Reading and elaborating the RTL takes up to 4 s a task, 44 s over the
25 tasks, and preparing the model (``prep``) 21 s more. Building the AIG model
takes 107 s over the 15 abc tasks, up to 22 s for ``cache_victim fill``, and
is specific to each task, because each task keeps its own assertions. About a
fifth of the stage's processor time is therefore front end. Reading the RTL
once per ``.sby`` file instead of once per task would save at most the 44 s,
and SymbiYosys reads its sources per task, so it is not done.
