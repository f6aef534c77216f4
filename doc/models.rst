===============
Ordering models
===============

Three Murphi models check the engine's ordering and coherence protocols. The
first follows the messages between split, idx, the gathers, the reducers and
merge, from the offset stream to the release of each bag. The second follows
the update unit's row-hazard table cycle by cycle. The third follows the line
states of one set of the hot-row cache through lookups, fills, snoops and
commands. Each model is explicit-state and exhaustive at the sizes given below,
so every interleaving of those sizes is checked.

Running the models
==================

You run the models with ``make model``, which calls ``model/run.sh``. The
script installs the Debian package ``rumur`` if it is missing, generates a
verifier for every ``model/*.m`` in ``build/model/``, compiles it with
``cc -O2 -mcx16`` and runs it with a limit of five minutes. It prints one pass
or fail line per model and exits non-zero if a model reports an error, does not
build or runs past the limit. The verifier's output, with the trace of any
error, is in ``build/model/NAME.log``. The target is not part of CI.

The script generates every verifier with strict deadlock detection, in which a
state with no enabled rule is an error. The split and merge model has an idle
rule that is enabled only once all work has finished and every resource has
been returned, so a state in which work is left but nothing can move is
reported as a deadlock. The hazard model's clock rule and the cache model's
command rules are always enabled, so their deadlock checks are liveness
properties instead. A cover that is never reached is an error too.

.. list-table:: Results
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``split_merge.m``
     - 1,159,794
     - 3,407,672
     - 49 to 61 s
     - pass
   * - ``hazard.m``
     - 471,527
     - 2,979,860
     - 160 to 163 s
     - pass
   * - ``cache.m``
     - 1,477,371
     - 9,166,300
     - 143 to 393 s
     - pass

The times are the range of two runs, three for the cache model, on an
eight-core machine that was shared with other work. The cache model's runs were
made with a load average of 35 to 38, and the slowest is over the script's five
minute limit, so ``make model`` can fail on the cache model on a machine that
busy. The hazard
and cache models spend most of their time proving their liveness properties. A
state of the cache model takes 105 bits after symmetry reduction over ways,
addresses and read IDs.

Split and merge
===============

``model/split_merge.m`` models the offset stream, split (admission, credits,
slot grants, stops and skips), idx (fetch requests, the index block pool and
ready reports), the gather and reducer of each chunk (index block consumption,
error detection, drain) and merge (window processing, the partial stack,
release and discard). A message is delivered as an assertion on the receiver's
state, so a message that the receiver does not expect is an error.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Model
     - Default build
   * - jobs
     - 2, in global order
     - up to 8 in flight
   * - chunk window
     - 4 entries
     - 256
   * - reducers
     - 2 with 2 slots each, a chunk takes a group of 2 slots, up to 2 chunks
       hold one group
     - 8 with 8 slots each, up to 2 chunks hold one group
   * - merge buffer
     - 3 blocks, one block per partial
     - 32,768 values
   * - index pool
     - 3 blocks, cap of 2 chunks without a slot, 2 blocks per chunk, a granted chunk holds up to 2
     - 256 blocks, cap of 128, a granted chunk holds up to 4
   * - first job
     - up to 2 bags of 0, 1, 2 or 5 chunks
     -
   * - second job
     - up to 1 bag of 0 to 2 chunks
     -
   * - chunks in all
     - 6
     -
   * - row errors
     - up to 2, an index read error in a bag's first chunk (seen by idx) or an out-of-range index in its last chunk (seen by the gather)
     -
   * - offset error
     - optional, at the end of either job
     -

A merge buffer of 3 blocks is the floor for bags of 5 chunks (the stack holds
at most 2 partials between chunks, plus one for the next chunk). Because a slot
group fills a reducer, at most 2 chunks take indices at once while up to 3 are
admitted, so chunks wait for slots, and the pool and cap limit chunks that
wait.

A slot group is returned to split as soon as the gather has consumed the last
index block of the only chunk that holds it. A second chunk can then be granted
the same group while the first has not drained, and the reducer drains the two
in grant order. No third chunk joins a group before its first chunk has
drained.

The model checks the following:

* Every window entry is processed once, in window order, and the chunks of a
  bag are processed in chunk order.
* Bags are released in order, and a job emits exactly the bags before its first
  faulting bag, with the status and error bag of the first error.
* Every job has exactly one end entry, after its last chunk and before the next
  job's first entry.
* Window credits, merge block credits, written merge blocks, index pool blocks
  and slot groups are conserved and never exceed their capacity.
* A slot group holds at most 2 chunks, and the second joins only after the
  gather has consumed every index block of the first.
* A chunk without a slot holds only its first index block, and at most 2 such
  chunks hold one.
* Merge frees a chunk's credit only once the chunk is done and no reducer holds
  it, and a drain always finds a free block.
* Nothing deadlocks, and at the end every credit and block has been returned.

The model leaves out the following. Rows, values and the arithmetic are not
modeled, and a partial is counted in blocks, so which operand's blocks a
combine frees, empty partials and partials of several blocks are left to the
merge unit's tests and proofs. Reducers are interchangeable in the model and
the ports are left out, because the load-based choice of reducer and port
affects performance only. The exception is early release. The model releases
slot groups early in every case, as the builds in which one port feeds each
reducer do. Where several ports feed one reducer, the RTL holds a group until
its chunk drains, because rows of two chunks of one group could arrive from two
ports in either order. That case is checked in simulation by the reducer
assertion ``a_slot_one_chunk`` instead. Bags of 3
and 4 chunks, more than 2 bags in the second job, software abort, descriptor
errors, ring errors and job slot reuse are not modeled. The offset stream is
always ahead of split, which loses nothing because split's own admission may be
delayed by any amount.

Decisions for split, idx and merge
----------------------------------

Writing the model needed these rules. The RTL must follow them.

* Admission writes the chunk's record into merge's window entry in the same
  step that queues its fetch request, so merge always knows a chunk before the
  chunk can drain.
* The idx unit reports chunks ready in window order. A grant reaches idx and
  the reducer in the same cycle, and from then on the chunk no longer counts
  against the cap and may refill.
* A chunk of a stopped job whose bag is after the stop's bag is skipped only
  once idx has reported it ready. Ready chunks without a slot are skipped when
  the stop arrives, and the others when their ready report arrives.
* A skip frees the chunk's first index block at once through a free port of
  the pool. It never waits in the fetch request queue. The skip also marks the
  merge entry done.
* Split takes a stop in the cycle the gather or idx raises it. There is no
  queue on the stop path.
* A chunk that meets a row error keeps consuming its index blocks (without
  reads for the rest of its rows) and drains with its error flag, so its blocks
  and slot group are returned like those of any other chunk.
* An index read error on a chunk's first block is raised when idx reports the
  chunk ready, before it has a slot. The chunk still runs, because its bag is
  not after the stop's bag.
* The end entry of a stopped job carries the earlier of the stop's bag and the
  offset error's bag. Merge reports the first error it meets in window order.
* Merge takes a physical block for a partial when the drain arrives, within the
  credit that split took at admission.

Hazard table
============

``model/hazard.m`` models the update pipeline one clock cycle per rule. The
index stream presents index positions in batch order, each with a flag that
ends its bag. A position passes the bounds check, and the first update of a bag
takes a free gradient slot and starts the bag's gradient row read. Updates then
wait in a queue, in batch order, until the gradient row of their bag has
arrived, and only then move to the table stage. The table stage claims the
index's entry and issues the row and state reads, or parks the index at the
tail of the entry's list in the shared parked store. The memory's read data,
write responses and gradient rows arrive after any delay, chosen per cycle.
Read data and write responses arrive in any order, and gradient rows arrive
in load order. When both write responses of an entry have arrived, the entry
is released to its oldest parked index, which issues its reads in that cycle,
or freed. The table stage holds its index while the parked store is full. A
gradient slot is freed once its bag has ended and no update of the bag waits,
is parked or holds an entry.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Model
     - Default build
   * - batch
     - 4 index positions in any number of bags, each row 0, 1, 2 or out of range
     - up to 2^24
   * - table
     - 2 entries, entry = row mod 2, so rows 0 and 2 share entry 0
     - 256 entries, hashed
   * - parked store
     - 2 places
     - 64 entries
   * - gradient slots
     - 2
     - 64
   * - update queue
     - 2 updates
     - 512
   * - access errors
     - at most 1, on a read, a write response or a gradient row
     -

At these sizes a bag can wait for a free gradient slot while the table holds
entries of earlier bags, and a gradient read error can arrive while entries are
held and indices are parked. A batch of 5 positions had explored more than 3.7
million states after 17 minutes without finishing, so it is left out.

The model keeps each row and each Adagrad state word as an update counter.
Reads take their value when they issue, and writes become visible when their
response arrives, which is the widest window a memory can give. The model
checks the following:

* An entry is claimed only while no other index owns it.
* A write lands only if its row or state word has not changed since it was
  read, so no update is lost.
* Updates to one row land in batch order.
* A parked index always waits behind a busy entry, and a free entry has no
  parked index.
* An update enters the table only after its bag's gradient row has arrived,
  and its gradient slot stays allocated while the update waits, is parked or
  holds an entry.
* A busy entry always waits for a read, a write response or the drop of a
  claim, before and after a stop.
* Without an access error every index before the first out-of-range index is
  applied and none after it.
* From every state the job can complete with every entry released, every
  parked index gone and every gradient slot free (a liveness property).
  Because a stop is never undone, this also means that after any stop every
  entry is released and the job completes.

The model leaves out the arithmetic, the counting pass of mean mode, the zero
bounds policy, padding, bags without updates, index read errors (which stop
the stream like an out-of-range index), software abort, the write port's own
backpressure and the hash. The release register and the wake path of the
table are left out as well, because they only delay a release. After a halt
the table as built wakes the parked indices of an entry one at a time and
drops each one as a claim, while the model drops them at once. The images
after an access error are not checked, because the specification leaves them
open.

Decisions for update
--------------------

* The table stage reads the registered table and holds its index for one cycle
  when the index's entry is released in that cycle.
* An entry is released only when both its row and its state write responses
  have arrived. The oldest parked index claims the entry in the same cycle.
* The stall for a full parked store holds the table stage whether or not its
  index would park.
* The gradient row of a bag is read with the bag's first update, into a free
  slot. When no slot is free the stream waits. An update enters the table only
  once its bag's gradient row has arrived, and the updates of later bags wait
  behind it.
* After an out-of-range index in abort mode the stream stops, and every update
  that has passed the bounds check still runs, whether it waits for its
  gradient row, is in the table or is parked.
* After a read, write or gradient read error the stream stops, the waiting
  updates are dropped and nothing new issues. A claim made after the halt
  issues no reads and is dropped. A row read issued before the stop still
  returns, and an entry is released when every read and write it issued has
  been answered, whether or not it wrote. Its parked indices are dropped at
  that release.
* A gradient read error halts the unit one cycle after the row arrives, as the
  error is registered first. In that cycle an update of the failing bag can
  still reach the table stage, where it claims or parks after the halt and is
  dropped.
* The specification says that a row read issued before the stop is still
  written back. The write merge as built drops a row command that reaches it
  after the halt, so the model lets a read that returns after a halt end with
  or without its writes. Both end in the release above.
* The job completes when every read and write it issued has been answered,
  the table and the parked store are empty and every gradient slot is free.

Cache line states
=================

``model/cache.m`` models one set of a port's hot-row cache with its lookup
pipeline, the memory behind it, the write port's snoops and the register
block's commands. The reorder buffer's reads are accepted in any order of
addresses and looked up in the order they were accepted. A lookup decides
against the set's line state with the decisions of the earlier lookups that are
still in the pipeline forwarded, and a later rule commits it. A hit adds one to
the queued-hit count of its way, and its data RAM read takes one off and
returns the word to the reorder buffer. A miss allocates the line in a victim
way as pending, with the read as its owner, when the line is absent, the read
may allocate and a way qualifies. Memory reads the line at any time after the
lookup has decided, or from the read's acceptance on when its AR may have left
at an earlier line of the burst, and the beat arrives after the commit with
OKAY or SLVERR.
Only the owner's beat changes its pending line, as the table under Hot-row
cache, Allocation and fills, in the interface specification gives. Each
allocation may lie inside a pin window or not, which covers window changes at
any time, and is pinned unless the other way is pinned.

A write of the block is issued, lands in memory, is snooped and then passes its
response on. A write of another master lands and completes without a snoop.
The invalidate and unpin commands can come at any time. Every line carries a
version number of its data, which the memory raises with each write that lands.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Model
     - Default build
   * - sets
     - 1
     - 256
   * - ways
     - 2, at most 1 pinned
     - 4, at most 3 pinned
   * - line addresses
     - 3, all in the set
     - 2^58
   * - reads in flight
     - 2 IDs, each reused once its read is done
     - the reorder buffer's IDs
   * - queued hits a way
     - up to 2
     - up to the hit queue
   * - writes
     - 2 in all, one at a time, each of the block or of another master
     -
   * - line data
     - a version, 0 to 2
     - 64 bytes

A burst of at most 64 lines covers consecutive sets, and every build has at
least 64 sets, so a burst meets each set at most once. The model's read is
therefore one line, and a flag stands for the burst's lines in other sets. A
read with the flag set is a miss even when its line is valid, as a burst with a
line that is not valid elsewhere. That line may come first in the burst, so
memory may read the line of a flagged read before its lookup. A snoop or an
invalidate that meets such a line after the memory read and before the lookup
marks it drop. The RTL marks every line still to be looked up, which can only
cost hits, so the model checks the narrower rule. The model uses three line
addresses rather than two, because with two addresses and two ways no address
is absent while both ways hold a line, so a valid or pending way would never be
offered for replacement. Ways, addresses and read IDs are symmetric, so the verifier
reduces the states by their permutations.

The model checks the following:

* A hit returns the data of its own line, never a word that a later fill has
  written, and no older than the newest write that had completed when the read
  was accepted. A write of the block completes when its response passes on. A
  write of another master counts as complete once an invalidate follows it.
* A valid line holds the data of its own line, no older than a completed write.
* A victim is never pending or pinned and has no queued hits, where hits still
  in the pipeline count as queued.
* Each line is held by one way at most, and at most one of the two ways is
  pinned, always a valid or pending one.
* Only the owner's beat changes a pending line. Every pending line waits for
  its owner's beat, and the owner's beat always finds its line.
* Queued-hit counts equal the hits that wait to read their ways.
* From every state every read and write can complete (a liveness property).

A message that a state does not expect is an error: a commit of a hit on a line
that was replaced, a beat that does not find its owner's line, and any read of
a field that is idle and therefore undefined. Nine covers must be reached,
among them a hit that waits on a line that a snoop removed, an allocation
marked drop in the pipeline after its memory read, a line snooped before its
lookup after the memory read it, and a set whose pinned and pending ways leave
no victim.

The model leaves out the following. The pseudo-LRU order is left out, and any
candidate way may be the victim, which includes every order the tree can give.
Likewise any invalid way without queued hits stands for the lowest-numbered
one. The data RAM's port, the sharing of the path into the reorder buffer and
the hit queue's depth only delay a hit's data read, which the model allows at
any time. Counters, the clear command, reset, the enable bit and reads that are
not looked up are left out. Clearing the enable invalidates, which the
invalidate command covers, and a read that is not looked up never touches the
line state. Overlapping writes and writes of several lines in one set are left
out, because a burst meets each set at most once and each snoop is one line a
cycle. Larger sizes are left out to keep the run within the five minute limit.
Before memory could read a line ahead of its lookup, the model also passed with
three ways, at 2,872,926 states in 345 s on three threads, and with three reads
it had explored 5.25 million states after 420 s on three threads without
finishing. Neither size has been run with the present model.

Decisions for the cache
-----------------------

Writing the model needed these rules. The RTL must follow them.

* A lookup sees the state that the earlier lookups still in the pipeline will
  commit: their allocations with tag, owner, pin and drop, and their hits as
  queued hits. The pinned count that limits pinning is taken from the same
  forwarded state.
* A hit holds its way from its lookup until its data read. An invalid way
  keeps its tag and data while a hit holds it, and is not a candidate.
* A snoop and the invalidate command mark drop on the allocations still in the
  pipeline, as on pending lines.
* Memory may read a line before that line's lookup only when the burst's AR
  has left at an earlier line that is not valid. A snoop or an invalidate
  between that AR and the line's lookup must then mark the line drop, because
  the memory may have read it before the write.
* A beat never reaches the cache before its line's allocation is committed.
  The RTL meets this by holding RREADY low for a beat of a read whose lookup
  has not finished.
* After an invalidate the data of a write of another master that had landed
  before it may be relied on, because every fill in flight is dropped.

Faults the model catches
------------------------

Each fault below was put into a copy of the model by ``model/planted.py``,
which applies each fault to ``build/model/planted/`` and reports the first
error. These runs are deliberate checks of the model and are not part of
``make model``. With ``--data``, the script also takes out the checks of
victims, owners and line structure, so that each fault shows up as the wrong
data it leads to. Each fault is also a scenario of the cache unit testbench,
named ``cache_unit_cex_`` followed by the name in the first column.

.. list-table::
   :header-rows: 1
   :widths: 22 30 24 24

   * - Name
     - Fault
     - First error
     - With ``--data``
   * - ``fill_owner``
     - a beat fills any pending line of its address
     - a beat of another read changes a pending line
     - a stale valid line
   * - ``snoop_at_response``
     - the snoop runs when the write is issued
     - a stale valid line
     - the same
   * - ``queued_hit_invalidated``
     - an invalid way is reused while hits are queued on it
     - victim has queued hits
     - a hit returns another line's word
   * - ``queued_hit_victim``
     - victims ignore the queued-hit count
     - victim has queued hits
     - a hit returns another line's word
   * - ``forwarding``
     - lookups see only committed line state
     - two lookups take one victim
     - a hit returns another line's word
   * - ``snoop_in_pipeline``
     - snoops and invalidates skip allocations in the pipeline
     - a stale valid line
     - the same
   * - ``memory_before_lookup``
     - memory reads a line before its lookup in a burst whose AR has not left
     - a stale valid line
     - the same
   * - ``snoop_before_lookup``
     - snoops and invalidates skip lines that memory read before their lookup
     - a stale valid line
     - the same
   * - ``drop``
     - the owner's beat fills a line marked drop
     - a stale valid line
     - the same
   * - ``pending_victim``
     - a pending way can be a victim
     - victim is pending
     - no wrong data
   * - ``pinned_victim``
     - a pinned way can be a victim
     - victim is pinned
     - no wrong data
   * - ``pin_limit``
     - every way of a set can be pinned
     - more than one way pinned
     - no wrong data

Every trace is 16 rules long or shorter, and the exact length can change from
run to run because the verifier runs on several threads. The last three faults
cost hit rate only. In the model the owner's beat of a
replaced pending line finds no line and is only forwarded, and a set with both
ways pinned still serves every read from memory.

Counterexamples
===============

Each counterexample below was found by a model before the rule in the last
column was in place. The rule is stated in the interface specification,
section Ordering inside the block, and the top-level test named in the first
column repeats the case.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Case
     - What went wrong
     - Rule now in the specification
   * - ``drain_before_admission``
     - A bag of 3 chunks. Chunk 0's admission record waits in a queue to merge
       while idx fetches its first block, split grants a slot and the reducer
       drains the partial. Merge receives a drain for a window entry that it
       has no record of.
     - Admission writes merge's window entry in the step that queues the
       fetch request.
   * - ``skip_before_fetch``
     - Bag 0 has 2 chunks and chunk 0 holds an out-of-range index, bag 1 has 1
       chunk. The stop for bag 0 cancels bag 1's chunk while its fetch request
       has not yet reached idx. The cancel reaches idx first, for an entry that
       idx has not allocated.
     - A chunk is skipped only once idx has reported it ready.
   * - ``stop_after_completion``
     - One bag of one chunk with an out-of-range index, and a second job. The
       chunk drains, merge processes it and the job's end entry, and the job
       completes. Only then does the stop reach split, where it would stop the
       job that next holds the slot.
     - Split takes a stop in the cycle it is raised, with no queue.
   * - ``skip_release_deadlock``
     - Bag 0 has 1 chunk with an out-of-range index and bag 1 has 2 chunks.
       Bag 1's chunks hold their first blocks and fill the cap, and the next
       job's chunk waits for the cap at the head of the fetch queue. The stop
       skips bag 1's chunks, but their block releases queue behind that fetch,
       which waits for exactly those blocks. Nothing moves again.
     - A skip frees the first index block through the pool's own free port
       and never queues behind fetch requests.
   * - ``same_row_release``
     - A batch in which every index names row 0. Index 1 reaches the table
       stage in the cycle that index 0's last write response arrives. The
       lookup sees the entry busy and parks index 1, while the release in the
       same cycle sees an empty list and frees the entry. Index 2 then claims
       the free entry and updates row 0 before index 1, which is never
       released.
     - The table stage holds its index for one cycle when the index's entry
       is released in that cycle.

The checks can fail
===================

Each check was shown to fail on a model with one rule broken on purpose. These
runs are not part of ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule broken
     - What the model reports
   * - merge discards an entry before it is done
     - a drain lands in a window entry that has been retired or reused, and
       the window hangs
   * - a stop also skips chunks of the stop's own bag
     - a skipped chunk is met before the job's first error, so the status and
       position would be wrong
   * - a merge buffer of 2 blocks for bags of 5 chunks
     - deadlock
   * - idx ignores the cap
     - more chunks without a slot hold blocks than the cap allows
   * - the oldest parked index is not the one released
     - row updates out of batch order
   * - no stall while the parked store is full
     - an index parks into a full store
   * - a release frees the entry without waking its parked index
     - updates before the first failure are missing, and the batch never
       completes
   * - after a halt, an entry whose read returns without write-back waits
       for a write response
     - an entry is busy with no access outstanding, in a batch where bag 0
       = [1] and bag 1 starts with 1, bag 1's gradient read fails and the read
       of bag 0's update returns after the halt. With that check removed, the
       liveness property fails at a batch of 3
