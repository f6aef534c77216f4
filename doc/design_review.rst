=============
Design review
=============

Architecture review
===================

The plan was reviewed before design work began, by reviewers who worked
concrete cases through it step by step and recomputed its budgets. Each finding
below has its failing case, its severity, the fix now in the design and the test
or run that covers it. The rules that the fixes introduced are given in the
Curassow-SLS interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An offset error far ahead of the splitter stopped issue too early. Offsets[900] below offsets[899] is found while bag 40 is being issued, so bags 40 to 899 never issue and merge waits for bag 40 forever. A bag over 2^24 indices and a failed offset read behave the same.
     - high
     - The offset error travels in band at bag f. Every bag before it is issued, then the job's end entry. A failed offset read whose first entry is k stops at bag k - 1.
     - offset_error_far, offset_read_error, offset_too_long
   * - 2
     - Reducer slots were held across the index latency and the row latency. At 400 cycles with FP16 rows of dimension 64 and C = 16, 64 slots carry at most 1.28 rows a cycle (64% of beat slots), and at dimension 1,024 target 2 is missed by about 56,000 cycles.
     - high
     - Index fetch starts at admission into a shared index buffer, and a chunk takes its slot group only when its first index block is present.
     - target1_c256, target_beat_slots (C = 16), target_long_bag, target2_c16
   * - 3
     - The in-order reorder buffer output stalls when a port's reducers get unequal shares of its rows. With two chunks active on one reducer of a port and one on the other, FP16 delivery falls to 75%.
     - high
     - Gather issues rows round-robin over the port's reducers that have a row ready, then over their slots. Unpack has a small input FIFO.
     - round_robin_ports, target1_c256
   * - 4
     - An aborted backward job left a table image that depended on memory timing, because bounds errors were checked too late for a clear rule.
     - high
     - Backward errors are defined per index. Bounds are checked in batch order before the hazard table, so a bounds abort applies every update before the failing index and none after. After a read error later updates in flight may land, and the specification says so.
     - bwd_bounds_abort (images compared exactly), bwd_read_error (failing position checked, rows the batch does not name unchanged)
   * - 5
     - The hazard table stalled every later index behind one busy row. In the batch A, A, B, C, D the indices B, C and D waited about 800 cycles for A's round trip.
     - medium
     - An index whose entry is busy is parked in a shared store linked per entry, and later indices with free entries keep issuing.
     - bwd_hash_collide, bwd_parked_full, bwd_inflight, hazard unit test (dv/unit/hazard), formal proof of exclusive ownership (formal/hazard_own.sby), hazard model
   * - 6
     - A backward job in mean mode needs the count n before a bag's first update, but n is known only after the bag's last index, so a long bag would hang or use a wrong n.
     - medium
     - In mean mode the index unit runs a counting pass over each bag ahead of the update pass.
     - bwd_mean_count
   * - 7
     - Combining an empty left partial with a right one freed the survivor's blocks. The bag of 16 padding indices followed by four rows at C = 16 lost its result to the next chunk.
     - medium
     - A combine frees the operand that does not hold the result, and an empty partial owns no blocks once processed.
     - sum_padding
   * - 8
     - The merge stack had 20 entries, but a bag of 2^24 indices at C = 16 pushes its last chunk onto 20 entries before collapsing.
     - medium
     - The stack has 21 entries and levels up to 20.
     - merge unit test (dv/unit/merge), deep-stack run
   * - 9
     - NaNs that met no arithmetic stayed non-canonical. A one-row max bag with element 0xFF800001 came out unchanged, and FP16 0x7E01 widened to 0x7FC02000.
     - medium
     - Every NaN is made canonical at the unpack output.
     - fmt_special_values, max_nan_inf_chunks, unpack unit test (dv/unit/reduce)
   * - 10
     - Two one-port banks cannot give the accumulator a read and a write every cycle. Each bubble flips the bank parity and costs a second stall, so 5% of input bubbles become 10% lost.
     - medium
     - The accumulator uses one-read one-write macros.
     - reducer unit test (dv/unit/reduce), full-rate runs, target1_c256
   * - 11
     - A 16 by 16 multiply in one stage leaves about 0.24 ns of the 1.739 ns period for flop overhead and wiring at the slow corner.
     - medium
     - About 1.2 ns of logic per stage, and multiplies take two stages. The latency plan still fits in 40 cycles.
     - make synth (see Implementation, Synthesis)
   * - 12
     - With 64-bit indices and FP32 weights the 128-bit index port limits rows to 1.33 a cycle, 67% of beat slots.
     - medium
     - No change to the design. The bound is stated in the specification, and target 1 is measured with 32-bit indices and no weights, as its workload names neither.
     - target1_index64, target1_index64_c256

