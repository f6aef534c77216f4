-- Row-hazard table of the update pipeline

const
  BATCH: 4;
  ROWS: 3;
  ENTRIES: 2;
  PLACES: 2;
  SLOTS: 2;
  AHEAD: 2;
  FAULTS: 1;

type
  Seq: 0..BATCH - 1;
  SeqCount: 0..BATCH;
  RowValue: 0..ROWS;
  Row: 0..ROWS - 1;
  Entry: 0..ENTRIES - 1;
  EntryChoice: 0..ENTRIES;
  Place: 0..PLACES - 1;
  Slot: 0..SLOTS - 1;
  Lane: 0..AHEAD - 1;
  Count: 0..BATCH;
  FaultCount: 0..FAULTS;
  ReadOutcome: 0..2;
  WriteOutcome: 0..3;

  Phase: enum { IDLE, DROPPING, READING, WRITING };
  Load: enum { FREE, LOADING, LOADED };

  -- index position from idx, with the end of its bag
  Position: record
    valid: boolean;
    seq: Seq;
    row: RowValue;
    bag: Seq;
    last: boolean;
  end;

  -- update that passed the bounds check
  Update: record
    valid: boolean;
    seq: Seq;
    row: Row;
    bag: Seq;
  end;

  TableEntry: record
    phase: Phase;
    seq: Seq;
    row: Row;
    bag: Seq;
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
    bag: Seq;
    linked: boolean;
    next: Place;
  end;

  GradientSlot: record
    load: Load;
    bag: Seq;
    closed: boolean;
  end;

var
  -- index stream
  next_seq: SeqCount;
  next_bag: SeqCount;
  front: Position;

  -- a stop ends the stream, a halt also stops new issues
  stopped: boolean;
  halted: boolean;
  halt_next: boolean;
  bounds_fail: SeqCount;
  faults: FaultCount;

  -- pipeline
  ahead: array [Lane] of Update;
  table_stage: Update;
  table: array [Entry] of TableEntry;
  store: array [Place] of ParkedIndex;
  gradients: array [Slot] of GradientSlot;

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

function ahead_empty(): boolean;
begin
  return forall l: Lane do !ahead[l].valid end;
end;

function has_slot(bag: Seq): boolean;
begin
  return exists s: Slot do gradients[s].load != FREE & gradients[s].bag = bag end;
end;

function slot_of(bag: Seq): Slot;
begin
  for s: Slot do
    if gradients[s].load != FREE & gradients[s].bag = bag then
      return s;
    end;
  end;
  error "update without a gradient slot";
end;

function loaded(bag: Seq): boolean;
begin
  return has_slot(bag) & gradients[slot_of(bag)].load = LOADED;
end;

-- An update of the slot's bag is still waiting or in the table
function slot_used(s: Slot): boolean;
var bag: Seq;
begin
  bag := gradients[s].bag;
  return (exists l: Lane do ahead[l].valid & ahead[l].bag = bag end) |
    (table_stage.valid & table_stage.bag = bag) |
    (exists e: Entry do table[e].phase != IDLE & table[e].bag = bag end) |
    (exists p: Place do store[p].valid & store[p].bag = bag end);
end;

function job_done(): boolean;
begin
  return (stopped | next_seq = BATCH) & !halt_next & !front.valid &
    ahead_empty() & !table_stage.valid & store_empty() &
    (forall e: Entry do table[e].phase = IDLE end) &
    (forall s: Slot do gradients[s].load = FREE end);
end;

procedure clear_update(var update: Update);
begin
  undefine update;
  update.valid := false;
end;

procedure free_place(p: Place);
begin
  undefine store[p];
  store[p].valid := false;
end;

procedure free_entry(e: Entry);
begin
  undefine table[e];
  table[e].phase := IDLE;
  table[e].parked := false;
end;

procedure free_slot(s: Slot);
begin
  undefine gradients[s];
  gradients[s].load := FREE;
end;

-- Claim an entry and issue the row and state reads
procedure claim(e: Entry; seq: Seq; row: Row; bag: Seq);
begin
  assert entry_of(row) = e "index claims the wrong entry";
  assert loaded(bag) "update enters the table before its gradient row";
  alias t: table[e] do
    assert t.phase = IDLE "entry claimed while another index owns it";
    t.seq := seq;
    t.row := row;
    t.bag := bag;
    undefine t.row_write;
    undefine t.state_write;

    -- after a halt the claim issues nothing and is dropped
    if halted then
      t.phase := DROPPING;
      undefine t.row_data;
      undefine t.state_data;
    else
      t.phase := READING;

      -- reads sample memory when they issue
      t.row_data := row_memory[row];
      t.state_data := state_memory[row];
    end;
  end;
end;

-- Hand the entry to its oldest parked index, or free it
procedure release(e: Entry);
var p: Place;
begin
  alias t: table[e] do
    t.phase := IDLE;
    if t.parked & !halted then
      p := t.head;
      claim(e, store[p].seq, store[p].row, store[p].bag);
      if store[p].linked then
        t.head := store[p].next;
      else
        t.parked := false;
        undefine t.head;
        undefine t.tail;
      end;
      free_place(p);
    else
      -- drop the parked indices after a halt
      for q: Place do
        if store[q].valid & entry_of(store[q].row) = e then
          free_place(q);
        end;
      end;
      free_entry(e);
    end;
  end;
end;

procedure park(e: Entry; seq: Seq; row: Row; bag: Seq);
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
  store[p].bag := bag;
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

