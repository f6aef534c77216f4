-- Row-hazard table of the update pipeline

const
  BATCH: 5;
  ROWS: 3;
  ENTRIES: 2;
  PLACES: 2;
  FAULTS: 1;

type
  Seq: 0..BATCH - 1;
  SeqCount: 0..BATCH;
  RowValue: 0..ROWS;
  Row: 0..ROWS - 1;
  Entry: 0..ENTRIES - 1;
  EntryChoice: 0..ENTRIES;
  Place: 0..PLACES - 1;
  Count: 0..BATCH;
  FaultCount: 0..FAULTS;
  ReadOutcome: 0..1;
  WriteOutcome: 0..3;

  Phase: enum { IDLE, READING, WRITING };

  -- one index in a pipeline register
  Index: record
    valid: boolean;
    seq: Seq;
    row: RowValue;
  end;

  TableEntry: record
    phase: Phase;
    seq: Seq;
    row: Row;
    row_data: Count;
    state_data: Count;
    row_write: boolean;
    state_write: boolean;
    parked: boolean;
    head: Place;
    tail: Place;
  end;

  ParkedIndex: record
    valid: boolean;
    seq: Seq;
    row: Row;
    linked: boolean;
    next: Place;
  end;

var
  -- index stream from idx
  next_seq: SeqCount;
  stream: Index;

  -- a stop keeps indices out of the table, a halt also stops new issues
  stopped: boolean;
  halted: boolean;
  bounds_fail: SeqCount;
  faults: FaultCount;

  -- pipeline
  bounds_stage: Index;
  table_stage: Index;
  table: array [Entry] of TableEntry;
  store: array [Place] of ParkedIndex;

  -- memory
  row_memory: array [Row] of Count;
  state_memory: array [Row] of Count;

  -- checks
  applied: array [Seq] of boolean;
  last_seq: array [Row] of SeqCount;

function entry_of(row: Row): Entry;
begin
  return row % ENTRIES;
end;

function store_full(): boolean;
begin
  return forall p: Place do store[p].valid end;
end;

function store_empty(): boolean;
begin
  return forall p: Place do !store[p].valid end;
end;

function batch_done(): boolean;
begin
  return (stopped | next_seq = BATCH) & !stream.valid &
    !bounds_stage.valid & !table_stage.valid & store_empty() &
    (forall e: Entry do table[e].phase = IDLE end);
end;

procedure clear_index(var index: Index);
begin
  undefine index;
  index.valid := false;
end;

-- Claim an entry and issue the row and state reads
procedure claim(e: Entry; seq: Seq; row: Row);
begin
  assert entry_of(row) = e "index claims the wrong entry";
  alias t: table[e] do
    assert t.phase = IDLE "entry claimed while another index owns it";
    t.phase := READING;
    t.seq := seq;
    t.row := row;

    -- reads sample memory when they issue
    t.row_data := row_memory[row];
    t.state_data := state_memory[row];
    undefine t.row_write;
    undefine t.state_write;
  end;
end;

procedure free_place(p: Place);
begin
  undefine store[p];
  store[p].valid := false;
end;

-- Hand the entry to its oldest parked index, or free it
procedure release(e: Entry);
var p: Place;
begin
  alias t: table[e] do
    t.phase := IDLE;
    if t.parked & !halted then
      p := t.head;
      claim(e, store[p].seq, store[p].row);
      if store[p].linked then
        t.head := store[p].next;
      else
        t.parked := false;
        undefine t.head;
        undefine t.tail;
      end;
      free_place(p);
    else
      -- after an access error the parked indices are dropped
      for q: Place do
        if store[q].valid & entry_of(store[q].row) = e then
          free_place(q);
        end;
      end;
      undefine t;
      t.phase := IDLE;
      t.parked := false;
    end;
  end;
end;

procedure park(e: Entry; seq: Seq; row: Row);
var p: Place;
var found: boolean;
begin
  found := false;
  for q: Place do
    if !found & !store[q].valid then
      p := q;
      found := true;
    end;
  end;
  assert found "park into a full store";
  store[p].valid := true;
  store[p].seq := seq;
  store[p].row := row;
  store[p].linked := false;
  undefine store[p].next;
  alias t: table[e] do
    if t.parked then
      store[t.tail].linked := true;
      store[t.tail].next := p;
      t.tail := p;
    else
      t.parked := true;
      t.head := p;
      t.tail := p;
    end;
  end;
end;

-- A write response makes the write visible in memory
procedure land_row_write(e: Entry);
begin
  alias t: table[e] do
    assert row_memory[t.row] = t.row_data "lost update: row changed since it was read";
    if last_seq[t.row] < BATCH then
      assert last_seq[t.row] < t.seq "row updates out of batch order";
    end;
    row_memory[t.row] := t.row_data + 1;
    last_seq[t.row] := t.seq;
    applied[t.seq] := true;
  end;
end;

procedure land_state_write(e: Entry);
begin
  alias t: table[e] do
    assert state_memory[t.row] = t.state_data "lost update: state changed since it was read";
    state_memory[t.row] := t.state_data + 1;
  end;
end;

procedure access_error();
begin
  faults := faults + 1;
  stopped := true;
  halted := true;