The reviewers also worked these through and found them sound: the stack scheme
gives exactly the pairwise level-by-level tree (for 3, 5 to 7, 9 to 15 and 21
chunks), the merge buffer cannot deadlock, the dequantization, weight and mean
arithmetic is as required, and jobs complete in global admission order.

Second review
=============

A second review of the plan found six more cases, each of which held for the
plan as it then stood. The last column gives the rule now in the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 24 16 16

   * - No.
     - Failing case
     - Severity
     - Fix
     - Rule in the specification
     - Covered by
   * - 1
     - A late error put a job's end entry behind the next job's chunks. Job J's bag 2 has an out-of-range index under the abort policy, found 400 cycles after the splitter moved on to job K, so J could complete only after K's bags, or a stale entry could end a new job in J's slot.
     - high
     - Every job has exactly one end entry, placed after its last admitted chunk and before the next job's first. A later error adds no entry.
     - Errors, forward errors
     - oob_abort, stop_after_completion
   * - 2
     - Abort discard freed merge blocks that a running reducer would still write. Bag 5 of an aborted job still had reads outstanding when its blocks went to the next job, whose pooled row was then overwritten without an error.
     - high
     - Merge discards an entry and frees its blocks only once the entry is done. The splitter marks done every admitted chunk that it cancels before it has a slot.
     - Errors, forward errors
     - oob_abort, slverr_row, skip_before_fetch, skip_release_deadlock
   * - 3
     - Completion records overwrote records that software had not read. With a queue of 8 entries and 16 short jobs, job 9's record replaced job 1's.
     - high
     - An entry is freed only when software advances CPL_HEAD. A ring whose queue is full admits no job, and other rings go on.
     - Rings and jobs, normal operation
     - cpl_queue_full
   * - 4
     - Out-of-order returns overflowed the reorder buffer's write-holding buffer. 64 one-beat rows of the same bank parity arriving in consecutive cycles while delivery reads that bank leave 32 beats waiting, and RREADY stays high.
     - high
     - When the holding buffer is full the bank goes to the write and delivery stalls for that cycle.
     - Ports, row read ports
     - rob_same_parity
   * - 5
     - A failed pooled-row, table or state write was reported as success. A forward job with SLVERR on bag 3's write completed OK, and a failed table write released its hazard entry so that the next update read the old row.
     - high
     - SLVERR or DECERR on these writes stops new work, collects the outstanding responses and completes with status 0x07 and the bag or index. Later writes may have landed.
     - Errors, forward errors and backward errors
     - train_write_error, bwd_write_error
   * - 6
     - After a reset in mid-traffic old read data was taken for new reads. A descriptor read reused an ID still outstanding in the memory and decoded index data as a descriptor.
     - medium
     - Every AXI and stream partner is reset with the block and drops its outstanding transfers.
     - Clock and reset
     - reset_mid_traffic, reset_cpl_write, reset_desc_fetch

The tests named above are top-level tests of ``dv/tests/cases`` unless a unit
testbench is named.

Training variant review
=======================