-- Outcome 1 answers the read, 2 answers it without write-back after a halt
function read_valid(e: Entry; outcome: ReadOutcome): boolean;
begin
  return outcome = 0 |
    (outcome = 1 & (table[e].phase = READING | table[e].phase = DROPPING)) |
    (outcome = 2 & table[e].phase = READING & halted);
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
  next_bag := 0;
  undefine front;
  front.valid := false;
  stopped := false;
  halted := false;
  halt_next := false;
  bounds_fail := BATCH;
  faults := 0;
  for l: Lane do
    clear_update(ahead[l]);
  end;
  clear_update(table_stage);
  for e: Entry do
    free_entry(e);
  end;
  for p: Place do
    free_place(p);
  end;
  for s: Slot do
    free_slot(s);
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
ruleset row: RowValue; last: boolean do
  rule "idx presents index"
    !front.valid & !stopped & next_seq < BATCH & (last | next_seq < BATCH - 1)
  ==>
  begin
    front.valid := true;
    front.seq := next_seq;
    front.row := row;
    front.bag := next_bag;
    front.last := last;
    next_seq := next_seq + 1;
    if next_seq = BATCH then
      next_bag := 0;
    elsif last then
      next_bag := next_bag + 1;
    end;
  end;
endruleset;

-- The gradient rows arrive in load order, and an error halts the unit one cycle later
ruleset failed: boolean do
  rule "gradient row arrives"
    (exists s: Slot do gradients[s].load = LOADING end) & (!failed | faults < FAULTS)
  ==>
  var oldest: Slot;
  var found: boolean;
  begin
    found := false;
    for s: Slot do
      if gradients[s].load = LOADING then
        if !found | gradients[s].bag < gradients[oldest].bag then
          oldest := s;
          found := true;
        end;
      end;
    end;
    gradients[oldest].load := LOADED;
    if failed then
      faults := faults + 1;
      halt_next := true;
    end;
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
        ((fault = 1 & ((read0 = 1 & table[0].phase = READING) | write0 != 0)) |
         (fault = 2 & ((read1 = 1 & table[1].phase = READING) | write1 != 0)))))
  ==>
  var old_table: array [Entry] of TableEntry;
  var released: array [Entry] of boolean;
  var full: boolean;
  var read: ReadOutcome;
  var write: WriteOutcome;
  var failed: boolean;
  var e: Entry;
  var s: Slot;
  var room: boolean;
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
        if read != 0 & t.phase = DROPPING then
          release(x);
          released[x] := true;
        elsif read != 0 then
          if failed then
            access_error();
          end;

          -- after a halt the writes may or may not go out
          if read = 2 then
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

    -- hold an index whose entry releases in this cycle
    if table_stage.valid & !full & !released[e] then
      if old_table[e].phase = IDLE then
        claim(e, table_stage.seq, table_stage.row, table_stage.bag);
      else
        park(e, table_stage.seq, table_stage.row, table_stage.bag);
      end;
      clear_update(table_stage);
    end;

    -- drop the waiting updates after a halt, else move the oldest loaded one on
    if halted then
      for l: Lane do
        clear_update(ahead[l]);
      end;
    elsif ahead[0].valid & !table_stage.valid & loaded(ahead[0].bag) then
      table_stage := ahead[0];
      for l: Lane do
        if l < AHEAD - 1 then
          ahead[l] := ahead[l + 1];
        end;
      end;
      clear_update(ahead[AHEAD - 1]);
    end;

    -- check bounds, load the gradient row with the bag's first update
    if front.valid & stopped then
      undefine front;
      front.valid := false;
    elsif front.valid & front.row = ROWS then
      stopped := true;
      bounds_fail := front.seq;
      undefine front;
      front.valid := false;
    elsif front.valid & !ahead[AHEAD - 1].valid then
      room := true;
      if !has_slot(front.bag) then
        room := false;
        for f: Slot do
          if !room & gradients[f].load = FREE then
            gradients[f].load := LOADING;
            gradients[f].bag := front.bag;
            gradients[f].closed := false;
            room := true;
          end;
        end;
      end;
      if room then
        s := slot_of(front.bag);
        if front.last then
          gradients[s].closed := true;
        end;
        for l: Lane do
          if front.valid & !ahead[l].valid then
            ahead[l].valid := true;
            ahead[l].seq := front.seq;
            ahead[l].row := front.row;
            ahead[l].bag := front.bag;
            undefine front;
            front.valid := false;
          end;
        end;
      end;
    end;

    -- free the gradient slots that no update needs any more
    for f: Slot do
      if gradients[f].load = LOADED & (gradients[f].closed | stopped) & !slot_used(f) then
        free_slot(f);
      end;
    end;

    -- a gradient error halts at the end of the next cycle
    if halt_next then
      halt_next := false;
      stopped := true;
      halted := true;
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

-- an entry is released in the cycle of its last answer, before or after a stop
invariant "a busy entry waits for a read, a write or a drop"
  forall e: Entry do
    table[e].phase = WRITING -> (table[e].row_write | table[e].state_write)
  end;

invariant "updates past the bounds check hold their gradient slot"
  (forall l: Lane do ahead[l].valid -> has_slot(ahead[l].bag) end) &
  (table_stage.valid -> loaded(table_stage.bag)) &
  (forall p: Place do store[p].valid -> loaded(store[p].bag) end) &
  (forall e: Entry do table[e].phase != IDLE -> loaded(table[e].bag) end);

-- without an access error the images are exact
invariant "every update before a bounds error applied, none after"
  (job_done() & faults = 0) ->
    forall s: Seq do
      applied[s] = (s < bounds_fail)
    end;

invariant "row and state written together"
  (job_done() & faults = 0) ->
    forall r: Row do row_memory[r] = state_memory[r] end;

-- a stop is never undone, so this covers every stopped job too
liveness "every entry is released and the job completes, also after a stop"
  job_done();
