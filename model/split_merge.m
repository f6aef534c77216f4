-- Split, window and merge protocol

const
  JOB_COUNT: 2;
  WINDOW: 4;
  REDUCERS: 2;
  SLOTS: 2;
  GROUP: 2;
  MERGE_BLOCKS: 3;
  MAX_CHUNKS: 5;
  MAX_BAGS: 2;
  CHUNK_BUDGET: 6;
  NEXT_JOB_BAGS: 1;
  NEXT_JOB_CHUNKS: 2;
  ERROR_BUDGET: 2;
  INDEX_POOL: 3;
  UNGRANTED_CAP: 2;
  CHUNK_BLOCKS: 2;
  GRANTED_HOLD: 2;

type
  Job: 0..JOB_COUNT - 1;
  JobCount: 0..JOB_COUNT;
  Win: 0..WINDOW - 1;
  WinCount: 0..WINDOW;
  GroupCount: 0..REDUCERS * SLOTS / GROUP;
  BagIndex: 0..MAX_BAGS;
  Chunk: 0..MAX_CHUNKS - 1;
  ChunkCount: 0..MAX_CHUNKS;
  Budget: 0..CHUNK_BUDGET;
  ErrorCount: 0..ERROR_BUDGET;
  Blocks: 0..MERGE_BLOCKS;
  Pool: 0..INDEX_POOL;
  IndexBlocks: 0..CHUNK_BLOCKS;

  Kind: enum { CHUNK, EMPTY, JOB_END };
  Status: enum { OK, OFFSET_ERROR, ROW_ERROR };
  Done: enum { NOT_DONE, DRAINED, SKIPPED };
  SplitState: enum { S_FREE, S_WAIT, S_READY, S_GRANTED };

  -- bags and end entry of one job's offset stream
  Workload: record
    bags: BagIndex;
    size: array [0..MAX_BAGS - 1] of ChunkCount;
    bad_chunk: array [0..MAX_BAGS - 1] of ChunkCount;
    offset_error: boolean;
  end;

  -- fetch request from split to idx
  IdxRequest: record
    win: Win;
    bad: boolean;
    early: boolean;
    job: Job;
    bag: BagIndex;
  end;

  SplitEntry: record
    state: SplitState;
    job: Job;
    bag: BagIndex;
    behind: boolean;
    older: Win;
    shared: boolean;
  end;

  -- index buffer state of one chunk, shared by idx and the gather
  IdxEntry: record
    busy: boolean;
    alloc: IndexBlocks;
    consumed: IndexBlocks;
    reported: boolean;
    granted: boolean;
    bad: boolean;
    early: boolean;
    job: Job;
    bag: BagIndex;
  end;

  MergeEntry: record
    valid: boolean;
    kind: Kind;
    job: Job;
    bag: BagIndex;
    chunk: Chunk;
    count: ChunkCount;
    status: Status;
    error_bag: BagIndex;
    done: Done;
    faulty: boolean;
  end;

var
  -- offset streams and the outcome they must give
  gen_job: JobCount;
  chunk_budget: Budget;
  error_budget: ErrorCount;
  workload: array [Job] of Workload;
  first_bad: array [Job] of BagIndex;
  expect_emit: array [Job] of BagIndex;
  expect_status: array [Job] of Status;
  expect_error_bag: array [Job] of BagIndex;

  -- split
  split_job: JobCount;
  split_bag: BagIndex;
  split_chunk: ChunkCount;
  window_credits: WinCount;
  block_credits: Blocks;
  admit_tail: Win;
  stopped: array [Job] of boolean;
  stop_bag: array [Job] of BagIndex;
  end_placed: array [Job] of boolean;
  split_entry: array [Win] of SplitEntry;
  free_groups: GroupCount;

  -- split to idx fetch requests, in window order
  idx_queue: array [Win] of IdxRequest;
  idx_count: WinCount;

  -- idx index buffer
  pool_free: Pool;
  idx_entry: array [Win] of IdxEntry;
  ready_order: array [Win] of Win;
  ready_order_count: WinCount;

  -- merge
  merge_entry: array [Win] of MergeEntry;
  merge_head: Win;
  merge_job: JobCount;
  discarding: boolean;
  bag_chunks: ChunkCount;
  physical_free: Blocks;
  emitted: array [Job] of BagIndex;
  job_status: array [Job] of Status;
  job_error_bag: array [Job] of BagIndex;
  job_error_found: boolean;