The training variant's plan (write port, update unit with gradient buffer,
ordered sum, rate chain and hazard table, backward reads on port 0) was reviewed
after the first pieces were written, with the requirements, the specification
and the module contracts only.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An error stop had no release rule for an entry that writes nothing. Under SGD, bag 0 = [A, A] with a failing gradient read leaves A's entry claimed with no write to wait for, and the parked A is never dropped, so the job hangs. A row read already issued when a state read fails could also write after the record.
     - high
     - No write starts after a stop, so a row read that returns late is dropped. After a stop an entry is released when every read and write it issued has been answered, and its parked positions are dropped then. Positions wait for their bag's gradient before they enter the table, so no entry ever waits on a gradient.
     - bwd_read_error, bwd_write_error, update unit test (dv/unit/update), hazard model
   * - 2
     - The rate chain has a fixed latency and no stall, but its results need a state write and a row read, and the write port can stall for hundreds of cycles, so results were lost.
     - high
     - The chain starts an operation only with a credit in both the state write queue and the row read queue, so every result has a place.
     - bwd_same_row, bwd_random (Adagrad under write backpressure), update unit test (dv/unit/update)
   * - 3
     - Gradient loads issued at claim leave in claim order. At D = 1,024 (four gradient slots) a bag whose position is parked behind a later bag's position waits for a slot that only the blocked bags can free.
     - medium
     - Gradient loads are issued in batch order, and a position enters the table only once its bag's gradient is loaded.
     - bwd_parked_full, bwd_random, update unit test (dv/unit/update)
   * - 4
     - A job counted only write responses before completing, so a gradient read could return during the next job, and a slot held by an aborted bag leaked.
     - medium
     - A backward job completes when every read and write it issued has been answered and every gradient slot is free. The specification says so.
     - bwd_sw_abort, bwd_read_error, bwd_reset_mid
   * - 5
     - Overlapping table rows (row stride below the row size) race under the hazard table, which orders by index, not by address.
     - medium
     - The specification states that shared bytes of rows, state words and gradient rows get unspecified values.
     - none: a documented limit
   * - 6
     - Bags emitted after a read or write error could not be defined, because updates parked behind a busy row before the failing position are dropped.
     - low
     - The specification leaves the field unspecified after a read or write error and defines it for every other stop.
     - bwd_read_error, bwd_write_error (field not checked), bwd_bounds_abort (checked)
   * - 7
     - One row context per read would misalign a row that crosses 4 KB, which is two reads.
     - low
     - One context per table row, however many reads it takes.
     - update_data unit test (rows across 4 KB), bwd_random
   * - 8
     - The entry hash (XOR of the index bytes) maps the stride 257 to one entry, so 256 distinct rows run one at a time.
     - low
     - The entry is now the index modulo x^8 + x^4 + x^3 + x^2 + 1 over GF(2), which gives 256 rows at a stride of 2^n, or 2^n + 1 from 257 up, 256 distinct entries. Collisions cost throughput only, and Implementation, Hazard-table entries gives the strides that still share entries.
     - bwd_hash_collide (ordering under collisions)

Slot group review
=================

A later change frees a reducer slot group when the gather has taken its chunk's
last index instead of at drain, lets two chunks hold one group, and applies only
where one port feeds each reducer. Its review found no fault in the logic and
these gaps in the checks around it.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The bounded grant proof stopped at depth 13, before a second chunk takes a group that still holds an undrained one (first reachable at step 13) or a drain meets two chunks on one base (step 14).
     - medium
     - Covers for both and a deeper grant task.
     - formal/split_credit.sby
   * - 2
     - The bound credit checker freed a group at the gather's report in every build, so forcing early release on the build with four ports and two reducers corrupted a pooled row with no assertion firing.
     - low
     - The checker follows the build's release rule, and the reducer asserts that every line of a loaded slot carries that slot's window index.
     - build_range (two_reducers), formal/split_credit.sby
   * - 3
     - The ordering model and its document still described one chunk per group, returned at drain, and a waiting-chunk cap of 32.
     - low
     - The document states the shipped rule and cap and what the model leaves out.
     - make model
   * - 4
     - The specification described early release without its condition.
     - low
     - The Performance section and the ordering rules state it.
     - build_range