end;

function read_valid(e: Entry; outcome: ReadOutcome): boolean;
begin
  return outcome = 0 | table[e].phase = READING;
end;

function write_valid(e: Entry; outcome: WriteOutcome): boolean;
begin
  if outcome = 0 then
    return true;
  end;
  if table[e].phase != WRITING then
    return false;
  end;
  if outcome % 2 = 1 & !table[e].row_write then
    return false;
  end;
  if outcome / 2 = 1 & !table[e].state_write then
    return false;
  end;
  return true;
end;

startstate "reset"
begin
  next_seq := 0;
  clear_index(stream);
  stopped := false;
  halted := false;
  bounds_fail := BATCH;
  faults := 0;
  clear_index(bounds_stage);
  clear_index(table_stage);
  for e: Entry do
    undefine table[e];
    table[e].phase := IDLE;
    table[e].parked := false;
  end;
  for p: Place do
    free_place(p);
  end;
  for r: Row do
    row_memory[r] := 0;
    state_memory[r] := 0;
    last_seq[r] := BATCH;
  end;
  for s: Seq do
    applied[s] := false;
  end;
end;

-- idx presents the next index of the batch (ROWS is out of range)
ruleset row: RowValue do
  rule "idx presents index"
    !stream.valid & !stopped & next_seq < BATCH
  ==>
  begin
    stream.valid := true;
    stream.seq := next_seq;
    stream.row := row;
    next_seq := next_seq + 1;
  end;
endruleset;

-- Step one clock cycle with the memory's responses as parameters.
-- A fault of 1 or 2 fails the first response of entry 0 or 1 in this cycle.
ruleset read0: ReadOutcome; read1: ReadOutcome;
        write0: WriteOutcome; write1: WriteOutcome; fault: EntryChoice do
  rule "clock"
    read_valid(0, read0) & read_valid(1, read1) &
    write_valid(0, write0) & write_valid(1, write1) &
    (fault = 0 |
      (faults < FAULTS &
        ((fault = 1 & (read0 = 1 | write0 != 0)) |
         (fault = 2 & (read1 = 1 | write1 != 0)))))
  ==>
  var old_table: array [Entry] of TableEntry;
  var released: array [Entry] of boolean;
  var full: boolean;
  var read: ReadOutcome;
  var write: WriteOutcome;
  var failed: boolean;
  var e: Entry;
  begin
    old_table := table;
    full := store_full();

    -- read data, write responses and releases
    for x: Entry do
      if x = 0 then
        read := read0;
        write := write0;
      else
        read := read1;
        write := write1;
      end;
      failed := fault = x + 1;
      released[x] := false;
      alias t: table[x] do
        if read = 1 then
          if failed then
            access_error();
          end;
          if halted then
            -- no write issues after an access error
            release(x);
            released[x] := true;
          else
            t.phase := WRITING;
            t.row_write := true;
            t.state_write := true;
          end;
        elsif t.phase = WRITING then
          -- a failed write changes nothing in memory
          if write % 2 = 1 then
            if failed then
              access_error();
            else
              land_row_write(x);
            end;
            t.row_write := false;
          end;
          if write / 2 = 1 then
            if failed & write % 2 = 0 then
              access_error();
            else
              land_state_write(x);
            end;
            t.state_write := false;
          end;
          if !t.row_write & !t.state_write then
            release(x);
            released[x] := true;
          end;
        end;
      end;
    end;

    -- claim or park against the registered table
    if table_stage.valid then
      e := entry_of(table_stage.row);
    end;
    if table_stage.valid & stopped then
      clear_index(table_stage);

    -- hold an index whose entry releases in this cycle
    elsif table_stage.valid & !full & !released[e] then
      if old_table[e].phase = IDLE then
        claim(e, table_stage.seq, table_stage.row);
      else
        park(e, table_stage.seq, table_stage.row);
      end;
      clear_index(table_stage);
    end;

    -- check bounds, then advance into the table stage
    if bounds_stage.valid & stopped then
      clear_index(bounds_stage);
    elsif bounds_stage.valid & !table_stage.valid then
      if bounds_stage.row = ROWS then
        stopped := true;
        bounds_fail := bounds_stage.seq;
      else
        table_stage := bounds_stage;
      end;
      clear_index(bounds_stage);
    end;

    -- index stream into the bounds stage
    if stream.valid & stopped then
      clear_index(stream);
    elsif stream.valid & !bounds_stage.valid then
      bounds_stage := stream;
      clear_index(stream);
    end;
  end;
endruleset;

-- Checks

invariant "parked indices wait behind a busy entry"
  forall p: Place do
    store[p].valid -> table[entry_of(store[p].row)].phase != IDLE
  end;

invariant "a free entry has no parked index"
  forall e: Entry do
    table[e].phase = IDLE -> !table[e].parked
  end;

-- without an access error the images are exact
invariant "every update before a bounds error applied, none after"
  (batch_done() & faults = 0) ->
    forall s: Seq do
      applied[s] = (s < bounds_fail)
    end;

invariant "row and state written together"
  (batch_done() & faults = 0) ->
    forall r: Row do row_memory[r] = state_memory[r] end;

liveness "batch completes"
  batch_done();