function popcount(n: ChunkCount): ChunkCount;
var count: ChunkCount;
var rest: ChunkCount;
begin
  count := 0;
  rest := n;
  while rest > 0 do
    if rest % 2 = 1 then
      count := count + 1;
    end;
    rest := rest / 2;
  end;
  return count;
end;

function min_bag(a: BagIndex; b: BagIndex): BagIndex;
begin
  if a < b then
    return a;
  end;
  return b;
end;

function ungranted_holders(): WinCount;
var count: WinCount;
begin
  count := 0;
  for w: Win do
    if idx_entry[w].busy & !idx_entry[w].granted then
      count := count + 1;
    end;
  end;
  return count;
end;

-- Queues

procedure push_idx(w: Win; bad: boolean; early: boolean; job: Job; bag: BagIndex);
begin
  assert idx_count < WINDOW "idx request queue overflow";
  idx_queue[idx_count].win := w;
  idx_queue[idx_count].bad := bad;
  idx_queue[idx_count].early := early;
  idx_queue[idx_count].job := job;
  idx_queue[idx_count].bag := bag;
  idx_count := idx_count + 1;
end;

procedure pop_idx();
begin
  for i := 0 to WINDOW - 2 do
    if i + 1 < idx_count then
      idx_queue[i] := idx_queue[i + 1];
    else
      undefine idx_queue[i];
    end;
  end;
  undefine idx_queue[WINDOW - 1];
  idx_count := idx_count - 1;
end;

procedure pop_ready_order();
begin
  for i := 0 to WINDOW - 2 do
    if i + 1 < ready_order_count then
      ready_order[i] := ready_order[i + 1];
    else
      undefine ready_order[i];
    end;
  end;
  undefine ready_order[WINDOW - 1];
  ready_order_count := ready_order_count - 1;
end;

-- Write merge's window entry and queue the fetch

procedure admit(kind: Kind; job: Job; bag: BagIndex; chunk: Chunk;
                count: ChunkCount; status: Status; error_bag: BagIndex;
                bad: boolean);
var w: Win;
begin
  w := admit_tail;
  assert !merge_entry[w].valid "admission into a live merge entry";
  alias m: merge_entry[w] do
    m.valid := true;
    m.kind := kind;
    m.job := job;
    if kind = CHUNK then
      m.bag := bag;
      m.chunk := chunk;
      m.count := count;
      m.done := NOT_DONE;
      m.faulty := false;
    elsif kind = EMPTY then
      m.bag := bag;
    else
      m.status := status;
      if status != OK then
        m.error_bag := error_bag;
      end;
    end;
  end;
  if kind = CHUNK then
    assert split_entry[w].state = S_FREE "admission into a busy split entry";
    split_entry[w].state := S_WAIT;
    split_entry[w].job := job;
    split_entry[w].bag := bag;
    block_credits := block_credits - 1;
    push_idx(w, bad, chunk = 0, job, bag);
  end;
  window_credits := window_credits - 1;
  admit_tail := (admit_tail + 1) % WINDOW;
end;

-- Skip an admitted chunk that holds no slot
procedure skip_chunk(w: Win);
begin
  assert split_entry[w].state = S_READY "skip of a chunk that is not ready";
  split_entry[w].state := S_FREE;
  undefine split_entry[w].job;
  undefine split_entry[w].bag;

  -- free the first index block through the pool's own port
  assert idx_entry[w].busy & idx_entry[w].reported & !idx_entry[w].granted &
    idx_entry[w].alloc = 1 & idx_entry[w].consumed = 0
    "skip of a chunk that holds no first index block";
  pool_free := pool_free + 1;
  undefine idx_entry[w];
  idx_entry[w].busy := false;

  -- mark the entry done at merge
  assert merge_entry[w].valid & merge_entry[w].kind = CHUNK &
    merge_entry[w].done = NOT_DONE "skip mark for an entry that is not an open chunk";
  merge_entry[w].done := SKIPPED;
end;

-- Take a stop in the cycle the gather or idx raises it
procedure take_stop(j: Job; f: BagIndex);
begin
  assert merge_job <= j "stop for a job that has completed";
  if stopped[j] then
    stop_bag[j] := min_bag(stop_bag[j], f);
  else
    stopped[j] := true;
    stop_bag[j] := f;
  end;
  for w: Win do
    if split_entry[w].state = S_READY then
      if split_entry[w].job = j & split_entry[w].bag > stop_bag[j] then
        skip_chunk(w);
      end;
    end;
  end;
