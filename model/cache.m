-- Hot-row cache line states

const
  WAYS: 2;
  ADDRS: 3;
  READS: 2;
  WRITES: 2;

type
  Way: scalarset(WAYS);
  Addr: scalarset(ADDRS);
  ReadId: scalarset(READS);
  Version: 0..WRITES;
  HitCount: 0..READS;
  PipeCount: 0..READS;
  PipePlace: 0..READS - 1;
  PinCount: 0..WAYS;

  LineState: enum { INVALID, PENDING, VALID };
  Phase: enum { IDLE, ACCEPTED, DECIDED, HIT_QUEUED, MEM_WAIT };
  Decision: enum { HIT, MISS, ALLOCATE };
  WritePhase: enum { NO_WRITE, ISSUED, LANDED, SNOOPED };

  -- state flops and tag of one way, with the data RAM word behind it
  Line: record
    state: LineState;
    tag: Addr;
    owner: ReadId;
    drop: boolean;
    pinned: boolean;
    queued: HitCount;
    data_addr: Addr;
    data_version: Version;
  end;

  Set: array [Way] of Line;

  -- one row read in flight, identified by its ID
  Read: record
    phase: Phase;
    addr: Addr;
    partial: boolean;
    oldest: Version;
    decision: Decision;
    way: Way;
    pinned: boolean;
    drop: boolean;
    owner: boolean;
    sampled: boolean;
    data: Version;
  end;

  Write: record
    phase: WritePhase;
    addr: Addr;
    snooped: boolean;
  end;

var
  lines: Set;
  reads: array [ReadId] of Read;

  -- reads accepted and not yet written by the lookup pipeline, oldest first
  pipe: array [PipePlace] of ReadId;
  pipe_count: PipeCount;

  memory: array [Addr] of Version;
  write: Write;
  writes: 0..WRITES;

  -- oldest version a read accepted now may return
  coherent: array [Addr] of Version;

procedure clear_line(w: Way);
begin
  undefine lines[w];
  lines[w].state := INVALID;
  lines[w].pinned := false;
  lines[w].queued := 0;
end;

procedure clear_read(r: ReadId);
begin
  undefine reads[r];
  reads[r].phase := IDLE;
end;

-- A lookup that is decided and still in the pipeline
function in_pipe(p: PipePlace; decision: Decision): boolean;
begin
  return p < pipe_count & reads[pipe[p]].phase = DECIDED & reads[pipe[p]].decision = decision;
end;

-- Hits queued on a way, or decided on it and still in the lookup pipeline
function hits_on(w: Way): boolean;
begin
  return lines[w].queued > 0 |
    exists p: PipePlace do in_pipe(p, HIT) & reads[pipe[p]].way = w end;
end;

-- An invalid line keeps its tag and data only while hits are queued on it
procedure invalidate_line(w: Way);
begin
  alias l: lines[w] do
    if !hits_on(w) then
      clear_line(w);
    else
      l.state := INVALID;
      l.pinned := false;
      undefine l.owner;
      undefine l.drop;
    end;
  end;
end;

-- Apply the state that the lookups still in the pipeline will write
procedure forward(var view: Set);
var r: ReadId;
begin
  for p: PipePlace do
    if in_pipe(p, HIT) then
      r := pipe[p];
      view[reads[r].way].queued := view[reads[r].way].queued + 1;
    elsif in_pipe(p, ALLOCATE) then
      r := pipe[p];
      alias x: reads[r]; v: view[reads[r].way] do
        v.state := PENDING;
        v.tag := x.addr;
        v.owner := r;
        v.drop := x.drop;
        v.pinned := x.pinned;
        undefine v.data_addr;
        undefine v.data_version;
      end;
    end;
  end;
end;

function lookup_view(): Set;
var view: Set;
begin
  view := lines;
  forward(view);
  return view;
end;

function holds(view: Set; a: Addr; s: LineState): boolean;
begin
  return exists w: Way do view[w].state = s & view[w].tag = a end;
end;

function pinned_ways(view: Set): PinCount;
var count: PinCount;
begin
  count := 0;
  for w: Way do
    if view[w].pinned then
      count := count + 1;
    end;
  end;
  return count;
end;

-- An invalid way without queued hits first, else an unpinned valid way without queued hits
function free_way(l: Line): boolean;
begin
  return l.state = INVALID & l.queued = 0;
end;

