// Cache victim and fill properties

// The checkers read the line state flops and the fill path besides the ports, and the file is
// named for the proof rather than the modules.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off DECLFILENAME */

// Line state: victims and the ways a fill may make valid
module cur_cache_victim_props #(
    parameter  int unsigned Sets     = 64,
    parameter  int unsigned HitDepth = 64,
    localparam int unsigned SetW     = $clog2(Sets)
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    commit_i,
    input logic [              SetW-1:0]           commit_set_i,
    input logic                                    alloc_i,
    input logic [                   1:0]           alloc_way_i,
    input logic                                    fill_i,
    input logic [              SetW-1:0]           fill_set_i,
    input logic [                   1:0]           fill_way_i,
    input logic                                    fill_ok_i,
    input logic                                    snoop_i,
    input logic [              SetW-1:0]           snoop_set_i,
    input logic [cur_pkg::CacheWays-1:0]           snoop_ways_i,
    input logic                                    invalidate_i,
    input logic [cur_pkg::CacheWays-1:0]           valid_q     [Sets],
    input logic [cur_pkg::CacheWays-1:0]           pending_q   [Sets],
    input logic [cur_pkg::CacheWays-1:0]           drop_q      [Sets],
    input logic [cur_pkg::CacheWays-1:0]           pinned_q    [Sets],
    input logic [          HitDepth-1:0]           hit_live_q,
    input logic [          HitDepth-1:0][SetW-1:0] hit_set_q,
    input logic [          HitDepth-1:0][     1:0] hit_way_q
);

  import cur_pkg::*;

  // An allocation takes a way that is neither pending nor pinned and has no queued hit
  logic p_victim_free;

  always_comb begin
    p_victim_free = 1'b1;
    if (commit_i && alloc_i) begin
      if (pending_q[commit_set_i][alloc_way_i] || pinned_q[commit_set_i][alloc_way_i]) begin
        p_victim_free = 1'b0;
      end
      for (int e = 0; e < HitDepth; e++) begin
        if (hit_live_q[e] && hit_set_q[e] == commit_set_i && hit_way_q[e] == alloc_way_i) begin
          p_victim_free = 1'b0;
        end
      end
    end
  end

  // Note whether the last cycle's fill could make its line valid, and the lines written then
  logic                 fill_may_q;
  logic [     SetW-1:0] fill_set_q;
  logic [          1:0] fill_way_q;
  logic                 fill_q;
  logic                 snoop_q;
  logic [     SetW-1:0] snoop_set_q;
  logic [CacheWays-1:0] snoop_ways_q;
  logic [CacheWays-1:0] snoop_valid_q;
  logic                 fill_valid_q;
  logic                 alloc_q;
  logic [     SetW-1:0] alloc_set_q;
  logic [          1:0] alloc_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_may_q <= 1'b0;
      fill_q     <= 1'b0;
      snoop_q    <= 1'b0;
      alloc_q    <= 1'b0;
    end else begin
      fill_may_q <= fill_i && fill_ok_i && pending_q[fill_set_i][fill_way_i] &&
          !drop_q[fill_set_i][fill_way_i] && !invalidate_i &&
          !(snoop_i && snoop_set_i == fill_set_i && snoop_ways_i[fill_way_i]);
      fill_q <= fill_i;
      snoop_q <= snoop_i;
      alloc_q <= commit_i && alloc_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_set_q    <= fill_set_i;
    fill_way_q    <= fill_way_i;
    fill_valid_q  <= valid_q[fill_set_i][fill_way_i];
    snoop_set_q   <= snoop_set_i;
    snoop_ways_q  <= snoop_ways_i;
    snoop_valid_q <= valid_q[snoop_set_i];
    alloc_set_q   <= commit_set_i;
    alloc_way_q   <= alloc_way_i;
  end

  // Tell whether the last cycle's fill allowed a line to become valid
  function automatic logic fill_made(logic [SetW-1:0] set, logic [1:0] way);
    return fill_may_q && fill_set_q == set && fill_way_q == way;
  endfunction

  // A line becomes valid only by an OKAY fill of its pending way that nothing has dropped. The
  // proof looks at every line. Simulation looks at the lines written in the last cycle, because a
  // command only clears valid bits.
  logic p_valid_by_fill;
  logic p_pin_limit;