end;

-- Merge frees the credit and block of a processed chunk
procedure free_chunk(w: Win);
begin
  assert merge_entry[w].done != NOT_DONE "block freed before its chunk is done";
  assert split_entry[w].state != S_GRANTED & !idx_entry[w].busy
    "block freed while a reducer may still write it";
  if merge_entry[w].done = DRAINED then
    physical_free := physical_free + 1;
  end;
  block_credits := block_credits + 1;
end;

procedure free_stack();
var held: ChunkCount;
begin
  held := popcount(bag_chunks);
  physical_free := physical_free + held;
  block_credits := block_credits + held;
  bag_chunks := 0;
end;

procedure retire_entry(w: Win);
begin
  undefine merge_entry[w];
  merge_entry[w].valid := false;
  window_credits := window_credits + 1;
  merge_head := (merge_head + 1) % WINDOW;
end;

procedure record_error(j: Job; status: Status; bag: BagIndex);
begin
  if !job_error_found then
    job_error_found := true;
    job_status[j] := status;
    job_error_bag[j] := bag;
  end;
end;

procedure release_bag(j: Job; bag: BagIndex);
begin
  assert bag = emitted[j] "bag released out of order";
  assert bag < first_bad[j] "bag at or after the first faulting bag released";
  emitted[j] := emitted[j] + 1;
end;

startstate "reset"
begin
  gen_job := 0;
  chunk_budget := CHUNK_BUDGET;
  error_budget := ERROR_BUDGET;
  undefine workload;
  for j: Job do
    workload[j].bags := 0;
    first_bad[j] := MAX_BAGS;
    undefine expect_emit[j];
    undefine expect_status[j];
    undefine expect_error_bag[j];
    stopped[j] := false;
    undefine stop_bag[j];
    end_placed[j] := false;
    emitted[j] := 0;
    undefine job_status[j];
    undefine job_error_bag[j];
  end;

  split_job := 0;
  split_bag := 0;
  split_chunk := 0;
  window_credits := WINDOW;
  block_credits := MERGE_BLOCKS;
  admit_tail := 0;
  free_groups := REDUCERS * SLOTS / GROUP;
  for w: Win do
    undefine split_entry[w];
    split_entry[w].state := S_FREE;
    undefine idx_entry[w];
    idx_entry[w].busy := false;
    undefine merge_entry[w];
    merge_entry[w].valid := false;
  end;

  undefine idx_queue;
  idx_count := 0;
  pool_free := INDEX_POOL;
  undefine ready_order;
  ready_order_count := 0;

  merge_head := 0;
  merge_job := 0;
  discarding := false;
  bag_chunks := 0;
  physical_free := MERGE_BLOCKS;
  job_error_found := false;
end;

-- Choose each job's offset stream before the engine runs

ruleset size: ChunkCount; bad: ChunkCount do
  rule "choose bag"
    gen_job < JOB_COUNT & workload[gen_job].bags < MAX_BAGS &
    size <= chunk_budget & size != 3 & size != 4 &
    (bad = MAX_CHUNKS | ((bad = 0 | bad + 1 = size) & bad < size & error_budget > 0)) &
    (gen_job = 0 |
      (workload[gen_job].bags < NEXT_JOB_BAGS & size <= NEXT_JOB_CHUNKS))
  ==>
  var b: BagIndex;
  begin
    b := workload[gen_job].bags;
    workload[gen_job].size[b] := size;
    workload[gen_job].bad_chunk[b] := bad;
    workload[gen_job].bags := b + 1;
    chunk_budget := chunk_budget - size;
    if bad < MAX_CHUNKS then
      error_budget := error_budget - 1;
      if first_bad[gen_job] = MAX_BAGS then
        first_bad[gen_job] := b;
      end;
    end;
  end;
endruleset;

ruleset offset_error: boolean do
  rule "choose end"
    gen_job < JOB_COUNT
  ==>
  var bags: BagIndex;
  begin
    bags := workload[gen_job].bags;
    workload[gen_job].offset_error := offset_error;

    -- record the outcome the job must have
    if first_bad[gen_job] < MAX_BAGS then
      expect_emit[gen_job] := first_bad[gen_job];
      expect_status[gen_job] := ROW_ERROR;
      expect_error_bag[gen_job] := first_bad[gen_job];
    elsif offset_error then
      expect_emit[gen_job] := bags;
      expect_status[gen_job] := OFFSET_ERROR;
      expect_error_bag[gen_job] := bags;
    else
      expect_emit[gen_job] := bags;
      expect_status[gen_job] := OK;
    end;
    gen_job := gen_job + 1;
    if gen_job = JOB_COUNT then
      undefine chunk_budget;
      undefine error_budget;
    end;
  end;