function victim_ok(view: Set; w: Way): boolean;
begin
  if exists v: Way do free_way(view[v]) end then
    return free_way(view[w]);
  end;
  return view[w].state = VALID & !view[w].pinned & view[w].queued = 0;
end;

function has_victim(view: Set): boolean;
begin
  return exists w: Way do victim_ok(view, w) end;
end;

-- Lookup result against the lines as the pipeline forwards them
function decide(view: Set; a: Addr; partial: boolean; allocate: boolean): Decision;
begin
  if holds(view, a, VALID) & !partial then
    return HIT;
  end;
  if allocate & !holds(view, a, VALID) & !holds(view, a, PENDING) & has_victim(view) then
    return ALLOCATE;
  end;
  return MISS;
end;

-- Lookups run in the order the reads were accepted
function next_lookup(r: ReadId): boolean;
begin
  return reads[r].phase = ACCEPTED &
    exists p: PipePlace do
      p < pipe_count & pipe[p] = r &
      forall q: PipePlace do q < p -> reads[pipe[q]].phase = DECIDED end
    end;
end;

-- Mark drop on pending lines, on allocations still in the pipeline and on lines of partial reads
-- that memory has read ahead of their lookup. The RTL drops the lines of every read still to be
-- looked up, which can only cost hits.
procedure drop_pending(a: Addr; every: boolean);
begin
  for w: Way do
    if lines[w].state = PENDING & (every | lines[w].tag = a) then
      lines[w].drop := true;
    end;
  end;
  for r: ReadId do
    if reads[r].phase = ACCEPTED & reads[r].partial & reads[r].sampled &
       (every | reads[r].addr = a) then
      reads[r].drop := true;
    end;
  end;
  for p: PipePlace do
    if in_pipe(p, ALLOCATE) then
      alias x: reads[pipe[p]] do
        if every | x.addr = a then
          x.drop := true;
        end;
      end;
    end;
  end;
end;

procedure snoop(a: Addr);
begin
  for w: Way do
    if lines[w].state = VALID & lines[w].tag = a then
      invalidate_line(w);
    end;
  end;
  drop_pending(a, false);
end;

procedure looked_up(r: ReadId; decision: Decision);
begin
  alias x: reads[r] do
    x.phase := DECIDED;
    x.decision := decision;
    x.owner := false;
    if !x.sampled then
      x.drop := false;
    end;
    undefine x.partial;
  end;
end;

startstate "reset"
begin
  for w: Way do
    clear_line(w);
  end;
  for r: ReadId do
    clear_read(r);
  end;
  undefine pipe;
  pipe_count := 0;
  for a: Addr do
    memory[a] := 0;
    coherent[a] := 0;
  end;
  undefine write;
  write.phase := NO_WRITE;
  writes := 0;
end;

-- The rob's AR is accepted. A partial read stands for a burst with a line in another set
-- that is not valid. That line may come first, so that the AR leaves before this set's line is
-- looked up.
ruleset r: ReadId; a: Addr; partial: boolean do
  rule "read accepted"
    reads[r].phase = IDLE
  ==>
  begin
    alias x: reads[r] do
      x.phase := ACCEPTED;
      x.addr := a;
      x.partial := partial;
      x.oldest := coherent[a];
      x.sampled := false;
    end;
    pipe[pipe_count] := r;
    pipe_count := pipe_count + 1;
  end;
endruleset;

-- The read's line in this set is looked up
ruleset r: ReadId; allocate: boolean do
  rule "lookup, no allocation"
    next_lookup(r) &
    decide(lookup_view(), reads[r].addr, reads[r].partial, allocate) != ALLOCATE
  ==>
  var view: Set;
  begin
    view := lookup_view();
    alias x: reads[r] do
      looked_up(r, decide(view, x.addr, x.partial, allocate));
      if x.decision = HIT then
        for w: Way do
          if view[w].state = VALID & view[w].tag = x.addr then
            x.way := w;
          end;
        end;
      end;
    end;
  end;
endruleset;

-- A line inside an enabled pin window is pinned unless all but one way are pinned
ruleset r: ReadId; pin: boolean; victim: Way do
  rule "lookup, line allocated"
    next_lookup(r) &
    decide(lookup_view(), reads[r].addr, reads[r].partial, true) = ALLOCATE &
    victim_ok(lookup_view(), victim)
  ==>
  var view: Set;
  begin
    view := lookup_view();
    looked_up(r, ALLOCATE);
    reads[r].way := victim;
    reads[r].pinned := pin & pinned_ways(view) < WAYS - 1;
  end;