`ifdef FORMAL
  logic [CacheWays-1:0] valid_last_q[Sets];

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Sets; s++) begin
      valid_last_q[s] <= valid_q[s];
    end
  end

  always_comb begin
    p_valid_by_fill = 1'b1;
    p_pin_limit = 1'b1;
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < CacheWays; w++) begin
        if (valid_q[s][w] && !valid_last_q[s][w] && !fill_made(SetW'(s), 2'(w))) begin
          p_valid_by_fill = 1'b0;
        end
      end
      if (&pinned_q[s]) begin
        p_pin_limit = 1'b0;
      end
    end
  end
`else
  always_comb begin
    p_valid_by_fill = 1'b1;
    if (fill_q && valid_q[fill_set_q][fill_way_q] && !fill_valid_q && !fill_made(
            fill_set_q, fill_way_q
        )) begin
      p_valid_by_fill = 1'b0;
    end
    if (alloc_q && valid_q[alloc_set_q][alloc_way_q]) begin
      p_valid_by_fill = 1'b0;
    end
    for (int w = 0; w < CacheWays; w++) begin
      if (snoop_q && snoop_ways_q[w] && valid_q[snoop_set_q][w] && !snoop_valid_q[w] && !fill_made(
              snoop_set_q, 2'(w)
          )) begin
        p_valid_by_fill = 1'b0;
      end
    end
    p_pin_limit = !(alloc_q && &pinned_q[alloc_set_q]);
  end
`endif

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_victim_free : assert (p_victim_free);
      a_valid_by_fill : assert (p_valid_by_fill);
      a_pin_limit : assert (p_pin_limit);
    end
  end
`else
  a_victim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_victim_free);
  a_valid_by_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_valid_by_fill);
  a_pin_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_pin_limit);
`endif

endmodule

// Fills whose memory read may predate a snoop or an invalidate that has completed
module cur_cache_fill_props #(
    parameter  int unsigned Sets       = 64,
    parameter  int unsigned Ids        = 256,
    parameter  int unsigned BurstLines = 64,
    parameter  int unsigned LogDepth   = 4096,
    parameter  int unsigned CycleW     = 64,
    localparam int unsigned SetW       = $clog2(Sets),
    localparam int unsigned LineAddrW  = cur_pkg::AddrW - 6,
    localparam int unsigned BeatW      = $clog2(BurstLines),
    localparam int unsigned IdW        = $clog2(Ids)
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input cur_pkg::row_axi_req_t                          mem_req_o,
    input cur_pkg::row_axi_rsp_t                          mem_rsp_i,
    input cur_pkg::cache_cmd_t                            cmd_i,
    input logic                                           snoop_valid_i,
    input logic                                           snoop_ready_o,
    input cur_pkg::snoop_t                                snoop_i,
    input logic                                           fill_i,
    input logic                  [              SetW-1:0] fill_set_i,
    input logic                  [                   1:0] fill_way_i,
    input logic                  [   cur_pkg::RowIdW-1:0] fill_id_i,
    input logic                  [cur_pkg::CacheWays-1:0] valid_q      [Sets]
);

  import cur_pkg::*;

  // Lines of a completed snoop. The write has landed before the snoop is first presented, so
  // only reads whose AR left before then can bring back older data.
  logic                 snooped;
  logic                 snoop_wait_q;
  logic                 snoop_start;
  logic [LineAddrW-1:0] snoop_last;

  assign snooped     = snoop_valid_i && snoop_ready_o;
  assign snoop_start = snoop_valid_i && !snoop_wait_q;
  assign snoop_last  = snoop_i.line + LineAddrW'(snoop_i.len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_wait_q <= 1'b0;
    end else begin
      snoop_wait_q <= snoop_valid_i && !snoop_ready_o;
    end
  end

  function automatic logic in_snoop(logic [LineAddrW-1:0] line);
    return line >= snoop_i.line && line <= snoop_last;
  endfunction

  logic                  ar_fire;
  logic                  r_fire;
  logic [ LineAddrW-1:0] ar_line;
  logic                  beat_stale;

  assign ar_fire = mem_req_o.ar_valid && mem_rsp_i.ar_ready;
  assign r_fire  = mem_rsp_i.r_valid && mem_req_o.r_ready;
  assign ar_line = mem_req_o.ar.addr[AddrW-1:6];

  // Each memory read: its first line, whether its AR left before the snoop in progress, and its
  // next beat
  logic [LineAddrW-1:0] base_q [Ids];
  logic [      Ids-1:0] early_q;
  logic [    BeatW-1:0] beat_q [Ids];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q <= '0;
      for (int i = 0; i < Ids; i++) begin
        base_q[i] <= '0;
        beat_q[i] <= '0;
      end
    end else begin
      if (snoop_start) begin
        early_q <= '1;
      end
      if (ar_fire) begin
        base_q[mem_req_o.ar.id]  <= ar_line;
        early_q[mem_req_o.ar.id] <= 1'b0;
      end
      if (r_fire) begin
        beat_q[mem_rsp_i.r.id] <= mem_rsp_i.r.last ? '0 : beat_q[mem_rsp_i.r.id] + 1'b1;
      end
    end
  end

  // Count cycles in CycleW bits in the proof, and keep the longints of simulation
`ifdef FORMAL
  typedef bit signed [CycleW-1:0] cycle_t;