endruleset;

-- Admit in job, bag and chunk order

function next_bag_open(): boolean;
begin
  return gen_job = JOB_COUNT & split_job < JOB_COUNT &
    split_bag < workload[split_job].bags & !stopped[split_job];
end;

rule "split admits empty bag"
  next_bag_open() & workload[split_job].size[split_bag] = 0 & window_credits > 0
==>
begin
  admit(EMPTY, split_job, split_bag, 0, 0, OK, 0, false);
  undefine workload[split_job].size[split_bag];
  undefine workload[split_job].bad_chunk[split_bag];
  split_bag := split_bag + 1;
end;

rule "split admits chunk"
  next_bag_open() & workload[split_job].size[split_bag] > 0 &
  window_credits > 0 & block_credits > 0
==>
begin
  alias load: workload[split_job] do
    admit(CHUNK, split_job, split_bag, split_chunk, load.size[split_bag],
          OK, 0, split_chunk = load.bad_chunk[split_bag]);
    split_chunk := split_chunk + 1;
    if split_chunk = load.size[split_bag] then
      split_chunk := 0;
      undefine load.size[split_bag];
      undefine load.bad_chunk[split_bag];
      split_bag := split_bag + 1;
    end;
  end;
end;

-- A stopped job's remaining bags are dropped
rule "split places end"
  gen_job = JOB_COUNT & split_job < JOB_COUNT &
  (split_bag = workload[split_job].bags | stopped[split_job]) &
  window_credits > 0
==>
var j: Job;
var status: Status;
var error_bag: BagIndex;
begin
  j := split_job;
  assert !end_placed[j] "second end entry for a job";
  if workload[j].offset_error then
    status := OFFSET_ERROR;
    error_bag := workload[j].bags;
  else
    status := OK;
    error_bag := MAX_BAGS;
  end;
  if stopped[j] then
    if stop_bag[j] < error_bag then
      status := ROW_ERROR;
      error_bag := stop_bag[j];
    end;
  end;
  admit(JOB_END, j, 0, 0, 0, status, error_bag, false);
  end_placed[j] := true;
  undefine workload[j];
  split_job := split_job + 1;
  split_bag := 0;
  split_chunk := 0;
end;

-- Grant a slot group, which fills one reducer
procedure grant(w: Win);
begin
  split_entry[w].state := S_GRANTED;
  undefine split_entry[w].job;
  undefine split_entry[w].bag;
  split_entry[w].shared := false;

  assert idx_entry[w].busy & idx_entry[w].reported & !idx_entry[w].granted
    "grant for a chunk whose first index block is not present";
  idx_entry[w].granted := true;
end;

-- A group is released once the gather has taken its only chunk's last index block
function released(w: Win): boolean;
begin
  return split_entry[w].state = S_GRANTED & idx_entry[w].busy &
    idx_entry[w].consumed = CHUNK_BLOCKS & !split_entry[w].shared &
    !split_entry[w].behind;
end;

ruleset w: Win do
  rule "split grants free slot group"
    split_entry[w].state = S_READY & free_groups > 0
  ==>
  begin
    free_groups := free_groups - 1;
    grant(w);
    split_entry[w].behind := false;
  end;
endruleset;

-- Grant a released group, whose older chunk has not drained yet
ruleset w: Win; o: Win do
  rule "split grants released slot group"
    split_entry[w].state = S_READY & released(o)
  ==>
  begin
    grant(w);
    split_entry[w].behind := true;
    split_entry[w].older := o;
    split_entry[o].shared := true;
  end;
endruleset;

-- Take first blocks in window order, within the cap

rule "idx takes fetch"
  idx_count > 0 &
  ungranted_holders() < UNGRANTED_CAP & pool_free > 0
==>
var w: Win;
begin
  w := idx_queue[0].win;
  assert !idx_entry[w].busy "fetch for a busy index entry";
  alias e: idx_entry[w] do
    e.busy := true;
    e.alloc := 1;
    e.consumed := 0;
    e.reported := false;
    e.granted := false;
    e.bad := idx_queue[0].bad;
    e.early := idx_queue[0].early;
    e.job := idx_queue[0].job;
    e.bag := idx_queue[0].bag;
  end;
  pool_free := pool_free - 1;
  ready_order[ready_order_count] := w;
  ready_order_count := ready_order_count + 1;
  pop_idx();
