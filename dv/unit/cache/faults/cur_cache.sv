// Behavioural hot-row cache with deliberate test bugs

// This model stands in for the RTL in dv/unit/cache/faults/run.sh only. It is untimed beyond one
// line a cycle, sends a miss at its first line that is not valid and holds its beats until its
// lookup is over, gives memory beats the R path first as the RTL does, and is never synthesized or
// part of a build. Each FAULT_ define is a deliberate test bug, planted only to show that the
// scenarios of the cache unit testbench can fail. None describes a fault of the RTL. The bugs:
//   FAULT_QUEUED         a valid way with hits waiting to read it can be a victim
//   FAULT_INVALID_REUSE  an invalid way with hits waiting to read it is reused
//   FAULT_PENDING_VICTIM a pending way can be a victim
//   FAULT_LATE_HIT       a hit's pseudo-LRU update and wait count reach later lookups late
//   FAULT_PIPELINE       snoops and invalidates skip allocations for six cycles
//   FAULT_LOOKUP_DROP    snoops and invalidates skip lines that a read has not yet looked up
//   FAULT_NO_HOLD        memory beats are taken while their read is still being looked up
//   FAULT_DROP           the owner's fill of a dropped line validates it
//   FAULT_PIN_LIMIT      all four ways of a set can be pinned
//   FAULT_SNOOP_VALID    a snoop leaves valid lines valid
//   FAULT_OWNER          a fill is keyed on the line, so any read's beat changes a pending line
//   FAULT_FORWARD        an allocation is not seen by lookups for three cycles
//   FAULT_SNOOP_PENDING  a snoop leaves pending lines undropped
//   FAULT_SLOW_SNOOP     a snoop takes two cycles a line
//   FAULT_INVALIDATE     the invalidate command does nothing
//   FAULT_UNPIN          the unpin command does nothing
//   FAULT_CLEAR          the clear command does nothing
//   FAULT_HITS           HITS counts hit reads, not beats
//   FAULT_DISABLE        reads are looked up while the cache is disabled
//   FAULT_NOALLOC        the allocate side bit is ignored
//   FAULT_PIN            pinned ways may be replaced
//   FAULT_NOWRAP         pin windows end at the top of the address space
//   FAULT_ERROR          the owner's error beat validates its line
//   FAULT_RESET          reset leaves the line state
//   FAULT_PRIORITY       hit beats always win the R path
//   FAULT_TAG            tags keep only 40 bits of the line address

module cur_cache #(
    parameter cur_pkg::cfg_t Cfg       = cur_pkg::CfgDefault,
    parameter int unsigned   Port      = 0,
    parameter type           axi_req_t = cur_pkg::row_axi_req_t,
    parameter type           axi_rsp_t = cur_pkg::row_axi_rsp_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  axi_req_t             rob_req_i,
    input  cur_pkg::cache_ar_t   rob_ar_side_i,
    output axi_rsp_t             rob_rsp_o,
    output axi_req_t             mem_req_o,
    input  axi_rsp_t             mem_rsp_i,
    input  cur_pkg::cache_ctrl_t ctrl_i,
    input  cur_pkg::cache_cmd_t  cmd_i,
    output cur_pkg::cache_cnt_t  cnt_o,
    input  logic                 snoop_valid_i,
    output logic                 snoop_ready_o,
    input  cur_pkg::snoop_t      snoop_i
);

  import cur_pkg::*;

  localparam int Sets = Cfg.cache_lines / CacheWays;
  localparam int LineAddrW = AddrW - 6;

  // Memory beats go first; a hit beat takes the R path once it has waited this many cycles
`ifdef HIT_WAIT
  localparam int HitWait = `HIT_WAIT;
`else
  localparam int HitWait = 24;
`endif

  // Read waiting for its lookup
  typedef struct {
    row_ar_t   ar;
    cache_ar_t side;
    int        left;
    bit        sent;
    bit [63:0] snooped;
  } lookup_t;

  // Hit beat waiting for its data read
  typedef struct {
    int id;
    int set;
    int way;
    bit last;
  } hit_t;

  // Hit whose pseudo-LRU update and wait count are late
  typedef struct {
    int set;
    int way;
    int delay;
  } late_hit_t;

  // Allocation on its way to the line state
  typedef struct {
    int              set;
    int              way;
    longint unsigned tag;
    int              id;
    bit              pin;
    bit              drop;
    int              delay;
  } alloc_t;

  // Line state
  bit                  valid     [Sets][CacheWays];
  bit                  pending   [Sets][CacheWays];
  bit                  drop      [Sets][CacheWays];
  bit                  pinned    [Sets][CacheWays];
  bit                  reserved  [Sets][CacheWays];
  longint unsigned     tag       [Sets][CacheWays];
  int                  owner     [Sets][CacheWays];
  int                  waiting   [Sets][CacheWays];
  logic [RowDataW-1:0] data      [Sets][CacheWays];

  // Pseudo-LRU bits: [2] root, 1 points to ways 2 and 3; [1] 1 points to way 1; [0] to way 3
  bit [2:0]            plru      [Sets];
  int                  immune    [Sets][CacheWays];

  lookup_t             lookups   [$];
  hit_t                hits      [$];
  row_ar_t             misses    [$];
  alloc_t              delayed   [$];
  late_hit_t           late_hits [$];
  longint unsigned     next_line [int][$];
  int                  snoop_left;
  bit                  snoop_busy;
  int                  hit_wait;
  cache_cnt_t          counters;
  int                  update;

  assign cnt_o = counters;
  assign snoop_ready_o = snoop_busy && snoop_left == 0;

  // Drive both buses; update is read so that the block wakes when the queues change, since a
  // queue's size does not wake an always block in every simulator
  always @* begin
    bit held;
    held = 1'b0;