Hazard hash and update queue review
===================================

A later change to the update unit hashes a row to its hazard entry by the
remainder of its index modulo x^8 + x^4 + x^3 + x^2 + 1 over GF(2) instead of
the XOR of its bytes. It also keeps the Adagrad sum requests and state words in
RAM queues, raises both the claimed updates held ahead of the row reads and the
row contexts from 64 to 128, and registers the row stride with the claim. Its
review found no fault in the logic and the gaps in the checks listed below.

These cases were worked through and found sound. The entry is computed into the
table stage register, and the busy, park and release rules use only the entry,
so ownership does not depend on the hash. The polynomials in the RTL match
those of the proof (x + 1 at two entries) and of the hazard testbench, which
passes at 256 entries against the rule, and the rows of bwd_hash_collide, the
rate test's distinct rows and the strides in Implementation agree with the
remainder. A RAM queue fetches only words that were counted a cycle earlier and
refuses a push when full, so a read never meets a write to the same word. Its
head shows a word three cycles after the push instead of one, but while a word
is hidden its update keeps its entry busy and its wait bit or credit set, and
the job cannot complete. After a stop, the state read and sum request of a
pending update enter their queues in the cycle the update does, with no more
words ahead of them, so a flushed update leaves neither behind. The state word
queue has no ready, but its words and the state reads in flight never exceed
the 128 pending updates. At a depth of 128 the credits are 8 bits wide, the
write tags carry the hazard entry and the row read IDs come from the reorder
buffer, so no context number reaches an ID. The row path's 6-bit count of open
write commands is bounded by its command FIFO and pipeline, not by the context
queue. A backward job runs alone (``a_backward_alone``), its job table entry
holds until its record, and it completes only after the issue pipeline has
emptied. The stride therefore cannot change between a claim and the next cycle,
even when backward jobs follow each other. At 400-cycle memory, 128 contexts
allow 320,000 distinct-row SGD updates per 10^6 cycles, as the hazard table
does. Adagrad is held at about 160,000 by the write port's 128 commands, which
leaves the FP32 case at D = 64 of bwd_rate_adagrad about 2% above its 80% line
of 157,500.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The rate test's Adagrad bound holds a hazard entry for two memory round trips, but an Adagrad update holds its entry from the claim through the state read, the rate chain, the row read and both write responses, at least 1,200 cycles at 400-cycle memory. The entry limit is then at most 213,300 updates per 10^6 cycles, not 320,000, and the write port's 128 commands (160,000) are missing from the bound. For BF16 at D = 64 the test reports a bound of 317,500 by reads in flight, 49% above the entry limit, so its 80% line cannot be met and the case can only stand as a known issue.
     - low
     - The bound was corrected in the release review (finding 2).
     - bwd_rate_adagrad
   * - 2
     - No cover point or check records a claim held at 128 issue credits, a full row-context queue or a full RAM queue. The Adagrad rate runs, which filled the 64-deep credits, now hold about 66 pending updates (160,000 per 10^6 cycles over a 410-cycle wait). A full queue that meets a claim, a read response and a stop in one cycle is therefore not shown to occur in any run, although the walk-through above found the credits sound.
     - low
     - A test fills the queues, as given in the release review (finding 3).
     - bwd_queue_fill

Hot-row cache review
====================