end;

-- Report the first block present, in window order
rule "idx reports ready"
  ready_order_count > 0
==>
var w: Win;
begin
  w := ready_order[0];
  pop_ready_order();
  idx_entry[w].reported := true;

  -- an index read error is seen here, before the chunk has a slot
  if idx_entry[w].bad & idx_entry[w].early then
    take_stop(idx_entry[w].job, idx_entry[w].bag);
  end;

  assert split_entry[w].state = S_WAIT "ready for a chunk that is not waiting";
  split_entry[w].state := S_READY;
  if stopped[split_entry[w].job] then
    if split_entry[w].bag > stop_bag[split_entry[w].job] then
      skip_chunk(w);
    end;
  end;
end;

ruleset w: Win do
  rule "idx refills granted chunk"
    idx_entry[w].busy & idx_entry[w].granted &
    idx_entry[w].alloc < CHUNK_BLOCKS &
    idx_entry[w].alloc - idx_entry[w].consumed < GRANTED_HOLD &
    pool_free > 0
  ==>
  begin
    idx_entry[w].alloc := idx_entry[w].alloc + 1;
    pool_free := pool_free - 1;
  end;

  -- Consume index blocks and drain the partial

  rule "gather consumes index block"
    idx_entry[w].busy & idx_entry[w].granted &
    idx_entry[w].consumed < idx_entry[w].alloc
  ==>
  begin
    alias e: idx_entry[w] do
      if e.bad & !e.early & e.consumed = 0 then
        take_stop(e.job, e.bag);
      end;
      e.consumed := e.consumed + 1;
      pool_free := pool_free + 1;
    end;
  end;

  -- The reducer drains the chunks of one group in grant order
  rule "reducer drains chunk"
    idx_entry[w].busy & idx_entry[w].granted &
    idx_entry[w].consumed = CHUNK_BLOCKS & !split_entry[w].behind
  ==>
  begin
    alias m: merge_entry[w] do
      assert m.valid & m.kind = CHUNK & m.done = NOT_DONE &
        m.job = idx_entry[w].job & m.bag = idx_entry[w].bag
        "drain does not match the admission record";
      assert physical_free > 0 "drain finds no free merge block";
      physical_free := physical_free - 1;
      m.done := DRAINED;
      m.faulty := idx_entry[w].bad;
    end;
    undefine idx_entry[w];
    idx_entry[w].busy := false;

    -- hand the group to the chunk behind, or return it to split
    assert split_entry[w].state = S_GRANTED "slot return for a chunk without a slot";
    if split_entry[w].shared then
      for f: Win do
        if split_entry[f].state = S_GRANTED then
          if split_entry[f].behind & split_entry[f].older = w then
            split_entry[f].behind := false;
            undefine split_entry[f].older;
          end;
        end;
      end;
    else
      free_groups := free_groups + 1;
    end;
    undefine split_entry[w];
    split_entry[w].state := S_FREE;
  end;
endruleset;

-- Process merge's head entry once it is done

rule "merge processes head"
  merge_entry[merge_head].valid &
  (merge_entry[merge_head].kind != CHUNK | merge_entry[merge_head].done != NOT_DONE)
==>
var w: Win;
var j: Job;
begin
  w := merge_head;
  alias m: merge_entry[w] do
    j := m.job;
    assert j = merge_job "entry of a job other than the current one";

    if m.kind = CHUNK then
      if discarding then
        free_chunk(w);
      elsif m.done = SKIPPED | m.faulty then
        assert m.faulty "skipped chunk met before the job's first error";
        record_error(j, ROW_ERROR, m.bag);
        free_chunk(w);
        free_stack();
        discarding := true;
      else
        assert m.bag = emitted[j] "chunk of a bag other than the next one";
        assert m.chunk = bag_chunks "chunk processed out of order";

        -- push at level 0 and combine equal levels
        bag_chunks := bag_chunks + 1;
        physical_free := physical_free + popcount(bag_chunks - 1) + 1 - popcount(bag_chunks);
        block_credits := block_credits + popcount(bag_chunks - 1) + 1 - popcount(bag_chunks);

        -- fold and release after the last chunk
        if bag_chunks = m.count then
          free_stack();
          release_bag(j, m.bag);
        end;
      end;

    elsif m.kind = EMPTY then
      if !discarding then
        assert bag_chunks = 0 "empty bag inside an open bag";
        release_bag(j, m.bag);
      end;

    else
      -- drop an incomplete bag and complete the job
      if bag_chunks > 0 then
        free_stack();
      end;
      if m.status != OK then
        record_error(j, m.status, m.error_bag);
      end;
      if !job_error_found then
        job_status[j] := OK;
      end;
      assert job_status[j] = expect_status[j] "wrong job status";
      if job_status[j] != OK then
        assert job_error_bag[j] = expect_error_bag[j] "wrong first error bag";
      end;
      assert emitted[j] = expect_emit[j] "wrong number of bags emitted";
      undefine first_bad[j];
      undefine expect_emit[j];
      undefine expect_status[j];
      undefine expect_error_bag[j];
      undefine emitted[j];
      undefine job_status[j];
      undefine job_error_bag[j];
      undefine stop_bag[j];
      stopped[j] := false;
      merge_job := merge_job + 1;
      discarding := false;
      job_error_found := false;
    end;
  end;
  retire_entry(w);