`else
  typedef longint cycle_t;
`endif

  // The first cycle of each read whose snoops and invalidates can make it stale
  cycle_t since_q     [Ids];
  cycle_t cycle_q;
  cycle_t start_q;
  cycle_t invalidate_q;

  // Completed snoops, each with the cycle of the latest snoop start up to it. A beat looks up
  // the snoops completed since its read's AR, because a sweep of every line of every read in
  // each cycle took more than half of the processor time of a training run. LogDepth must be a
  // power of two, because an entry's place is the low bits of the count.
  localparam int unsigned LogW = $clog2(LogDepth);

  typedef struct {
    cycle_t               cycle;
    cycle_t               start;
    logic [LineAddrW-1:0] first;
    logic [LineAddrW-1:0] last;
  } snoop_entry_t;

  snoop_entry_t snoop_log_q[LogDepth];
  cycle_t       snoop_count_q;
  logic         log_short;
  logic         log_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q       <= 0;
      start_q       <= -1;
      invalidate_q  <= -1;
      snoop_count_q <= 0;
      for (int i = 0; i < Ids; i++) begin
        since_q[i] <= 0;
      end
    end else begin
      cycle_q <= cycle_q + 1;

      // Note the events that make lines stale
      if (snoop_start) begin
        start_q <= cycle_q;
      end
      if (cmd_i.invalidate) begin
        invalidate_q <= cycle_q;
      end
      if (snooped) begin
        snoop_log_q[LogW'(snoop_count_q)] <= '{
            cycle: cycle_q,
            start: snoop_start ? cycle_q : start_q,
            first: snoop_i.line,
            last: snoop_last
        };
        snoop_count_q <= snoop_count_q + 1;
      end

      // Start a read
      if (ar_fire) begin
        since_q[mem_req_o.ar.id] <= cycle_q + 1;
      end
    end
  end

  // Look up a line in the snoops completed since a read's AR, newest first. The result is the
  // stale bit and, above it, whether older snoops than the log holds would have to be read. It is
  // a function in a continuous assignment, because an always_comb that waited on the whole log
  // made runs slower than the sweep. The assignment wakes only on its arguments, which is enough
  // because every write to the log also changes the count. The loop has a fixed bound so that
  // the proof can unroll it.
  function automatic logic [1:0] look_up(cycle_t since, logic [LineAddrW-1:0] line, cycle_t count,
                                         cycle_t invalidated);
    bit [LogW-1:0] k;
    if (invalidated >= since) return 2'b01;
    for (int n = 1; n <= LogDepth; n++) begin
      if (count < cycle_t'(n)) return 2'b00;
      k = LogW'(count - cycle_t'(n));
      if (snoop_log_q[k].cycle < since) return 2'b00;
      if (snoop_log_q[k].start >= since && line >= snoop_log_q[k].first &&
          line <= snoop_log_q[k].last) begin
        return 2'b01;
      end
    end
    return {count > cycle_t'(LogDepth), 1'b0};
  endfunction

  assign {log_short, log_stale} = r_fire ? look_up(
      since_q[mem_rsp_i.r.id],
      base_q[mem_rsp_i.r.id] + LineAddrW'(beat_q[mem_rsp_i.r.id]),
      snoop_count_q,
      invalidate_q
  ) : 2'b00;

`ifdef FORMAL
  // The beats of each read that a completed snoop or an invalidate has met since its AR left
  logic [BurstLines-1:0] stale_q [Ids];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Ids; i++) begin
        stale_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Ids; i++) begin
        for (int b = 0; b < BurstLines; b++) begin
          if (cmd_i.invalidate || ((snoop_start || early_q[i]) && snooped && in_snoop(
                  base_q[i] + LineAddrW'(b)
              ))) begin
            stale_q[i][b] <= 1'b1;
          end
        end
      end
      if (ar_fire) begin
        stale_q[mem_req_o.ar.id] <= '0;
      end
    end
  end

  // Check the log against the sweep on every beat, while the sweep still feeds the fill checks
  // below. The proof builds the log with few entries and narrow cycle counts, and a_log_room
  // fails a proof that runs long enough to wrap them.
  logic sweep_stale;

  assign sweep_stale = stale_q[mem_rsp_i.r.id][beat_q[mem_rsp_i.r.id]];
  assign beat_stale  = sweep_stale;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_log_depth : assert (!log_short);
      a_log_agree : assert (!r_fire || log_stale == sweep_stale);
      a_log_room : assert (cycle_q != {1'b0, {(CycleW - 1) {1'b1}}});
      c_log_stale : cover (r_fire && log_stale && sweep_stale);
    end
  end
`else
  assign beat_stale = log_stale;

  // Fail rather than miss a stale line when more snoops than the log holds met one read
  a_log_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !log_short);