The plan of the hot-row cache was reviewed before its RTL was written, by a
reviewer who had no part in it and read the requirements and the whole
architecture, looking for faults of every kind in the cache and where it meets
the rest of the block. The rules that the fixes introduced are given under
Hot-row cache in the Curassow-SLS interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A hit that waited for its data read returned a word that a later fill had rewritten. With three ways of each set pinned and a 64-line row A valid in the fourth way, A hits but its data reads wait behind other hit beats. Row B on the same sets misses, takes the fourth way, and its fill lands first, so A's hit returns B's data with OKAY. An invalidation, a snoop or an error beat followed by reuse of the invalid way does the same.
     - high
     - The line state keeps the line of every hit that waits to read it, until its beat is read. A way with waiting hits is never replaced, and an invalidated way is not reused until its last hit has read it. Hit decisions and victim choices on one set see each other in the lookup pipeline.
     - cache_unit_queued_hit_pinned (dv/unit/cache), cache_pin_window, cache_hit_queue, cache model
   * - 2
     - A snoop at the AW transfer missed fills allocated after it. The Adagrad state words of 16 rows share one line S. In the batch of rows 0, 1, 0, row 0's write snoops S and leaves, row 1's state read allocates S and its fill returns the old state of row 0 before the write lands, and row 0's next update hits S and loses the first update. FP32 rows of dimension 1 at a 4-byte stride fail in the same way.
     - high
     - Every burst is snooped when its write response arrives, and the block acts on the response in the hazard table and for job completion only after every cache has finished. Snoops also drop allocations still in the lookup pipeline.
     - cache_train_shared_state, cache_train_fwd_bwd_fwd, cache_train_snoop_backward, cache_train_snoop_forward, cache_unit_snoop (dv/unit/cache), cache model
   * - 3
     - A fill was keyed on the line's state and not on its read. Read A allocates line X as pending, read B of X misses without allocating, B's beat returns first with SLVERR and invalidates X, and read C of line Z takes the way. A's OKAY beat then makes the way valid under tag Z, and a later job reads X's data for Z.
     - high
     - A pending line records the ID of the read that allocated it. Only that read's beat writes the data memory or changes the line, and a beat of any other read is only passed on.
     - cache_unit_duplicate_slverr (dv/unit/cache), cache model
   * - 4
     - The tag store was planned for two reads a cycle but also takes the allocation write. Built from one-port macros, lookups fall to about half a line a cycle at a low hit rate, and target 1 drops to about 50%. Without forwarding, two reads of a hot line a few cycles apart allocate it into two ways.
     - high
     - The tag store serves two reads and one write a cycle from two one-read one-write copies, each written on allocation. Allocations in flight are forwarded to later lookups and snoops of the same set.
     - target1_cache, cache_fast_memory, cache_unit_back_to_back (dv/unit/cache)
   * - 5
     - The counter identity could not hold as planned. A three-line row with one valid line goes whole to memory, so lookups less line hits undercount the saved reads. Per-port counters cannot be split by job while jobs overlap, and reads made while the cache is disabled were left out.
     - medium
     - HITS counts beats returned from the data memory. Over a run, the memory's beats at a port equal the beats of all row reads less HITS, and per job only where jobs run one at a time.
     - cache_counter_identity, cache_fast_memory, cache_flash_clear, cache_commands_pin
   * - 6
     - A hot workload took more cycles with the cache than without (``cache_hot_zipf``, 15,236 against 15,116). A miss went to memory only after its last line was looked up, so each miss waited for the lookup of its whole burst before its memory latency began.
     - medium
     - A miss goes to memory at its first line that is not valid, and the lookup of its later lines goes on behind the AR. A beat of a read whose lookup has not finished is held at the port with RREADY low, so that each beat finds the way its line was given. A snoop or an invalidate that meets a line still to be looked up marks it drop, because the memory may have read it before the write. The hot workload still takes 0.9% more cycles on average over ten seeds and stays a known issue.
     - cache_unit_r_hold, cache_unit_cex_snoop_before_lookup, cache_unit_cex_memory_before_lookup (dv/unit/cache), cache model, cache_hot_zipf, cache_fast_memory, cache_train_snoop_backward, cache_train_snoop_forward