end;

-- Both jobs complete and every resource returned
rule "engine idle"
  gen_job = JOB_COUNT & split_job = JOB_COUNT & merge_job = JOB_COUNT &
  idx_count = 0 & ready_order_count = 0 &
  window_credits = WINDOW & block_credits = MERGE_BLOCKS &
  physical_free = MERGE_BLOCKS & pool_free = INDEX_POOL &
  (forall w: Win do !idx_entry[w].busy & split_entry[w].state = S_FREE end) &
  free_groups = REDUCERS * SLOTS / GROUP
==>
begin
end;

-- Invariants

function window_in_use(): WinCount;
var count: WinCount;
begin
  count := 0;
  for w: Win do
    if merge_entry[w].valid then
      count := count + 1;
    end;
  end;
  return count;
end;

-- credits held by admitted chunks and by the open bag's stack
function blocks_in_use(): Blocks;
var count: Blocks;
begin
  count := popcount(bag_chunks);
  for w: Win do
    if merge_entry[w].valid then
      if merge_entry[w].kind = CHUNK then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function blocks_written(): Blocks;
var count: Blocks;
begin
  count := popcount(bag_chunks);
  for w: Win do
    if merge_entry[w].valid then
      if merge_entry[w].kind = CHUNK & merge_entry[w].done = DRAINED then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function index_blocks_in_use(): Pool;
var count: Pool;
begin
  count := 0;
  for w: Win do
    if idx_entry[w].busy then
      count := count + idx_entry[w].alloc - idx_entry[w].consumed;
    end;
  end;
  return count;
end;

-- groups held, each counted at its oldest chunk
function slots_in_use(): WinCount;
var count: WinCount;
begin
  count := 0;
  for w: Win do
    if split_entry[w].state = S_GRANTED then
      if !split_entry[w].behind then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function followers(o: Win): WinCount;
var count: WinCount;
begin
  count := 0;
  for w: Win do
    if split_entry[w].state = S_GRANTED then
      if split_entry[w].behind & split_entry[w].older = o then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

invariant "window credits conserved"
  window_credits + window_in_use() = WINDOW;

invariant "merge block credits conserved"
  block_credits + blocks_in_use() = MERGE_BLOCKS;

invariant "merge blocks written within the credits taken"
  physical_free + blocks_written() = MERGE_BLOCKS;

invariant "index pool conserved"
  pool_free + index_blocks_in_use() = INDEX_POOL;

invariant "chunks without a slot hold only their first index block"
  forall w: Win do
    (idx_entry[w].busy & !idx_entry[w].granted) -> idx_entry[w].alloc = 1
  end;

invariant "ungranted holders within the cap"
  ungranted_holders() <= UNGRANTED_CAP;

invariant "slot groups within the reducers"
  slots_in_use() + free_groups = REDUCERS * SLOTS / GROUP;

invariant "at most two chunks in a group, the later one behind a fully issued chunk"
  forall w: Win do
    split_entry[w].state = S_GRANTED ->
      ((split_entry[w].behind ->
        (split_entry[split_entry[w].older].state = S_GRANTED &
         !split_entry[split_entry[w].older].behind &
         split_entry[split_entry[w].older].shared &
         idx_entry[split_entry[w].older].consumed = CHUNK_BLOCKS)) &
       (split_entry[w].shared -> followers(w) = 1) &
       (!split_entry[w].shared -> followers(w) = 0))
  end;