`endif

  // Follow each memory beat to the cycle its fill reaches the line state, two cycles on
  typedef struct packed {
    logic                 valid;
    logic [RowIdW-1:0]    id;
    logic [LineAddrW-1:0] line;
    logic                 stale;
  } beat_t;

  beat_t beat_in;
  beat_t beat_d1_q;
  beat_t beat_d2_q;

  always_comb begin
    beat_in.valid = r_fire;
    beat_in.id    = mem_rsp_i.r.id;
    beat_in.line  = base_q[mem_rsp_i.r.id] + LineAddrW'(beat_q[mem_rsp_i.r.id]);
    beat_in.stale = beat_stale;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_d1_q <= '0;
      beat_d2_q <= '0;
    end else begin
      beat_d1_q <= beat_in;
      beat_d2_q <= beat_d1_q;
      beat_d1_q.stale <= beat_in.stale || cmd_i.invalidate ||
          (early_q[beat_in.id[IdW-1:0]] && snooped && in_snoop(
          beat_in.line
      ));
      beat_d2_q.stale <= beat_d1_q.stale || cmd_i.invalidate ||
          (early_q[beat_d1_q.id[IdW-1:0]] && snooped && in_snoop(
          beat_d1_q.line
      ));
    end
  end

  // Check the line state three cycles after the fill. The cache acknowledges a snoop as its
  // last line is issued and changes that line's state two cycles later, so a stale fill that
  // lands in between leaves its line valid until then, before any read accepted after the
  // acknowledge can look it up.
  localparam int unsigned FillDelay = 3;

  logic            fill_d_q      [FillDelay];
  logic            fill_stale_d_q[FillDelay];
  logic [SetW-1:0] fill_set_d_q  [FillDelay];
  logic [     1:0] fill_way_d_q  [FillDelay];
  logic            fill_q;
  logic            fill_stale_q;
  logic [SetW-1:0] fill_set_q;
  logic [     1:0] fill_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < FillDelay; d++) begin
        fill_d_q[d]       <= 1'b0;
        fill_stale_d_q[d] <= 1'b0;
        fill_set_d_q[d]   <= '0;
        fill_way_d_q[d]   <= '0;
      end
    end else begin
      fill_d_q[0]       <= fill_i;
      fill_stale_d_q[0] <= beat_d2_q.stale;
      fill_set_d_q[0]   <= fill_set_i;
      fill_way_d_q[0]   <= fill_way_i;
      for (int d = 1; d < FillDelay; d++) begin
        fill_d_q[d]       <= fill_d_q[d-1];
        fill_stale_d_q[d] <= fill_stale_d_q[d-1];
        fill_set_d_q[d]   <= fill_set_d_q[d-1];
        fill_way_d_q[d]   <= fill_way_d_q[d-1];
      end
    end
  end

  assign fill_q       = fill_d_q[FillDelay-1];
  assign fill_stale_q = fill_stale_d_q[FillDelay-1];
  assign fill_set_q   = fill_set_d_q[FillDelay-1];
  assign fill_way_q   = fill_way_d_q[FillDelay-1];

  // Every fill is the owner's beat of two cycles before
  logic p_fill_aligned;
  logic p_stale_not_valid;

  assign p_fill_aligned = !fill_i || (beat_d2_q.valid && beat_d2_q.id == fill_id_i &&
                                      beat_d2_q.line[SetW-1:0] == fill_set_i);
  assign p_stale_not_valid = !(fill_q && fill_stale_q && valid_q[fill_set_q][fill_way_q]);

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_fill_aligned : assert (p_fill_aligned);
      a_stale_not_valid : assert (p_stale_not_valid);
      c_stale_fill : cover (fill_d_q[0] && fill_stale_d_q[0]);
      c_fill : cover (fill_d_q[0] && valid_q[fill_set_d_q[0]][fill_way_d_q[0]]);
    end
  end
`else
  a_fill_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_fill_aligned);
  a_stale_not_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_stale_not_valid);