The reviewer also worked these through and found them sound: the shared input
of the reorder buffer (its space is reserved when the AR is issued, so holding
RREADY low cannot deadlock), one data memory access a beat, the lookup rate
against the AR and beat rates, the snoop rate against the write port,
allocation that cannot deadlock with at most three pinned ways a set, the
ordering of invalidate before start, the build without a cache, the macro
counts at 4,096 lines and the slack of target 3.

The cache model is the Murphi model of the cache's line states described in
*Ordering models* and run by ``make model``. Every counterexample that it has
found is repeated by a scenario of the cache unit testbench whose name begins
with ``cache_unit_cex_``. The other tests named above are top-level tests of
``dv/tests/cases`` unless a unit testbench is named.

FP8 row format review
=====================

The plan of the FP8 row formats was reviewed before its RTL was written, together
with the plan of the backward index sort and dedupe, by a reviewer who had no part
in it and read the requirements and the whole architecture. The reviewer found no
fault in the FP8 part of the plan. Each item below was worked through and found
sound, and each has the test that now checks it.

.. list-table::
   :header-rows: 1
   :widths: 4 46 50

   * - No.
     - Item found sound
     - Covered by
   * - 1
     - The code table of both formats: the biases of 7 and 15, the largest finite values of 448 and 57,344, the subnormals down to 2^-9 and 2^-16, E5M2's infinities, and NaN as S.1111.111 alone in E4M3, whose S.1111.000 to S.1111.110 are finite.
     - the unpack unit testbench (every code of both formats, dv/unit/reduce), fp8_code_classes, fp8_max_specials, the reference model's own check of all 256 codes
   * - 2
     - Widening is exact for every code, and every NaN leaves unpack as the canonical binary32 NaN, so the weight, max, mean and output conversion apply unchanged.
     - the unpack unit testbench (summed and weighted), fp8_e4m3_modes, fp8_e5m2_modes, fp8_code_classes (weights that make subnormal and infinite products), fp8_max_specials
   * - 3
     - Codes 5 and 6 take the formats and 7 stays a descriptor error, for forward and backward jobs, and backward jobs ignore the format otherwise.
     - fp8_format_seven, fp8_ring_mixed, fp8_train
   * - 4
     - FP8 rows take the INT8 byte path of unpack at 64 elements a beat with no scale and bias beat, so an FP8 row is read and unpacked at the INT8 row's rate, and the reducers bound a job of D = 64 at 2 rows a cycle on the default build.
     - target1_e4m3, fp8_dims (D = 1, 1,023 and 1,024 across 4 KB pages), fp8_chunks, the row-beat count of every FP8 test
   * - 5
     - The hot-row cache, gather, splitter and reorder buffer need no change, because they see an FP8 row only through its size of D bytes.
     - fp8_cache_hits, fp8_compare_builds, fp8_train_compare_builds

Release 1.0 review
==================

