// Hot-row cache lookup pipeline

module cur_cache_lookup #(
    parameter cur_pkg::cfg_t Cfg        = cur_pkg::CfgDefault,
    parameter int unsigned   HitDepth   = 64,
    parameter int unsigned   ArDepth    = 8,
    parameter int unsigned   SetW       = $clog2(Cfg.cache_lines / cur_pkg::CacheWays),
    parameter int unsigned   LineAddrW  = cur_pkg::AddrW - 6,
    parameter int unsigned   BurstLines = 64,
    parameter int unsigned   RecordW    = 1 + SetW + 3 * BurstLines,
    parameter int unsigned   CountW     = $clog2(BurstLines + 1)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // reads from the reorder buffer
    input  logic                                       ar_valid_i,
    output logic                                       ar_ready_o,
    input  cur_pkg::row_ar_t                           ar_i,
    input  cur_pkg::cache_ar_t                         side_i,
    // reads to memory
    output logic                                       mem_ar_valid_o,
    input  logic                                       mem_ar_ready_i,
    output cur_pkg::row_ar_t                           mem_ar_o,
    // register block
    input  cur_pkg::cache_ctrl_t                       ctrl_i,
    input  logic                                       invalidate_i,
    input  logic                                       unpin_i,
    // line state of one set
    output logic                 [           SetW-1:0] read_set_o,
    input  logic                 [                3:0] read_valid_i,
    input  logic                 [                3:0] read_pending_i,
    input  logic                 [                3:0] read_pinned_i,
    input  logic                 [                3:0] read_busy_i,
    input  logic                 [                2:0] read_lru_i,
    // commit of one line
    output logic                                       commit_o,
    output logic                 [           SetW-1:0] commit_set_o,
    output logic                 [      LineAddrW-1:0] commit_line_o,
    output logic                                       alloc_o,
    output logic                 [                1:0] alloc_way_o,
    output logic                                       alloc_drop_o,
    output logic                                       alloc_pin_o,
    output logic                 [cur_pkg::RowIdW-1:0] alloc_id_o,
    output logic                                       hit_o,
    output logic                 [                1:0] hit_way_o,
    output logic                                       lru_write_o,
    output logic                 [                2:0] lru_o,
    // allocations of the last two commits, for the snoop
    output logic                                       recent_alloc_o    [2],
    output logic                 [                1:0] recent_way_o      [2],
    output logic                 [      LineAddrW-1:0] recent_line_o,
    // line of the snoop that is applied in the next cycle
    input  logic                                       snoop_next_valid_i,
    input  logic                 [      LineAddrW-1:0] snoop_next_line_i,
    // queued hits
    output logic                                       entry_push_o,
    output logic                 [           SetW-1:0] entry_set_o,
    output logic                 [                1:0] entry_way_o,
    output logic                 [cur_pkg::RowIdW-1:0] entry_id_o,
    output logic                                       entry_last_o,
    output logic                                       decision_push_o,
    output logic                                       decision_miss_o,
    output logic                 [         CountW-1:0] decision_count_o,
    input  logic                                       entry_done_i,
    // record of a read sent to memory, for its beats
    output logic                                       record_open_o,
    output logic                                       record_write_o,
    output logic                 [cur_pkg::RowIdW-1:0] record_id_o,
    output logic                 [        RecordW-1:0] record_o,
    // counter events
    output logic                                       lookup_o,
    output logic                                       pin_overflow_o
);

  import cur_pkg::*;

  localparam int unsigned TagW = LineAddrW - SetW;
  localparam int unsigned CreditW = $clog2(HitDepth + 1);
  localparam int unsigned InflightW = $clog2(ArDepth + 1);
  localparam int unsigned BeatW = $clog2(BurstLines);
  localparam int unsigned Ahead = 3;

  typedef struct packed {
    row_ar_t ar;
    logic    lookup;
  } burst_t;

  // Lines a pipeline stage holds
  typedef struct packed {
    logic                 valid;
    logic                 lookup;
    logic [LineAddrW-1:0] line;
    logic [BeatW-1:0]     beat;
    logic                 last;
    logic [RowIdW-1:0]    id;
    logic                 alloc;
    logic                 drop;
  } item_t;

  // Commits of the last cycles
  typedef struct packed {
    logic                 alloc;
    logic [1:0]           way;
    logic                 pin;
    logic                 hit;
    logic [1:0]           hit_way;
    logic                 lru_write;
    logic [2:0]           lru;
    logic [LineAddrW-1:0] line;
  } commit_t;

  // Pick a victim among candidate ways by the tree, turning away from an empty subtree
  function automatic logic [1:0] plru_pick(logic [3:0] candidate, logic [2:0] lru);
    logic upper;
    logic low_bit;
    upper = lru[2] ? (candidate[3] || candidate[2]) : !(candidate[1] || candidate[0]);
    if (upper) begin
      low_bit = lru[1] ? candidate[3] : !candidate[2];
    end else begin
      low_bit = lru[0] ? candidate[1] : !candidate[0];
    end
    return {upper, low_bit};
  endfunction

  // Point the tree away from a way just used
  function automatic logic [2:0] plru_touch(logic [2:0] lru, logic [1:0] way);
    logic [2:0] next;
    next    = lru;
    next[2] = !way[1];
    if (way[1]) begin
      next[1] = !way[0];
    end else begin
      next[0] = !way[0];
    end
    return next;
  endfunction

  // Lowest way of a mask
  function automatic logic [1:0] first_way(logic [3:0] ways);
    for (int w = 0; w < 4; w++) begin
      if (ways[w]) return 2'(w);
    end
    return 2'd0;
  endfunction

  // Credits of the hit queue and reads in flight. A burst holds at most 63 undecided entries, so
  // the 64 credits always leave room for its last line and the queue cannot lock up.
  logic [  CreditW-1:0] credits_q;
  logic [InflightW-1:0] inflight_q;
  logic                 credit_ok;
  logic                 ar_room;

  assign credit_ok = credits_q != '0;
  assign ar_room   = inflight_q < InflightW'(ArDepth);

  // Burst sequencer
  logic                  seq_valid_q;
  logic [ LineAddrW-1:0] seq_line_q;
  logic [     BeatW-1:0] seq_beat_q;
  logic [     BeatW-1:0] seq_len_q;
  logic [    RowIdW-1:0] seq_id_q;
  logic                  seq_lookup_q;
  logic                  seq_alloc_q;
  logic [BurstLines-1:0] seq_snooped_q;
  logic                  seq_drop_all_q;
  logic                  seq_last;
  logic                  emit;
  logic                  accept;

  assign seq_last   = !seq_lookup_q || (seq_beat_q == seq_len_q);
  assign emit       = seq_valid_q && credit_ok;
  assign ar_ready_o = rst_ni && ar_room && (!seq_valid_q || (emit && seq_last));
  assign accept     = ar_valid_i && ar_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_valid_q    <= 1'b0;
      seq_line_q     <= '0;
      seq_beat_q     <= '0;
      seq_len_q      <= '0;
      seq_id_q       <= '0;
      seq_lookup_q   <= 1'b0;
      seq_alloc_q    <= 1'b0;
      seq_snooped_q  <= '0;
      seq_drop_all_q <= 1'b0;
    end else begin
      if (accept) begin
        seq_valid_q    <= 1'b1;
        seq_line_q     <= ar_i.addr[AddrW-1:6];
        seq_beat_q     <= '0;
        seq_len_q      <= ar_i.len[BeatW-1:0];
        seq_id_q       <= ar_i.id;
        seq_lookup_q   <= ctrl_i.enable && side_i.lookup;
        seq_alloc_q    <= side_i.alloc;
        seq_snooped_q  <= '0;
        seq_drop_all_q <= 1'b0;
      end else begin
        if (emit && seq_last) begin
          seq_valid_q <= 1'b0;
        end else if (emit) begin
          seq_beat_q            <= seq_beat_q + 1'b1;
          seq_line_q[BeatW-1:0] <= seq_line_q[BeatW-1:0] + 1'b1;
        end

        // Mark lines of the burst that a snoop or an invalidate reaches before their lookup
        if (snoop_next_valid_i && snoop_next_line_i[LineAddrW-1:BeatW] == seq_line_q[LineAddrW-1:BeatW])
        begin
          seq_snooped_q[snoop_next_line_i[BeatW-1:0]] <= 1'b1;
        end
        if (invalidate_i) begin
          seq_drop_all_q <= 1'b1;
        end
      end
    end
  end

  // Bursts in lookup order
  burst_t burst_in;
  burst_t burst_head;
  logic   burst_pop;
  logic   burst_in_ready;
  logic   burst_head_valid;

  assign burst_in.ar     = ar_i;
  assign burst_in.lookup = ctrl_i.enable && side_i.lookup;

  cur_fifo #(
      .data_t(burst_t),
      .Depth (ArDepth)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept),
      .in_ready_o (burst_in_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_head_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Leave the fill level open because the reads in flight are counted here
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Stage 0: emit one line, read its tags
  item_t           l0_q;
  item_t           l1_q;
  item_t           l2_q;
  item_t           l3_q;
  item_t           emitted;
  logic  [Ahead:1] snoop_hits_stage;

  always_comb begin
    emitted = '0;
    emitted.valid = emit;
    emitted.lookup = seq_lookup_q;
    emitted.line = seq_line_q;
    emitted.beat = seq_beat_q;
    emitted.last = seq_last;
    emitted.id = seq_id_q;
    emitted.alloc = seq_alloc_q;
    emitted.drop   = seq_snooped_q[seq_line_q[BeatW-1:0]] || seq_drop_all_q || invalidate_i ||
        (snoop_next_valid_i && snoop_next_line_i == seq_line_q);
  end

  // Compare the line about to be snooped with each line in flight
  assign snoop_hits_stage[1] = snoop_next_valid_i && snoop_next_line_i == l0_q.line;
  assign snoop_hits_stage[2] = snoop_next_valid_i && snoop_next_line_i == l1_q.line;
  assign snoop_hits_stage[3] = snoop_next_valid_i && snoop_next_line_i == l2_q.line;

  // Compare each new line with the three ahead of it, whose commits its tag read misses
  logic  [Ahead:1] l0_same_line;
  logic  [Ahead:1] l0_same_set;
  logic  [Ahead:1] l1_same_line_q;
  logic  [Ahead:1] l1_same_set_q;
  logic  [Ahead:1] l2_same_line_q;
  logic  [Ahead:1] l2_same_set_q;
  logic            l3_same_line_q;
  logic            l3_same_set_q;
  item_t           ahead          [Ahead:1];

  assign ahead[1] = l1_q;
  assign ahead[2] = l2_q;
  assign ahead[3] = l3_q;

  always_comb begin
    for (int j = 1; j <= Ahead; j++) begin
      l0_same_set[j]  = ahead[j].valid && ahead[j].lookup &&
          ahead[j].line[SetW-1:0] == l0_q.line[SetW-1:0];
      l0_same_line[j] = l0_same_set[j] && ahead[j].line[LineAddrW-1:SetW] == l0_q.line[LineAddrW-1:SetW];
    end
  end

  // Pin windows, started on the line before it enters stage 0
  logic l2_in_window;
  logic l3_in_window;

  cur_cache_pin #(
      .LineAddrW(LineAddrW)
  ) u_pin (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pin_i      (ctrl_i.pin),
      .line_i     (seq_line_q),
      .in_window_o(l2_in_window)
  );

  // Tags of the lookup copy
  logic    [3:0][TagW-1:0] tags;
  commit_t                 hist_q   [2];
  logic                    do_alloc;
  logic    [1:0]           victim;

  for (genvar w = 0; w < CacheWays; w++) begin : g_tags
    cur_ram_1r1w #(
        .Words(1 << SetW),
        .Width(TagW)
    ) u_tag_ram (
        .clk_i       (clk_i),
        .write_i     (do_alloc && victim == 2'(w)),
        .write_addr_i(l3_q.line[SetW-1:0]),
        .wdata_i     (l3_q.line[LineAddrW-1:SetW]),
        .read_i      (l0_q.valid && l0_q.lookup),
        .read_addr_i (l0_q.line[SetW-1:0]),
        .rdata_o     (tags[w])
    );
  end

  // Stage 1: compare tags
  logic [3:0] l1_raw_match;
  logic [3:0] l2_raw_match_q;

  always_comb begin
    for (int w = 0; w < CacheWays; w++) begin
      l1_raw_match[w] = tags[w] == l1_q.line[LineAddrW-1:SetW];
    end
  end

  // Stage 2: read the line state, take in the commits of two and three cycles back
  logic [3:0] l2_match;
  logic [3:0] l3_match_q;
  logic [3:0] l3_valid_q;
  logic [3:0] l3_pending_q;
  logic [3:0] l3_pinned_q;
  logic [3:0] l3_busy_q;
  logic [2:0] l3_lru_q;
  logic       invalidate_q;
  logic       unpin_q;

  assign read_set_o = l2_q.line[SetW-1:0];

  always_comb begin
    for (int w = 0; w < CacheWays; w++) begin
      if (l2_same_set_q[2] && hist_q[0].alloc && hist_q[0].way == 2'(w)) begin
        l2_match[w] = l2_same_line_q[2];
      end else if (l2_same_set_q[3] && hist_q[1].alloc && hist_q[1].way == 2'(w)) begin
        l2_match[w] = l2_same_line_q[3];
      end else begin
        l2_match[w] = l2_raw_match_q[w];
      end
    end
  end

  // Advance the stages; the pipeline never stalls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l0_q         <= '0;
      l1_q         <= '0;
      l2_q         <= '0;
      l3_q         <= '0;
      invalidate_q <= 1'b0;
      unpin_q      <= 1'b0;
    end else begin
      l0_q         <= emitted;
      l1_q         <= l0_q;
      l2_q         <= l1_q;
      l3_q         <= l2_q;
      l1_q.drop    <= l0_q.drop || invalidate_i || snoop_hits_stage[1];
      l2_q.drop    <= l1_q.drop || invalidate_i || snoop_hits_stage[2];
      l3_q.drop    <= l2_q.drop || invalidate_i || snoop_hits_stage[3];
      invalidate_q <= invalidate_i;
      unpin_q      <= unpin_i;
    end
  end

  always_ff @(posedge clk_i) begin
    l1_same_line_q <= l0_same_line;
    l1_same_set_q  <= l0_same_set;
    l2_same_line_q <= l1_same_line_q;
    l2_same_set_q  <= l1_same_set_q;
    l3_same_line_q <= l2_same_line_q[1];
    l3_same_set_q  <= l2_same_set_q[1];
    l2_raw_match_q <= l1_raw_match;
    l3_match_q     <= l2_match;
    l3_in_window   <= l2_in_window;
    l3_valid_q     <= read_valid_i;
    l3_pending_q   <= read_pending_i;
    l3_pinned_q    <= read_pinned_i;
    l3_busy_q      <= read_busy_i;
    l3_lru_q       <= read_lru_i;
  end

  // Stage 3: take in the last commit, decide and commit. The state was read a cycle ago, and only
  // the last commit is added to it. Other changes of that cycle leave the view on the safe side: a
  // fill or a release still shows as pending or busy, and a line snooped in that cycle can still
  // hit, but only for a read accepted before the snoop completed.
  logic [3:0] view_valid;
  logic [3:0] view_pending;
  logic [3:0] view_pinned;
  logic [3:0] view_busy;
  logic [2:0] view_lru;
  logic [3:0] match;
  logic [3:0] hit_ways;
  logic       line_hit;
  logic       present;
  logic [3:0] present_ways;
  logic [3:0] free_ways;
  logic [3:0] old_ways;
  logic       candidate;
  logic [2:0] pinned_count;
  logic       hit_so_far;
  logic       burst_hit;
  logic       burst_hit_q;
  logic       do_hit;
  logic       commit_valid;

  always_comb begin
    view_valid   = l3_valid_q;
    view_pending = l3_pending_q;
    view_pinned  = l3_pinned_q;
    view_busy    = l3_busy_q;
    view_lru     = l3_lru_q;
    if (l3_same_set_q) begin
      if (hist_q[0].alloc) begin
        view_valid[hist_q[0].way]   = 1'b0;
        view_pending[hist_q[0].way] = 1'b1;
        view_pinned[hist_q[0].way]  = hist_q[0].pin;
      end
      if (hist_q[0].hit) begin
        view_busy[hist_q[0].hit_way] = 1'b1;
      end
      if (hist_q[0].lru_write) begin
        view_lru = hist_q[0].lru;
      end
    end
    if (invalidate_q) begin
      view_valid = '0;
    end
    if (unpin_q) begin
      view_pinned = '0;
    end

    for (int w = 0; w < CacheWays; w++) begin
      if (l3_same_set_q && hist_q[0].alloc && hist_q[0].way == 2'(w)) begin
        match[w] = l3_same_line_q;
      end else begin
        match[w] = l3_match_q[w];
      end
    end
    hit_ways = match & view_valid & ~view_pending;
    line_hit = hit_ways != '0;
    present_ways = match & (view_valid | view_pending);
    present = present_ways != '0;

    // Victim: an empty way first, else the oldest that is free to go
    free_ways = ~view_valid & ~view_pending & ~view_busy;
    old_ways = view_valid & ~view_pending & ~view_pinned & ~view_busy;
    candidate = (free_ways | old_ways) != '0;
    victim = (free_ways != '0) ? first_way(free_ways) : plru_pick(old_ways, view_lru);
    pinned_count = 3'(view_pinned[0]) + 3'(view_pinned[1]) + 3'(view_pinned[2]) + 3'(view_pinned[3]);

    commit_valid = l3_q.valid && l3_q.lookup;
    hit_so_far = (l3_q.beat == '0) || burst_hit_q;
    burst_hit = hit_so_far && line_hit;
    do_hit = commit_valid && burst_hit;
    do_alloc = commit_valid && !burst_hit && !present && l3_q.alloc && ctrl_i.enable && candidate;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_hit_q <= 1'b0;
    end else if (commit_valid) begin
      burst_hit_q <= burst_hit;
    end
  end

  assign commit_o      = commit_valid;
  assign commit_set_o  = l3_q.line[SetW-1:0];
  assign commit_line_o = l3_q.line;
  assign alloc_o       = do_alloc;
  assign alloc_way_o   = victim;
  assign alloc_drop_o  = l3_q.drop || invalidate_i;
  assign alloc_pin_o   = l3_in_window && pinned_count < 3'd3;
  assign alloc_id_o    = l3_q.id;
  assign hit_o         = do_hit;
  assign hit_way_o     = first_way(hit_ways);
  // Every line found valid or pending, and every allocation, turns the tree away from its way
  assign lru_write_o   = (commit_valid && present) || do_alloc;
  assign lru_o         = plru_touch(view_lru, do_alloc ? victim : first_way(present_ways));

  // Keep the last two commits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q[0] <= '0;
      hist_q[1] <= '0;
    end else begin
      hist_q[0].alloc     <= do_alloc;
      hist_q[0].way       <= victim;
      hist_q[0].pin       <= alloc_pin_o;
      hist_q[0].hit       <= do_hit;
      hist_q[0].hit_way   <= hit_way_o;
      hist_q[0].lru_write <= lru_write_o;
      hist_q[0].lru       <= lru_o;
      hist_q[0].line      <= l3_q.line;
      hist_q[1]           <= hist_q[0];
    end
  end

  assign recent_alloc_o[0] = hist_q[0].alloc;
  assign recent_alloc_o[1] = hist_q[1].alloc;
  assign recent_way_o[0] = hist_q[0].way;
  assign recent_way_o[1] = hist_q[1].way;
  assign recent_line_o = hist_q[0].line;

  // Queue hits, and decide each burst at its last line or its first line that misses
  assign entry_push_o = do_hit;
  assign entry_set_o = l3_q.line[SetW-1:0];
  assign entry_way_o = hit_way_o;
  assign entry_id_o = l3_q.id;
  assign entry_last_o = l3_q.last;
  assign decision_push_o  = commit_valid &&
      ((burst_hit && l3_q.last) || (hit_so_far && !line_hit && l3_q.beat != '0));
  assign decision_miss_o = !burst_hit;
  assign decision_count_o = burst_hit ? CountW'(l3_q.beat) + CountW'(1) : CountW'(l3_q.beat);

  // Record the way each line of a missing burst took
  logic [BurstLines-1:0][2:0] ways_q;
  logic [BurstLines-1:0][2:0] ways;

  always_comb begin
    ways = (l3_q.beat == '0) ? '0 : ways_q;
    ways[l3_q.beat] = {do_alloc, victim};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ways_q <= '0;
    end else if (commit_valid) begin
      ways_q <= ways;
    end
  end

  // Send a passed burst to memory, and a missing one at its first line that is not valid
  row_ar_t mem_ar_in;
  logic    mem_ar_push;
  logic    mem_ar_in_ready;
  logic    hit_done;
  logic    first_miss;

  assign burst_pop      = l3_q.valid && l3_q.last;
  assign hit_done       = burst_pop && l3_q.lookup && burst_hit;
  assign first_miss     = commit_valid && hit_so_far && !line_hit;
  assign mem_ar_push    = (l3_q.valid && !l3_q.lookup) || first_miss;
  assign mem_ar_in      = burst_head.ar;

  // Write the record at the last line. A read that left before it keeps its beats waiting at the
  // port until then, because the ways of its later lines are still being chosen.
  assign record_open_o  = mem_ar_push && !burst_pop;
  assign record_write_o = burst_pop && !hit_done;
  assign record_id_o    = burst_head.ar.id;
  assign record_o       = {burst_head.lookup, burst_head.ar.addr[6+:SetW], ways};

  cur_fifo #(
      .data_t(row_ar_t),
      .Depth (ArDepth)
  ) u_mem_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mem_ar_push),
      .in_ready_o (mem_ar_in_ready),
      .in_data_i  (mem_ar_in),
      .out_valid_o(mem_ar_valid_o),
      .out_ready_i(mem_ar_ready_i),
      .out_data_o (mem_ar_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Leave the fill level open because the reads in flight are counted here
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Count credits and reads in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q  <= CreditW'(HitDepth);
      inflight_q <= '0;
    end else begin
      credits_q <= credits_q - CreditW'(emit) + CreditW'(l3_q.valid && !do_hit)
          + CreditW'(entry_done_i);
      inflight_q <= inflight_q + InflightW'(accept) - InflightW'(hit_done)
          - InflightW'(mem_ar_valid_o && mem_ar_ready_i);
    end
  end

  assign lookup_o       = commit_valid;
  assign pin_overflow_o = do_alloc && l3_in_window && pinned_count >= 3'd3;

`ifndef SYNTHESIS
  // Reference window check, once the windows have been still long enough to reach the compare
  function automatic logic in_window_ref(pin_window_t [PinWindows-1:0] pin,
                                         logic [LineAddrW-1:0] line);
    for (int w = 0; w < PinWindows; w++) begin
      logic [LineAddrW-1:0] distance;
      distance = line - pin[w].base;
      if (pin[w].enable && distance < LineAddrW'(pin[w].lines)) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic        [           2:0] pin_still_q;
  pin_window_t [PinWindows-1:0] pin_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_still_q <= '0;
      pin_last_q  <= '0;
    end else begin
      pin_last_q  <= ctrl_i.pin;
      pin_still_q <= (ctrl_i.pin != pin_last_q) ? '0 : pin_still_q + 3'(pin_still_q != '1);
    end
  end

  a_pin_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid && pin_still_q == '1 && ctrl_i.pin == pin_last_q |-> l3_in_window == in_window_ref(
      ctrl_i.pin, l3_q.line
  ));

  a_ar_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_i |-> ar_i.len < 8'(BurstLines) &&
      32'(ar_i.addr[11:6]) + 32'(ar_i.len) < BurstLines && ar_i.addr[5:0] == '0);

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(
      ar_i
  ) && $stable(
      side_i
  ));

  a_mem_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_ar_valid_o && !mem_ar_ready_i |=> mem_ar_valid_o && $stable(
      mem_ar_o
  ));

  a_burst_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> burst_in_ready);

  a_mem_ar_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_ar_push |-> mem_ar_in_ready);

  // Every read that is not a hit goes to memory exactly once, no later than its record
  logic ar_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_sent_q <= 1'b0;
    end else if (l3_q.valid) begin
      ar_sent_q <= !l3_q.last && (ar_sent_q || mem_ar_push);
    end
  end

  a_one_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_ar_push |-> !ar_sent_q);

  a_ar_before_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_write_o |-> ar_sent_q || mem_ar_push);

  a_hit_sent_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_done |-> !ar_sent_q && !mem_ar_push);

  a_burst_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l3_q.valid |-> burst_head_valid && burst_head.ar.id == l3_q.id &&
      burst_head.lookup == l3_q.lookup);

  a_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q <= CreditW'(HitDepth));

  a_one_hit_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid |-> $onehot0(hit_ways));

  a_victim_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      do_alloc |-> (free_ways[victim] || old_ways[victim]));

  a_pin_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      do_alloc && alloc_pin_o |-> pinned_count < 3'd3);

  a_no_double_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      do_alloc |-> !(hist_q[0].alloc && l3_same_line_q));
`endif

endmodule