`endif

endmodule
// Fill checker of a cache instance in simulation, which reaches the fill path and the line
// state by upward names from its bind into cur_cache, and only in builds with a cache
module cur_cache_checks #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgDefault
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input cur_pkg::row_axi_req_t mem_req_o,
    input cur_pkg::row_axi_rsp_t mem_rsp_i,
    input cur_pkg::cache_cmd_t   cmd_i,
    input logic                  snoop_valid_i,
    input logic                  snoop_ready_o,
    input cur_pkg::snoop_t       snoop_i
);

  if (Cfg.cache_lines != 0) begin : g_checks
    cur_cache_fill_props #(
        .Sets(Cfg.cache_lines / cur_pkg::CacheWays)
    ) u_fill_props (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .mem_req_o    (mem_req_o),
        .mem_rsp_i    (mem_rsp_i),
        .cmd_i        (cmd_i),
        .snoop_valid_i(snoop_valid_i),
        .snoop_ready_o(snoop_ready_o),
        .snoop_i      (snoop_i),
        .fill_i       (g_cache.fill),
        .fill_set_i   (g_cache.fill_set),
        .fill_way_i   (g_cache.fill_way),
        .fill_id_i    (g_cache.fill_id),
        .valid_q      (g_cache.u_state.valid_q)
    );
  end

endmodule

`ifdef FORMAL
// Snoop margin in a form the proof takes. It follows one line, which the solver chooses, where
// a_no_hit_after_snoop in cur_cache follows every line with a shadow and a burst history, and it
// counts cycles in CycleW bits, so a_cycle_room fails a proof that runs past the count.
module cur_cache_snoop_props #(
    parameter  int unsigned Sets      = 2,
    parameter  int unsigned Ids       = 4,
    parameter  int unsigned CycleW    = 5,
    localparam int unsigned SetW      = $clog2(Sets),
    localparam int unsigned IdW       = $clog2(Ids),
    localparam int unsigned LineAddrW = cur_pkg::AddrW - 6
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic            [      LineAddrW-1:0] watch_line_i,
    input logic                                  accept_i,
    input logic            [cur_pkg::RowIdW-1:0] accept_id_i,
    input logic                                  snoop_valid_i,
    input logic                                  snoop_ready_o,
    input cur_pkg::snoop_t                       snoop_i,
    input logic                                  commit_i,
    input logic            [           SetW-1:0] commit_set_i,
    input logic            [      LineAddrW-1:0] commit_line_i,
    input logic                                  alloc_i,
    input logic            [                1:0] alloc_way_i,
    input logic            [cur_pkg::RowIdW-1:0] alloc_id_i,
    input logic                                  hit_i,
    input logic            [                1:0] hit_way_i
);

  import cur_pkg::*;

  // Tell whether a burst holds a line
  function automatic logic burst_holds(snoop_t burst, logic [LineAddrW-1:0] line);
    logic [LineAddrW-1:0] first;
    first = burst.line;
    return first[LineAddrW-1:6] == line[LineAddrW-1:6] && line[5:0] >= first[5:0] &&
        32'(line[5:0]) <= 32'(first[5:0]) + 32'(burst.len);
  endfunction

  // Cycles, handshakes and the first cycle of the burst in progress
  logic [CycleW-1:0] cycle_q;
  logic [CycleW-1:0] accept_cycle_q[Ids];
  logic              in_burst_q;
  logic [CycleW-1:0] burst_start_q;
  logic [CycleW-1:0] burst_start;
  logic              watched_done;
  logic [  SetW-1:0] watch_set;
  logic [   IdW-1:0] accept_index;
  logic [   IdW-1:0] read_index;

  assign burst_start  = in_burst_q ? burst_start_q : cycle_q;
  assign watched_done = snoop_valid_i && snoop_ready_o && burst_holds(snoop_i, watch_line_i);
  assign watch_set    = watch_line_i[SetW-1:0];
  assign accept_index = accept_id_i[IdW-1:0];
  assign read_index   = alloc_id_i[IdW-1:0];

  // Each read: the acknowledge of the first burst with the watched line that began no earlier
  // than the read's handshake
  logic [   Ids-1:0] met_q;
  logic [CycleW-1:0] met_cycle_q   [Ids];
  logic              met_now;
  logic [CycleW-1:0] met_now_cycle;

  assign met_now = met_q[read_index] || (watched_done && burst_start >= accept_cycle_q[read_index]);
  assign met_now_cycle = met_q[read_index] ? met_cycle_q[read_index] : cycle_q;

  // Ways of the watched line's set that hold the watched line, as the shadow in cur_cache
  logic [CacheWays-1:0] holds_q;
  logic [CacheWays-1:0] stale_q;
  logic [CacheWays-1:0] snooped_q;
  logic [   CycleW-1:0] fill_accept_q [CacheWays];
  logic [   CycleW-1:0] stale_cycle_q [CacheWays];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q       <= '0;
      in_burst_q    <= 1'b0;
      burst_start_q <= '0;
      met_q         <= '0;
      holds_q       <= '0;
      stale_q       <= '0;
      snooped_q     <= '0;
      for (int i = 0; i < Ids; i++) begin
        accept_cycle_q[i] <= '0;
        met_cycle_q[i]    <= '0;
      end
      for (int w = 0; w < CacheWays; w++) begin
        fill_accept_q[w] <= '0;
        stale_cycle_q[w] <= '0;
      end
    end else begin
      if (cycle_q != '1) begin
        cycle_q <= cycle_q + 1'b1;
      end
      if (snoop_valid_i && !in_burst_q) begin
        burst_start_q <= cycle_q;
      end
      in_burst_q <= snoop_valid_i && !snoop_ready_o;

      // Note each handshake, and the first burst with the line that each read may predate
      for (int i = 0; i < Ids; i++) begin
        if (accept_i && accept_index == IdW'(i)) begin
          accept_cycle_q[i] <= cycle_q;
          met_q[i]          <= watched_done && !in_burst_q;
          met_cycle_q[i]    <= cycle_q;
        end else if (watched_done && !met_q[i] && burst_start >= accept_cycle_q[i]) begin
          met_q[i]       <= 1'b1;
          met_cycle_q[i] <= cycle_q;
        end
      end

      // Mark the watched line stale at the acknowledge of a burst its read began before
      for (int w = 0; w < CacheWays; w++) begin
        if (watched_done && holds_q[w] && !stale_q[w] && fill_accept_q[w] <= burst_start) begin
          stale_q[w]       <= 1'b1;
          snooped_q[w]     <= 1'b1;
          stale_cycle_q[w] <= cycle_q;
        end
      end

      // Follow an allocation in the watched set, stale at once if its read predates a burst
      // with the line that has been acknowledged
      if (commit_i && alloc_i && commit_set_i == watch_set) begin
        holds_q[alloc_way_i]       <= commit_line_i == watch_line_i;
        fill_accept_q[alloc_way_i] <= accept_cycle_q[read_index];
        stale_q[alloc_way_i]       <= met_now;
        snooped_q[alloc_way_i]     <= 1'b0;
        stale_cycle_q[alloc_way_i] <= met_now_cycle;
      end
    end
  end

  // No read accepted after the line turned stale hits it. The cover looks for the closest case,
  // a lookup of the line by a read accepted in the cycle after the acknowledge that made the
  // allocated line stale.
  logic stale_hit;
  logic late_lookup;

  assign stale_hit = hit_i && commit_set_i == watch_set && holds_q[hit_way_i] &&
      stale_q[hit_way_i] && accept_cycle_q[read_index] > stale_cycle_q[hit_way_i];

  always_comb begin
    late_lookup = 1'b0;
    for (int w = 0; w < CacheWays; w++) begin
      if (commit_i && commit_line_i == watch_line_i && holds_q[w] && snooped_q[w] &&
          accept_cycle_q[read_index] == stale_cycle_q[w] + 1'b1) begin
        late_lookup = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_no_hit_after_snoop : assert (!stale_hit);
      a_cycle_room : assert (cycle_q != '1);
      c_late_lookup : cover (late_lookup);
    end
  end

endmodule

// Cache under proof, with reads and snoops of up to MaxLines lines under Ids IDs. The default is
// the smallest build, 256 lines in 64 sets. With 8 lines in 2 sets and bursts of up to 2 lines, a
// burst still meets each set at most once, as a burst of up to 64 lines does in a shipped build.
// StablePins holds the pin windows from reset on.
module cur_cache_victim_formal #(
    parameter  int unsigned Lines      = 256,
    parameter  int unsigned Ids        = 4,
    parameter  int unsigned MaxLines   = 4,
    parameter  bit          StablePins = 1'b0,
    parameter  int unsigned AddrBits   = cur_pkg::AddrW,
    localparam int unsigned LineAddrW  = cur_pkg::AddrW - 6
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input cur_pkg::row_axi_req_t                 rob_req_i,
    input cur_pkg::cache_ar_t                    rob_ar_side_i,
    input cur_pkg::row_axi_rsp_t                 mem_rsp_i,
    input cur_pkg::cache_ctrl_t                  ctrl_i,
    input cur_pkg::cache_cmd_t                   cmd_i,
    input logic                                  snoop_valid_i,
    input cur_pkg::snoop_t                       snoop_i,
    input logic                  [LineAddrW-1:0] watch_line_i
);

  import cur_pkg::*;

  // Take the reduced build with the cache size of the proof
  function automatic cfg_t proof_cfg(int unsigned lines);
    cfg_t cfg;
    cfg = CfgReduced;
    cfg.cache_lines = lines;
    return cfg;
  endfunction

  localparam cfg_t Cfg = proof_cfg(Lines);
  localparam int unsigned Sets = Lines / CacheWays;
  localparam int unsigned IdW = $clog2(Ids);
  localparam logic [31:0] LinesMask = (AddrBits >= 37) ? '1 : 32'((64'd1 << (AddrBits - 5)) - 1);

  row_axi_req_t                 rob_req;
  snoop_t                       snoop;
  cache_ctrl_t                  ctrl;
  logic         [LineAddrW-1:0] watch_line;
  row_axi_rsp_t                 rob_rsp;
  row_axi_req_t                 mem_req;
  row_axi_rsp_t                 mem_rsp;
  cache_cnt_t                   cnt;
  logic                         snoop_ready;

  // Give the cache read IDs of IdW bits and addresses of AddrBits bits, so that the other IDs
  // and the upper address bits are constant and drop out of the proof
  always_comb begin
    rob_req         = rob_req_i;
    rob_req.ar.id   = RowIdW'(rob_req_i.ar.id[IdW-1:0]);
    rob_req.ar.addr = AddrW'(rob_req_i.ar.addr[AddrBits-1:0]);
    mem_rsp         = mem_rsp_i;
    mem_rsp.r.id    = RowIdW'(mem_rsp_i.r.id[IdW-1:0]);
    snoop           = snoop_i;
    snoop.line      = LineAddrW'(snoop_i.line[AddrBits-1:6]);
    ctrl            = ctrl_i;
    for (int w = 0; w < PinWindows; w++) begin
      ctrl.pin[w].base  = LineAddrW'(ctrl_i.pin[w].base[AddrBits-1:6]);
      ctrl.pin[w].lines = ctrl_i.pin[w].lines & LinesMask;
    end
    watch_line = LineAddrW'(watch_line_i[AddrBits-7:0]);
  end

  cur_cache #(
      .Cfg (Cfg),
      .Port(0)
  ) u_cache (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rob_req_i    (rob_req),
      .rob_ar_side_i(rob_ar_side_i),
      .rob_rsp_o    (rob_rsp),
      .mem_req_o    (mem_req),
      .mem_rsp_i    (mem_rsp),
      .ctrl_i       (ctrl),
      .cmd_i        (cmd_i),
      .cnt_o        (cnt),
      .snoop_valid_i(snoop_valid_i),
      .snoop_ready_o(snoop_ready),
      .snoop_i      (snoop)
  );

  cur_cache_victim_props #(
      .Sets    (Sets),
      .HitDepth(64)
  ) u_victim_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .commit_i    (u_cache.g_cache.commit),
      .commit_set_i(u_cache.g_cache.commit_set),
      .alloc_i     (u_cache.g_cache.alloc),
      .alloc_way_i (u_cache.g_cache.alloc_way),
      .fill_i      (u_cache.g_cache.fill),
      .fill_set_i  (u_cache.g_cache.fill_set),
      .fill_way_i  (u_cache.g_cache.fill_way),
      .fill_ok_i   (u_cache.g_cache.fill_ok),
      .snoop_i     (u_cache.g_cache.snoop_apply),
      .snoop_set_i (u_cache.g_cache.snoop_set),
      .snoop_ways_i(u_cache.g_cache.snoop_ways),
      .invalidate_i(cmd_i.invalidate),
      .valid_q     (u_cache.g_cache.u_state.valid_q),
      .pending_q   (u_cache.g_cache.u_state.pending_q),
      .drop_q      (u_cache.g_cache.u_state.drop_q),
      .pinned_q    (u_cache.g_cache.u_state.pinned_q),
      .hit_live_q  (u_cache.g_cache.u_state.hit_live_q),
      .hit_set_q   (u_cache.g_cache.u_state.hit_set_q),
      .hit_way_q   (u_cache.g_cache.u_state.hit_way_q)
  );

  // Size the snoop log for one completed snoop a cycle up to a depth of 16, so that it never
  // overflows within the proof, and count cycles in 6 bits
  cur_cache_fill_props #(
      .Sets      (Sets),
      .Ids       (Ids),
      .BurstLines(MaxLines),
      .LogDepth  (16),
      .CycleW    (6)
  ) u_fill_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mem_req_o    (mem_req),
      .mem_rsp_i    (mem_rsp),
      .cmd_i        (cmd_i),
      .snoop_valid_i(snoop_valid_i),
      .snoop_ready_o(snoop_ready),
      .snoop_i      (snoop),
      .fill_i       (u_cache.g_cache.fill),
      .fill_set_i   (u_cache.g_cache.fill_set),
      .fill_way_i   (u_cache.g_cache.fill_way),
      .fill_id_i    (u_cache.g_cache.fill_id),
      .valid_q      (u_cache.g_cache.u_state.valid_q)
  );

  cur_cache_snoop_props #(
      .Sets(Sets),
      .Ids (Ids)
  ) u_snoop_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .watch_line_i (watch_line),
      .accept_i     (rob_req.ar_valid && rob_rsp.ar_ready),
      .accept_id_i  (rob_req.ar.id),
      .snoop_valid_i(snoop_valid_i),
      .snoop_ready_o(snoop_ready),
      .snoop_i      (snoop),
      .commit_i     (u_cache.g_cache.commit),
      .commit_set_i (u_cache.g_cache.commit_set),
      .commit_line_i(u_cache.g_cache.commit_line),
      .alloc_i      (u_cache.g_cache.alloc),
      .alloc_way_i  (u_cache.g_cache.alloc_way),
      .alloc_id_i   (u_cache.g_cache.alloc_id),
      .hit_i        (u_cache.g_cache.hit),
      .hit_way_i    (u_cache.g_cache.hit_way)
  );

  // Environment: reset once, then the reorder buffer, memory and write port by their contracts
  logic                        reset_done = 1'b0;
  logic                        rob_wait_q = 1'b0;
  logic                        mem_wait_q = 1'b0;
  logic                        snoop_wait_q = 1'b0;
  row_ar_t                     rob_ar_q;
  cache_ar_t                   rob_side_q;
  row_r_t                      mem_r_q;
  snoop_t                      snoop_q;
  logic        [LineAddrW-1:0] watch_line_q;
  cache_ctrl_t                 ctrl_q;
  logic        [      Ids-1:0] rob_busy_q = '0;
  logic        [          6:0] mem_left_q          [Ids];

  initial begin
    for (int i = 0; i < Ids; i++) begin
      mem_left_q[i] = '0;
    end
  end

  logic rob_ar_fire;
  logic rob_r_last;
  logic mem_ar_fire;
  logic mem_r_fire;

  assign rob_ar_fire = rob_req.ar_valid && rob_rsp.ar_ready;
  assign rob_r_last  = rob_rsp.r_valid && rob_req.r_ready && rob_rsp.r.last;
  assign mem_ar_fire = mem_req.ar_valid && mem_rsp.ar_ready;
  assign mem_r_fire  = mem_rsp.r_valid && mem_req.r_ready;

  always @(posedge clk_i) begin
    reset_done   <= 1'b1;
    rob_wait_q   <= rst_ni && rob_req.ar_valid && !rob_rsp.ar_ready;
    rob_ar_q     <= rob_req.ar;
    rob_side_q   <= rob_ar_side_i;
    mem_wait_q   <= rst_ni && mem_rsp.r_valid && !mem_req.r_ready;
    mem_r_q      <= mem_rsp.r;
    snoop_wait_q <= rst_ni && snoop_valid_i && !snoop_ready;
    snoop_q      <= snoop;
    watch_line_q <= watch_line;
    ctrl_q       <= ctrl;
    if (rst_ni) begin
      for (int i = 0; i < Ids; i++) begin
        if (rob_ar_fire && rob_req.ar.id == RowIdW'(i)) rob_busy_q[i] <= 1'b1;
        if (rob_r_last && rob_rsp.r.id == RowIdW'(i)) rob_busy_q[i] <= 1'b0;
        if (mem_ar_fire && mem_req.ar.id == RowIdW'(i)) begin
          mem_left_q[i] <= 7'(mem_req.ar.len) + 7'd1;
        end else if (mem_r_fire && mem_rsp.r.id == RowIdW'(i)) begin
          mem_left_q[i] <= mem_left_q[i] - 7'd1;
        end
      end
    end
  end

  always @(*) begin
    assume (rst_ni == reset_done);
    assume (rob_req.r_ready);

    // The snoop checker's line stays the same, and so do the windows if asked
    if (reset_done) begin
      assume (watch_line == watch_line_q);
      assume (!StablePins || ctrl.pin == ctrl_q.pin);
    end

    // Reads of the reorder buffer: unique small IDs, short bursts inside a page
    if (rob_wait_q) begin
      assume (rob_req.ar_valid && rob_req.ar == rob_ar_q && rob_ar_side_i == rob_side_q);
    end
    if (rob_req.ar_valid) begin
      assume (!rob_busy_q[rob_req.ar.id[IdW-1:0]] || rob_wait_q);
      assume (rob_req.ar.len < 8'(MaxLines));
      assume (rob_req.ar.addr[5:0] == '0);
      assume (32'(rob_req.ar.addr[11:6]) + 32'(rob_req.ar.len) < 64);
      assume (rob_req.ar.burst == 2'b01 && rob_req.ar.size == 3'd6);
      assume (!rob_ar_side_i.alloc || rob_ar_side_i.lookup);
    end

    // Memory beats only for reads in flight, RLAST on the last, held while stalled
    if (mem_wait_q) begin
      assume (mem_rsp.r_valid && mem_rsp.r.id == mem_r_q.id && mem_rsp.r.resp == mem_r_q.resp &&
              mem_rsp.r.last == mem_r_q.last);
    end
    if (mem_rsp.r_valid) begin
      assume (mem_left_q[mem_rsp.r.id[IdW-1:0]] != '0);
      assume (mem_rsp.r.last == (mem_left_q[mem_rsp.r.id[IdW-1:0]] == 7'd1));
    end

    // Snoops of up to MaxLines lines inside a page, held until taken
    if (snoop_wait_q) begin
      assume (snoop_valid_i && snoop == snoop_q);
    end
    if (snoop_valid_i) begin
      assume (snoop.len < 8'(MaxLines));
      assume (32'(snoop.line[11:6]) + 32'(snoop.len) < 64);
    end
  end

  // Reachability of the cases the properties are about. A lookup that wants a way and finds its
  // line neither valid nor pending allocates unless no way is a candidate.
  logic want_alloc;

  assign want_alloc = u_cache.g_cache.commit && !u_cache.g_cache.hit &&
      u_cache.g_cache.u_lookup.l3_q.alloc && !u_cache.g_cache.u_lookup.present && ctrl.enable;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_replace_valid :
      cover (u_cache.g_cache.commit && u_cache.g_cache.alloc &&
             u_cache.g_cache.u_state.valid_q[u_cache.g_cache.commit_set][u_cache.g_cache.alloc_way]);
      c_no_candidate : cover (want_alloc && !u_cache.g_cache.alloc);
      c_busy_or_pinned :
      cover (want_alloc && !u_cache.g_cache.alloc &&
             &(u_cache.g_cache.u_lookup.view_busy | u_cache.g_cache.u_lookup.view_pinned));
      c_snoop_pending :
      cover (u_cache.g_cache.snoop_apply &&
             |(u_cache.g_cache.snoop_ways &
               u_cache.g_cache.u_state.pending_q[u_cache.g_cache.snoop_set]));
      c_dropped_fill :
      cover (u_cache.g_cache.fill && u_cache.g_cache.fill_ok &&
             u_cache.g_cache.u_state.drop_q[u_cache.g_cache.fill_set][u_cache.g_cache.fill_way]);
    end
  end

endmodule
`endif
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