The release tree was reviewed against the requirements, the architecture and
the release section of the README. Its findings are below. Each fix keeps the
results of every build unchanged.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A build of three reducers and four ports never used port 3, a quarter of its read bandwidth, because each reducer took only port r mod P.
     - medium
     - Where there are fewer reducers than ports, reducer r is fed by every port p with p mod R = r, and the splitter sends each chunk through the one with fewer row beats granted and not yet drained. A reducer fed by two ports takes rows from them whole, and frees a slot group only at drain.
     - three_reducer_ports (reads on every port, beat slots), build_range (three_reducers and two_reducers, identical results), round_robin_ports
   * - 2
     - The Adagrad bound of bwd_rate_adagrad held a hazard entry for two memory round trips where an Adagrad update holds it for at least three, and left out the write port's 128 commands.
     - low
     - The bound holds an entry for three round trips under Adagrad and counts 128 write commands over the update's two writes, which sets the bound at D = 64 to 160,000 updates per 10^6 cycles. The 80% line is kept.
     - bwd_rate_adagrad (a known issue while the weighted-sum cases and BF16 at D = 1,024 miss)
   * - 3
     - No run filled the update unit's 128-deep queues (issue credits, row contexts, the Adagrad RAM queues), so a full queue meeting a claim, a read response and a stop was not shown.
     - low
     - A monitor bound into the update unit counts every queue from its ports and reports its watermark and the cycles in which it is full at a claim, a read response and a stop. Six jobs with slow reads, slow state reads, a slow sum, slow AR and slow AW fill the queues and stop on a read error halfway. The issue credits, row items, row contexts and pending updates meet all three events while full. The state words and state writes meet a claim and a read response but no stop, and the state reads and sum requests peak at 127 and 126.
     - bwd_queue_fill (a known issue for the four queues that miss)
   * - 4
     - The reduced inference build has 105,569 flops and 519,375 cells for one port, two reducers and eight lanes, so arrays over 4,096 bits were suspected of sitting in flops outside the RAM wrappers.
     - medium
     - Every build's arrays were listed after elaboration. Only the batch positions of the 256 hazard entries in the training builds (two arrays of 8,192 bits) were over 4,096 bits and RAM-shaped, and they are now in RAM, one copy per error source. The reduced inference build has no array over 4,096 bits outside the wrappers, so its flops are pipelines and arrays below the limit. The four-word drain and merge output buffers pass 4,096 bits at 32 lanes and stay in flops, with the reason at each, and the descriptor table of the register unit reaches 8,192 bits at eight jobs.
     - update unit test (dv/unit/update), bwd_read_error, bwd_write_error, bwd_compare_builds, make lint, make elab

Test gaps of the cache closure
==============================

Deliberate test bugs on copies of the RTL, runs of the top-level tests at seeds other than
their own and a reading of the test plan against the specification found these gaps in the
tests. None of them was a fault of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - ``random_init`` failed at most seeds other than its own, with every port's valid high at the first clock edge of reset. A random two-state start can leave the reset synchronizer's output low, so the flops that it clears saw no falling edge before that clock edge, where silicon clears them at once.
     - medium
     - The testbench starts the synchronizer's flops high and releases them just before it asserts rst_ni, and the test runs from three starts in CI.
     - random_init, random_init_second, random_init_third, cache_overlap_random_init
   * - 2
     - A bounds check that ignores the upper word of a 64-bit index passed every test, in the gather (p11) and in the update unit (p14), because no index lay at or above 2^32 with an in-range low word.
     - medium
     - Tests of such indices under both policies, forward and backward.
     - oob_high_word, bwd_high_word
   * - 3
     - A replacement tree that points toward the half just used passed every cache test (p13), because none checked which way a miss replaces.
     - low
     - A test fills two sets, hits one line and checks which lines the next miss leaves.
     - cache_plru_order
   * - 4
     - No top-level run reset the block with the cache enabled or under cache traffic, every cache test invalidated at its start, and every cache table lay below 4 GB, so a reset that left a line valid or a lost upper half of a pin window base would have passed.
     - medium
     - A random test of commands, window writes above 4 GB, row errors and backpressure on every port, then a reset in mid-traffic with every cache register and counter checked after it.
     - cache_overlap_reset, cache_overlap_random_init
   * - 5
     - ``same_row_release`` never reached an update looked up in its entry's release cycle, because its gradient delay sweep also delayed the write response that releases the entry.
     - low
     - The test sweeps the number of rows looked up before the update, one cycle a step, and a testbench monitor counts the case at the ports.
     - same_row_release
   * - 6
     - ``cache_train_snoop_forward`` reached a write during a row read's lookup once on the training build at its seed.
     - low
     - A hot-row round keeps one row in every port's cache and writes its line during the lookups of reads that hit it, and the test requires ten such reads.
     - cache_train_snoop_forward