`ifndef FAULT_NO_HOLD
    foreach (lookups[k]) begin
      if (mem_rsp_i.r_valid && lookups[k].sent && lookups[k].ar.id == mem_rsp_i.r.id) held = 1'b1;
    end
`endif
    rob_rsp_o = '0;
    mem_req_o = '0;
    rob_rsp_o.ar_ready = update >= 0 && lookups.size() < 2;
    mem_req_o.ar_valid = misses.size() != 0;
    if (misses.size() != 0) mem_req_o.ar = misses[0];
`ifdef FAULT_PRIORITY
    if (hits.size() != 0) begin
`else
    if (hits.size() != 0 && (hit_wait >= HitWait || !mem_rsp_i.r_valid || held)) begin
`endif
      rob_rsp_o.r_valid = 1'b1;
      rob_rsp_o.r.id = RowIdW'(hits[0].id);
      rob_rsp_o.r.data = data[hits[0].set][hits[0].way];
      rob_rsp_o.r.resp = AxiRespOkay;
      rob_rsp_o.r.last = hits[0].last;
    end else if (!held) begin
      mem_req_o.r_ready = 1'b1;
      rob_rsp_o.r_valid = mem_rsp_i.r_valid;
      rob_rsp_o.r = mem_rsp_i.r;
    end
    if (!rst_ni) begin
      rob_rsp_o = '0;
      mem_req_o = '0;
    end
  end

  function automatic bit in_window(longint unsigned line);
    for (int w = 0; w < PinWindows; w++) begin
`ifdef FAULT_NOWRAP
      if (ctrl_i.pin[w].enable && line >= ctrl_i.pin[w].base
          && line < ctrl_i.pin[w].base + ctrl_i.pin[w].lines) return 1'b1;
`else
      if (ctrl_i.pin[w].enable
          && LineAddrW'(line - ctrl_i.pin[w].base) < ctrl_i.pin[w].lines) return 1'b1;
`endif
    end
    return 1'b0;
  endfunction

  // Way holding a line as valid or pending, or -1
  function automatic int find(int set, longint unsigned line);
    for (int w = 0; w < CacheWays; w++) begin
`ifdef FAULT_TAG
      if ((valid[set][w] || pending[set][w]) && tag[set][w][39:0] == line[39:0]) return w;
`else
      if ((valid[set][w] || pending[set][w]) && tag[set][w] == line) return w;
`endif
    end
    return -1;
  endfunction

  function automatic bit candidate(int set, int w);
`ifdef FAULT_PENDING_VICTIM
    return (valid[set][w] || pending[set][w]) && !reserved[set][w]
`else
    return valid[set][w] && !pending[set][w] && !reserved[set][w]
`endif
`ifndef FAULT_QUEUED
        && waiting[set][w] == 0
`endif
`ifndef FAULT_PIN
        && !pinned[set][w]
`endif
        ;
  endfunction

  function automatic void touch(int set, int w);
    if (w < 2) begin
      plru[set][2] = 1'b1;
      plru[set][1] = w == 0;
    end else begin
      plru[set][2] = 1'b0;
      plru[set][0] = w == 2;
    end
  endfunction

  // Lowest invalid way with no hit waiting, else the pseudo-LRU candidate, else -1
  function automatic int victim(int set);
    int pair;
    int w;
    for (w = 0; w < CacheWays; w++) begin
      if (!valid[set][w] && !pending[set][w] && !reserved[set][w]
`ifndef FAULT_INVALID_REUSE
          && waiting[set][w] == 0
`endif
          ) return w;
    end
    pair = plru[set][2];
    if (!candidate(set, 2 * pair) && !candidate(set, 2 * pair + 1)) pair = 1 - pair;
    w = 2 * pair + (pair ? plru[set][0] : plru[set][1]);
    if (!candidate(set, w)) w = w ^ 1;
    return candidate(set, w) ? w : -1;
  endfunction

  function automatic void apply_alloc(alloc_t a);
    valid[a.set][a.way] = 1'b0;
    pending[a.set][a.way] = 1'b1;
    drop[a.set][a.way] = a.drop;
    reserved[a.set][a.way] = 1'b0;
    tag[a.set][a.way] = a.tag;
    owner[a.set][a.way] = a.id;
    pinned[a.set][a.way] = a.pin;
    touch(a.set, a.way);