endruleset;

-- The oldest lookup in the pipeline writes the line state
rule "lookup written"
  pipe_count > 0 & reads[pipe[0]].phase = DECIDED
==>
var r: ReadId;
begin
  r := pipe[0];
  alias x: reads[r] do
    if x.decision = HIT then
      alias l: lines[x.way] do
        assert l.tag = x.addr & l.state != PENDING "hit on a line that was replaced in the pipeline";
        l.queued := l.queued + 1;
      end;
      x.phase := HIT_QUEUED;
    elsif x.decision = ALLOCATE then
      alias l: lines[x.way] do
        assert l.state != PENDING & !l.pinned & l.queued = 0
          "victim is pending, pinned or has queued hits";
        undefine l;
        l.state := PENDING;
        l.tag := x.addr;
        l.owner := r;
        l.drop := x.drop;
        l.pinned := x.pinned;
        l.queued := 0;
      end;
      x.owner := true;
      x.phase := MEM_WAIT;
    else
      undefine x.way;
      x.phase := MEM_WAIT;
    end;
    undefine x.pinned;
    undefine x.drop;
  end;

  for p: PipePlace do
    if p + 1 < pipe_count then
      pipe[p] := pipe[p + 1];
    end;
  end;
  pipe_count := pipe_count - 1;
  undefine pipe[pipe_count];
end;

-- A queued hit reads its word from the data RAM and returns it to the rob
ruleset r: ReadId do
  rule "hit returned"
    reads[r].phase = HIT_QUEUED
  ==>
  begin
    alias x: reads[r]; l: lines[x.way] do
      assert l.queued > 0 "hit read without a queued-hit count";
      assert !isundefined(l.data_addr) & l.data_addr = x.addr
        "hit returns a word that another line has rewritten";
      assert l.data_version >= x.oldest "stale hit: data older than a completed write";
      l.queued := l.queued - 1;
      if l.state = INVALID & !hits_on(x.way) then
        clear_line(x.way);
      end;
    end;
    clear_read(r);
  end;
endruleset;

-- Memory reads the line at any time after the burst's lookup has decided on a miss, or before
-- the lookup when the AR left at an earlier line
ruleset r: ReadId do
  rule "memory reads the line"
    ((reads[r].phase = ACCEPTED & reads[r].partial) |
     (reads[r].phase = DECIDED & reads[r].decision != HIT) | reads[r].phase = MEM_WAIT) &
    !reads[r].sampled
  ==>
  begin
    if reads[r].phase = ACCEPTED then
      reads[r].drop := false;
    end;
    reads[r].data := memory[reads[r].addr];
    reads[r].sampled := true;
  end;
endruleset;

function fills(w: Way; r: ReadId): boolean;
begin
  return lines[w].state = PENDING & lines[w].tag = reads[r].addr & lines[w].owner = r;
end;

-- The beat is forwarded to the rob, and only the owner's beat changes its pending line. Beats
-- are taken only once the lookup is written.
ruleset r: ReadId; slverr: boolean do
  rule "memory beat"
    reads[r].phase = MEM_WAIT & reads[r].sampled
  ==>
  var found: boolean;
  begin
    found := false;
    alias x: reads[r] do
      for w: Way do
        if fills(w, r) then
          assert lines[w].owner = r "a beat of another read changes a pending line";
          found := true;
          if slverr | lines[w].drop then
            invalidate_line(w);
          else
            lines[w].state := VALID;
            undefine lines[w].owner;
            undefine lines[w].drop;
            lines[w].data_addr := x.addr;
            lines[w].data_version := x.data;
          end;
        end;
      end;
      assert found = x.owner "the owner's pending line is gone when its beat arrives";
    end;
    clear_read(r);
  end;
endruleset;

-- The write port issues a burst, one at a time in the model
ruleset a: Addr; snooped: boolean do
  rule "write issued"
    write.phase = NO_WRITE & writes < WRITES
  ==>
  begin
    write.phase := ISSUED;
    write.addr := a;
    write.snooped := snooped;
    writes := writes + 1;
  end;
endruleset;

rule "write lands in memory"
  write.phase = ISSUED
==>
begin
  memory[write.addr] := memory[write.addr] + 1;
  write.phase := LANDED;
end;

-- The block's own writes are snooped at the write response, before it passes on
rule "write response snooped"
  write.phase = LANDED & write.snooped