`ifdef FAULT_PIPELINE
    immune[a.set][a.way] = 6;
`endif
  endfunction

  // Look a read up at once, after one cycle a line
  function automatic void look_up(lookup_t read);
    bit hit;
`ifdef FAULT_DISABLE
    if (!read.side.lookup) begin
`else
    if (!ctrl_i.enable || !read.side.lookup) begin
`endif
      if (!read.sent) misses.push_back(read.ar);
      return;
    end
    counters.lookups += read.ar.len + 1;
    hit = 1'b1;
    for (int k = 0; k <= read.ar.len; k++) begin
      longint unsigned line;
      int              w;
      line = (read.ar.addr >> 6) + k;
      w = find(line % Sets, line);
      if (w < 0 || !valid[line%Sets][w]) hit = 1'b0;
`ifndef FAULT_LATE_HIT
      if (w >= 0) touch(line % Sets, w);
`endif
    end
    if (read.sent) hit = 1'b0;
    if (hit) begin
`ifdef FAULT_HITS
      counters.hits++;
`endif
      for (int k = 0; k <= read.ar.len; k++) begin
        longint unsigned line;
        hit_t            beat;
        line = (read.ar.addr >> 6) + k;
        beat.id = read.ar.id;
        beat.set = line % Sets;
        beat.way = find(beat.set, line);
        beat.last = k == read.ar.len;
`ifdef FAULT_LATE_HIT
        late_hits.push_back('{beat.set, beat.way, 3});
`else
        waiting[beat.set][beat.way]++;
`endif
        hits.push_back(beat);
      end
      return;
    end
    for (int k = 0; k <= read.ar.len; k++) begin
      longint unsigned line;
      int              set;
      int              w;
      int              pins;
      alloc_t          a;
      line = (read.ar.addr >> 6) + k;
      set  = line % Sets;
`ifdef FAULT_NOALLOC
      if (find(set, line) >= 0) continue;
`else
      if (find(set, line) >= 0 || !read.side.alloc) continue;
`endif
      w = victim(set);
      if (w < 0) continue;
      pins = 0;
      for (int v = 0; v < CacheWays; v++) begin
        pins += pinned[set][v] && (valid[set][v] || pending[set][v]) && v != w;
      end
      a.set = set;
      a.way = w;
      a.tag = line;
      a.id  = read.ar.id;
      a.drop = read.snooped[k];
`ifdef FAULT_PIN_LIMIT
      a.pin = in_window(line);
`else
      a.pin = in_window(line) && pins < 3;
      if (in_window(line) && pins >= 3) counters.pin_overflows++;
`endif
`ifdef FAULT_FORWARD
      reserved[set][w] = 1'b1;
      valid[set][w] = 1'b0;
      a.delay = 3;
      delayed.push_back(a);
`else
      apply_alloc(a);
`endif
    end
    if (!read.sent) misses.push_back(read.ar);
  endfunction

  // Apply a memory beat to its pending line
  function automatic void fill(row_r_t beat);
    longint unsigned line;
    int              set;
    line = next_line[beat.id][0];
    next_line[beat.id][0]++;
    if (beat.last) void'(next_line[beat.id].pop_front());
    set = line % Sets;
    for (int w = 0; w < CacheWays; w++) begin
`ifdef FAULT_OWNER
      if (pending[set][w] && tag[set][w] == line) begin
`else
      if (pending[set][w] && tag[set][w] == line && owner[set][w] == beat.id) begin
`endif
        pending[set][w] = 1'b0;
`ifdef FAULT_ERROR
        if (!drop[set][w]) begin
`elsif FAULT_DROP
        if (beat.resp == AxiRespOkay) begin
`else
        if (beat.resp == AxiRespOkay && !drop[set][w]) begin
`endif
          valid[set][w] = 1'b1;
          data[set][w]  = beat.data;
        end
        break;
      end
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
`ifndef FAULT_RESET
      foreach (valid[s, w]) begin
        valid[s][w] = 1'b0;
        pending[s][w] = 1'b0;
        pinned[s][w] = 1'b0;
        reserved[s][w] = 1'b0;
        waiting[s][w] = 0;
        immune[s][w] = 0;
      end
`endif
      late_hits.delete();
      lookups.delete();
      hits.delete();
      misses.delete();
      delayed.delete();
      next_line.delete();
      snoop_busy = 1'b0;
      snoop_left = 0;
      counters = '0;
      hit_wait = 0;
      update <= 0;
    end else begin

      // Return a hit beat or pass a memory beat
      if (rob_rsp_o.r_valid && !mem_req_o.r_ready) begin
        hit_t beat;
        beat = hits.pop_front();
        waiting[beat.set][beat.way]--;
`ifndef FAULT_HITS
        counters.hits++;
`endif
        hit_wait = 0;
      end else if (mem_rsp_i.r_valid && mem_req_o.r_ready) begin
        fill(mem_rsp_i.r);
        if (hits.size() != 0) hit_wait++;
      end

      // Send a miss
      if (mem_req_o.ar_valid && mem_rsp_i.ar_ready) begin
        next_line[misses[0].id].push_back(misses[0].addr >> 6);
        void'(misses.pop_front());
      end

      // Apply late allocations
      for (int k = delayed.size() - 1; k >= 0; k--) begin
        delayed[k].delay = delayed[k].delay - 1;
        if (delayed[k].delay <= 0) begin
          apply_alloc(delayed[k]);
          delayed.delete(k);
        end
      end

      // Apply late hits and age the allocations that snoops skip
      for (int k = late_hits.size() - 1; k >= 0; k--) begin
        late_hits[k].delay = late_hits[k].delay - 1;
        if (late_hits[k].delay <= 0) begin
          waiting[late_hits[k].set][late_hits[k].way]++;
          touch(late_hits[k].set, late_hits[k].way);
          late_hits.delete(k);
        end
      end
      foreach (immune[s, w]) if (immune[s][w] > 0) immune[s][w]--;

      // Snoop a written burst at once when its time is up
      if (snoop_busy && snoop_left == 0) begin
        for (int k = 0; k <= snoop_i.len; k++) begin
          longint unsigned line;
          int              w;
          line = snoop_i.line + k;
`ifndef FAULT_LOOKUP_DROP
          foreach (lookups[r]) begin
            longint unsigned first;
            first = lookups[r].ar.addr >> 6;
            if (line >= first && line <= first + lookups[r].ar.len) lookups[r].snooped[line-first] = 1'b1;
          end
`endif
          w = find(line % Sets, line);
          if (w >= 0 && immune[line%Sets][w] == 0) begin
`ifndef FAULT_SNOOP_VALID
            valid[line%Sets][w] = 1'b0;
`endif
`ifndef FAULT_SNOOP_PENDING
            if (pending[line%Sets][w]) drop[line%Sets][w] = 1'b1;
`endif
          end
        end
        snoop_busy = 1'b0;
      end else if (snoop_busy) begin
        snoop_left--;
      end else if (snoop_valid_i) begin
        snoop_busy = 1'b1;
`ifdef FAULT_SLOW_SNOOP
        snoop_left = 2 * (snoop_i.len + 1);
`else
        snoop_left = snoop_i.len + 1;
`endif
      end

      // Send a miss at its first line that is not valid
      if (lookups.size() != 0 && !lookups[0].sent && ctrl_i.enable && lookups[0].side.lookup) begin
        longint unsigned line;
        int              w;
        line = (lookups[0].ar.addr >> 6) + lookups[0].ar.len + 1 - lookups[0].left;
        w = find(line % Sets, line);
        if (w < 0 || !valid[line%Sets][w]) begin
          lookups[0].sent = 1'b1;
          misses.push_back(lookups[0].ar);
        end
      end

      // Look up the oldest read when its lines have taken their cycles
      if (lookups.size() != 0) lookups[0].left = lookups[0].left - 1;
      if (lookups.size() != 0 && lookups[0].left <= 0) look_up(lookups.pop_front());

      // Accept a read
      if (rob_req_i.ar_valid && rob_rsp_o.ar_ready) begin
        lookup_t read;
        read.ar = rob_req_i.ar;
        read.side = rob_ar_side_i;
        read.left = rob_req_i.ar.len + 1;
        read.sent = 1'b0;
        read.snooped = '0;
        lookups.push_back(read);
      end

      // Commands
`ifndef FAULT_INVALIDATE
      if (cmd_i.invalidate) begin
        foreach (valid[s, w]) begin
          if (immune[s][w] == 0) begin
            valid[s][w] = 1'b0;
            if (pending[s][w]) drop[s][w] = 1'b1;
          end
        end
`ifndef FAULT_LOOKUP_DROP
        foreach (lookups[r]) lookups[r].snooped = '1;
`endif
      end
`endif
`ifndef FAULT_UNPIN
      if (cmd_i.unpin) foreach (pinned[s, w]) pinned[s][w] = 1'b0;
`endif
`ifndef FAULT_CLEAR
      if (cmd_i.clear) counters = '0;
`endif
      update <= update + 1;
    end
  end

endmodule