==>
begin
  snoop(write.addr);
  write.phase := SNOOPED;
end;

-- Writes of other masters complete without a snoop
rule "write response passes on"
  write.phase = SNOOPED | (write.phase = LANDED & !write.snooped)
==>
begin
  if write.snooped then
    coherent[write.addr] := memory[write.addr];
  end;
  undefine write;
  write.phase := NO_WRITE;
end;

-- Software invalidates after writes of other masters
rule "invalidate command"
  true
==>
begin
  for w: Way do
    if lines[w].state = VALID then
      invalidate_line(w);
    end;
  end;
  for a: Addr do
    drop_pending(a, true);
    coherent[a] := memory[a];
  end;
end;

rule "unpin command"
  true
==>
begin
  for w: Way do
    lines[w].pinned := false;
  end;
  for p: PipePlace do
    if in_pipe(p, ALLOCATE) then
      reads[pipe[p]].pinned := false;
    end;
  end;
end;

-- Checks

function hits_waiting(w: Way): HitCount;
var count: HitCount;
begin
  count := 0;
  for r: ReadId do
    if reads[r].phase = HIT_QUEUED & reads[r].way = w then
      count := count + 1;
    end;
  end;
  return count;
end;

invariant "a line is held by one way at most"
  forall v: Way do forall w: Way do
    (v != w & lines[v].state != INVALID & lines[w].state != INVALID) -> lines[v].tag != lines[w].tag
  end end;

invariant "all but one way at most are pinned, and only valid or pending lines"
  pinned_ways(lines) < WAYS &
  forall w: Way do lines[w].pinned -> lines[w].state != INVALID end;

invariant "a pending line waits for its owner's beat"
  forall w: Way do
    lines[w].state = PENDING ->
      (reads[lines[w].owner].phase = MEM_WAIT & reads[lines[w].owner].owner &
       reads[lines[w].owner].way = w & reads[lines[w].owner].addr = lines[w].tag)
  end;

invariant "queued-hit counts match the hits that wait"
  forall w: Way do
    lines[w].queued = hits_waiting(w)
  end;

invariant "a valid line holds its own data, no older than a completed write"
  forall w: Way do
    lines[w].state = VALID ->
      (lines[w].data_addr = lines[w].tag & lines[w].data_version >= coherent[lines[w].tag])
  end;

-- Reach the cases that the checks are about

cover "a hit waits on a line that a snoop or invalidate removed"
  exists r: ReadId do
    reads[r].phase = HIT_QUEUED & lines[reads[r].way].state = INVALID
  end;

cover "two hits queued on one way"
  exists w: Way do lines[w].queued = READS end;

cover "an allocation in the lookup pipeline marked drop after its memory read"
  exists r: ReadId do
    reads[r].phase = DECIDED & reads[r].decision = ALLOCATE & reads[r].drop &
    reads[r].sampled & reads[r].data < memory[reads[r].addr]
  end;

cover "a partial read's line snooped before its lookup, after memory read it"
  exists r: ReadId do
    reads[r].phase = ACCEPTED & reads[r].sampled & reads[r].drop &
    reads[r].data < memory[reads[r].addr]
  end;

cover "a dropped line's beat carries data older than memory"
  exists w: Way do
    lines[w].state = PENDING & lines[w].drop &
    reads[lines[w].owner].sampled &
    reads[lines[w].owner].data < memory[lines[w].tag]
  end;

cover "a hit and an allocation of the set in the pipeline at once"
  pipe_count = READS &
  reads[pipe[0]].phase = DECIDED & reads[pipe[1]].phase = DECIDED &
  reads[pipe[0]].decision != reads[pipe[1]].decision &
  reads[pipe[0]].decision != MISS & reads[pipe[1]].decision != MISS;

cover "a miss on a line that another read owns"
  exists r: ReadId do
    reads[r].phase = MEM_WAIT & !reads[r].owner &
    exists w: Way do lines[w].state = PENDING & lines[w].tag = reads[r].addr end
  end;

cover "a valid way replaced"
  exists r: ReadId do
    reads[r].phase = DECIDED & reads[r].decision = ALLOCATE &
    lines[reads[r].way].state = VALID
  end;

cover "a pinned way and a pending way leave no victim"
  !has_victim(lines) & pinned_ways(lines) = WAYS - 1;

liveness "every read and write completes"
  write.phase = NO_WRITE & forall r: ReadId do reads[r].phase = IDLE end;
