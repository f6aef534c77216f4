// Hot-row cache of one row port

module cur_cache #(
    parameter cur_pkg::cfg_t Cfg       = cur_pkg::CfgDefault,
    parameter int unsigned   Port      = 0,
    parameter type           axi_req_t = cur_pkg::row_axi_req_t,
    parameter type           axi_rsp_t = cur_pkg::row_axi_rsp_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // reorder buffer side: AR and RREADY in, ARREADY and R out
    input  axi_req_t             rob_req_i,
    input  cur_pkg::cache_ar_t   rob_ar_side_i,
    output axi_rsp_t             rob_rsp_o,
    // memory side: the block's row port
    output axi_req_t             mem_req_o,
    input  axi_rsp_t             mem_rsp_i,
    // register block
    input  cur_pkg::cache_ctrl_t ctrl_i,
    input  cur_pkg::cache_cmd_t  cmd_i,
    output cur_pkg::cache_cnt_t  cnt_o,
    // write port snoop (training); tied off in the inference variant
    input  logic                 snoop_valid_i,
    output logic                 snoop_ready_o,
    input  cur_pkg::snoop_t      snoop_i
);

  import cur_pkg::*;

  localparam int unsigned Lines = Cfg.cache_lines;

  if (Lines == 0) begin : g_absent
    // Wire the port straight through
    assign mem_req_o     = rob_req_i;
    assign rob_rsp_o     = mem_rsp_i;
    assign cnt_o         = '0;
    assign snoop_ready_o = 1'b1;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = ^{rob_ar_side_i, ctrl_i, cmd_i, snoop_valid_i, snoop_i, clk_i, rst_ni};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_cache
    localparam int unsigned HitDepth = 64;
    localparam int unsigned ArDepth = 8;
    localparam int unsigned BurstLines = 64;
    localparam int unsigned LineAddrW = AddrW - 6;
    localparam int unsigned SetW = $clog2(Lines / CacheWays);
    localparam int unsigned RecordW = 1 + SetW + 3 * BurstLines;
    localparam int unsigned CountW = $clog2(BurstLines + 1);

    // Lookup
    row_ar_t                 rob_ar;
    row_ar_t                 mem_ar;
    logic                    mem_ar_valid;
    logic                    ar_ready;
    logic    [     SetW-1:0] read_set;
    logic    [          3:0] read_valid;
    logic    [          3:0] read_pending;
    logic    [          3:0] read_pinned;
    logic    [          3:0] read_busy;
    logic    [          2:0] read_lru;
    logic                    commit;
    logic    [     SetW-1:0] commit_set;
    logic    [LineAddrW-1:0] commit_line;
    logic                    alloc;
    logic    [          1:0] alloc_way;
    logic                    alloc_drop;
    logic                    alloc_pin;
    logic    [   RowIdW-1:0] alloc_id;
    logic                    hit;
    logic    [          1:0] hit_way;
    logic                    lru_write;
    logic    [          2:0] lru;
    logic                    recent_alloc     [2];
    logic    [          1:0] recent_way       [2];
    logic    [LineAddrW-1:0] recent_line;
    logic                    snoop_next_valid;
    logic    [LineAddrW-1:0] snoop_next_line;
    logic                    entry_push;
    logic    [     SetW-1:0] entry_set;
    logic    [          1:0] entry_way;
    logic    [   RowIdW-1:0] entry_id;
    logic                    entry_last;
    logic                    decision_push;
    logic                    decision_miss;
    logic    [   CountW-1:0] decision_count;
    logic                    entry_done;
    logic                    record_open;
    logic                    record_write;
    logic    [   RowIdW-1:0] record_id;
    logic    [  RecordW-1:0] record;
    logic                    lookup_event;
    logic                    overflow_event;

    assign rob_ar = rob_req_i.ar;

    cur_cache_lookup #(
        .Cfg       (Cfg),
        .HitDepth  (HitDepth),
        .ArDepth   (ArDepth),
        .SetW      (SetW),
        .LineAddrW (LineAddrW),
        .BurstLines(BurstLines),
        .RecordW   (RecordW),
        .CountW    (CountW)
    ) u_lookup (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .ar_valid_i        (rob_req_i.ar_valid),
        .ar_ready_o        (ar_ready),
        .ar_i              (rob_ar),
        .side_i            (rob_ar_side_i),
        .mem_ar_valid_o    (mem_ar_valid),
        .mem_ar_ready_i    (mem_rsp_i.ar_ready),
        .mem_ar_o          (mem_ar),
        .ctrl_i            (ctrl_i),
        .invalidate_i      (cmd_i.invalidate),
        .unpin_i           (cmd_i.unpin),
        .read_set_o        (read_set),
        .read_valid_i      (read_valid),
        .read_pending_i    (read_pending),
        .read_pinned_i     (read_pinned),
        .read_busy_i       (read_busy),
        .read_lru_i        (read_lru),
        .commit_o          (commit),
        .commit_set_o      (commit_set),
        .commit_line_o     (commit_line),
        .alloc_o           (alloc),
        .alloc_way_o       (alloc_way),
        .alloc_drop_o      (alloc_drop),
        .alloc_pin_o       (alloc_pin),
        .alloc_id_o        (alloc_id),
        .hit_o             (hit),
        .hit_way_o         (hit_way),
        .lru_write_o       (lru_write),
        .lru_o             (lru),
        .recent_alloc_o    (recent_alloc),
        .recent_way_o      (recent_way),
        .recent_line_o     (recent_line),
        .snoop_next_valid_i(snoop_next_valid),
        .snoop_next_line_i (snoop_next_line),
        .entry_push_o      (entry_push),
        .entry_set_o       (entry_set),
        .entry_way_o       (entry_way),
        .entry_id_o        (entry_id),
        .entry_last_o      (entry_last),
        .decision_push_o   (decision_push),
        .decision_miss_o   (decision_miss),
        .decision_count_o  (decision_count),
        .entry_done_i      (entry_done),
        .record_open_o     (record_open),
        .record_write_o    (record_write),
        .record_id_o       (record_id),
        .record_o          (record),
        .lookup_o          (lookup_event),
        .pin_overflow_o    (overflow_event)
    );

    // Line state
    logic              fill;
    logic [  SetW-1:0] fill_set;
    logic [       1:0] fill_way;
    logic              fill_ok;
    logic [RowIdW-1:0] fill_id;
    logic              release_hit;
    logic [  SetW-1:0] release_set;
    logic [       1:0] release_way;
    logic              snoop_apply;
    logic [  SetW-1:0] snoop_set;
    logic [       3:0] snoop_ways;

    cur_cache_state #(
        .Cfg     (Cfg),
        .HitDepth(HitDepth),
        .SetW    (SetW)
    ) u_state (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .read_set_i    (read_set),
        .read_valid_o  (read_valid),
        .read_pending_o(read_pending),
        .read_pinned_o (read_pinned),
        .read_busy_o   (read_busy),
        .read_lru_o    (read_lru),
        .commit_i      (commit),
        .commit_set_i  (commit_set),
        .alloc_i       (alloc),
        .alloc_way_i   (alloc_way),
        .alloc_drop_i  (alloc_drop),
        .alloc_pin_i   (alloc_pin),
        .alloc_id_i    (alloc_id),
        .hit_i         (hit),
        .hit_way_i     (hit_way),
        .lru_write_i   (lru_write),
        .lru_i         (lru),
        .fill_i        (fill),
        .fill_set_i    (fill_set),
        .fill_way_i    (fill_way),
        .fill_ok_i     (fill_ok),
        .fill_id_i     (fill_id),
        .release_i     (release_hit),
        .release_set_i (release_set),
        .release_way_i (release_way),
        .snoop_i       (snoop_apply),
        .snoop_set_i   (snoop_set),
        .snoop_ways_i  (snoop_ways),
        .invalidate_i  (cmd_i.invalidate),
        .unpin_i       (cmd_i.unpin)
    );

    // Snoop
    cur_cache_snoop #(
        .Cfg      (Cfg),
        .SetW     (SetW),
        .LineAddrW(LineAddrW)
    ) u_snoop (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .snoop_valid_i (snoop_valid_i),
        .snoop_ready_o (snoop_ready_o),
        .snoop_i       (snoop_i),
        .commit_i      (commit),
        .alloc_i       (alloc),
        .alloc_way_i   (alloc_way),
        .commit_line_i (commit_line),
        .recent_alloc_i(recent_alloc),
        .recent_way_i  (recent_way),
        .recent_line_i (recent_line),
        .next_valid_o  (snoop_next_valid),
        .next_line_o   (snoop_next_line),
        .apply_o       (snoop_apply),
        .apply_set_o   (snoop_set),
        .apply_ways_o  (snoop_ways)
    );

    // Data and read responses
    logic   mem_r_ready;
    logic   rob_r_valid;
    row_r_t rob_r;
    row_r_t mem_r;
    logic   hit_beat;

    assign mem_r = mem_rsp_i.r;

    cur_cache_data #(
        .Cfg       (Cfg),
        .HitDepth  (HitDepth),
        .SetW      (SetW),
        .BurstLines(BurstLines),
        .RecordW   (RecordW),
        .CountW    (CountW)
    ) u_data (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .entry_push_i    (entry_push),
        .entry_set_i     (entry_set),
        .entry_way_i     (entry_way),
        .entry_id_i      (entry_id),
        .entry_last_i    (entry_last),
        .decision_push_i (decision_push),
        .decision_miss_i (decision_miss),
        .decision_count_i(decision_count),
        .entry_done_o    (entry_done),
        .record_open_i   (record_open),
        .record_write_i  (record_write),
        .record_id_i     (record_id),
        .record_i        (record),
        .mem_r_valid_i   (mem_rsp_i.r_valid),
        .mem_r_ready_o   (mem_r_ready),
        .mem_r_i         (mem_r),
        .rob_r_valid_o   (rob_r_valid),
        .rob_r_o         (rob_r),
        .fill_o          (fill),
        .fill_set_o      (fill_set),
        .fill_way_o      (fill_way),
        .fill_ok_o       (fill_ok),
        .fill_id_o       (fill_id),
        .release_o       (release_hit),
        .release_set_o   (release_set),
        .release_way_o   (release_way),
        .hit_beat_o      (hit_beat)
    );

    // Ports
    always_comb begin
      mem_req_o          = '0;
      mem_req_o.ar       = mem_ar;
      mem_req_o.ar_valid = mem_ar_valid;
      mem_req_o.r_ready  = mem_r_ready;
      rob_rsp_o          = '0;
      rob_rsp_o.ar_ready = ar_ready;
      rob_rsp_o.r        = rob_r;
      rob_rsp_o.r_valid  = rob_r_valid;
    end

    // Counters, one cycle behind their events
    cache_cnt_t count_q;
    logic       lookup_event_q;
    logic       hit_beat_q;
    logic       overflow_event_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q          <= '0;
        lookup_event_q   <= 1'b0;
        hit_beat_q       <= 1'b0;
        overflow_event_q <= 1'b0;
      end else begin
        lookup_event_q   <= lookup_event && !cmd_i.clear;
        hit_beat_q       <= hit_beat && !cmd_i.clear;
        overflow_event_q <= overflow_event && !cmd_i.clear;
        // Keep the events of the cycle before a clear, and lose those of its own cycle
        if (cmd_i.clear) begin
          count_q.lookups       <= CacheCntW'(lookup_event_q);
          count_q.hits          <= CacheCntW'(hit_beat_q);
          count_q.pin_overflows <= CacheCntW'(overflow_event_q);
        end else begin
          count_q.lookups       <= count_q.lookups + CacheCntW'(lookup_event_q);
          count_q.hits          <= count_q.hits + CacheCntW'(hit_beat_q);
          count_q.pin_overflows <= count_q.pin_overflows + CacheCntW'(overflow_event_q);
        end
      end
    end

    assign cnt_o = count_q;

`ifndef SYNTHESIS
    initial assert (Port < Cfg.ports);

    // The hit queue must hold a whole burst, or a long hit could wait on credits for ever
    initial assert (BurstLines <= HitDepth);

    // The reorder buffer takes every beat
    a_rob_takes_beats :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rob_rsp_o.r_valid |-> rob_req_i.r_ready);

    a_rob_ar_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rob_req_i.ar_valid && !rob_rsp_o.ar_ready |=> rob_req_i.ar_valid && $stable(
        rob_req_i.ar
    ));

    a_mem_ar_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mem_req_o.ar_valid && !mem_rsp_i.ar_ready |=> mem_req_o.ar_valid && $stable(
        mem_req_o.ar
    ));

    a_mem_r_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mem_rsp_i.r_valid && !mem_req_o.r_ready |=> mem_rsp_i.r_valid && $stable(
        mem_rsp_i.r
    ));

    // Shadow of the snoop order. A line filled by a read accepted no later than the first cycle of
    // a burst holding it may carry data of before the write, so no read accepted after that
    // burst's acknowledge may hit it. Reads accepted later fetch the written data.
    localparam int unsigned Sets = Lines / CacheWays;
    localparam int unsigned History = 256;

    longint unsigned                 cycle_q;
    longint unsigned                 accept_cycle_q [1 << RowIdW];
    logic            [LineAddrW-1:0] shadow_line_q  [       Sets] [CacheWays];
    longint unsigned                 fill_accept_q  [       Sets] [CacheWays];
    logic                            stale_q        [       Sets] [CacheWays];
    longint unsigned                 stale_cycle_q  [       Sets] [CacheWays];
    snoop_t                          history_q      [    History];
    longint unsigned                 history_start_q[    History];
    longint unsigned                 history_done_q [    History];
    logic                            history_valid_q[    History];
    int unsigned                     history_next_q;
    logic                            in_burst_q;
    longint unsigned                 burst_start_q;
    longint unsigned                 burst_start;
    logic                            snoop_done;
    logic                            stale_hit;

    // Tell whether a burst holds a line
    function automatic logic burst_holds(snoop_t burst, logic [LineAddrW-1:0] line);
      logic [LineAddrW-1:0] first;
      first = burst.line;
      return first[LineAddrW-1:6] == line[LineAddrW-1:6] && line[5:0] >= first[5:0] &&
          32'(line[5:0]) <= 32'(first[5:0]) + 32'(burst.len);
    endfunction

    assign snoop_done  = snoop_valid_i && snoop_ready_o;
    assign burst_start = in_burst_q ? burst_start_q : cycle_q;

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cycle_q        <= 0;
        history_next_q <= 0;
        in_burst_q     <= 1'b0;
        for (int b = 0; b < History; b++) begin
          history_valid_q[b] <= 1'b0;
        end
        for (int s = 0; s < Sets; s++) begin
          for (int w = 0; w < CacheWays; w++) begin
            stale_q[s][w] <= 1'b0;
          end
        end
      end else begin
        cycle_q <= cycle_q + 1;

        // Note each read's handshake and each burst's first cycle
        if (rob_req_i.ar_valid && ar_ready) begin
          accept_cycle_q[rob_ar.id] <= cycle_q;
        end
        if (snoop_valid_i && !in_burst_q) begin
          burst_start_q <= cycle_q;
        end
        in_burst_q <= snoop_valid_i && !snoop_ready_o;

        // Mark the lines of an acknowledged burst that older reads filled
        if (snoop_done) begin
          history_q[history_next_q] <= snoop_i;
          history_start_q[history_next_q] <= burst_start;
          history_done_q[history_next_q] <= cycle_q;
          history_valid_q[history_next_q] <= 1'b1;
          history_next_q <= (history_next_q == History - 1) ? 0 : history_next_q + 1;
          for (int l = 0; l <= int'(snoop_i.len); l++) begin
            automatic logic [LineAddrW-1:0] line = snoop_i.line + LineAddrW'(l);
            for (int w = 0; w < CacheWays; w++) begin
              if (shadow_line_q[line[SetW-1:0]][w] == line && !stale_q[line[SetW-1:0]][w] &&
                  fill_accept_q[line[SetW-1:0]][w] <= burst_start) begin
                stale_q[line[SetW-1:0]][w]       <= 1'b1;
                stale_cycle_q[line[SetW-1:0]][w] <= cycle_q;
              end
            end
          end
        end

        // Mark an allocation made after the acknowledge of a burst that began before its read
        if (commit && alloc) begin
          automatic logic            found = 1'b0;
          automatic longint unsigned first = 0;
          for (int b = 0; b < History; b++) begin
            if (history_valid_q[b] && burst_holds(
                    history_q[b], commit_line
                ) && history_start_q[b] >= accept_cycle_q[alloc_id] &&
                    (!found || history_done_q[b] < first)) begin
              found = 1'b1;
              first = history_done_q[b];
            end
          end
          if (snoop_done && burst_holds(
                  snoop_i, commit_line
              ) && burst_start >= accept_cycle_q[alloc_id] && !found) begin
            found = 1'b1;
            first = cycle_q;
          end
          shadow_line_q[commit_set][alloc_way] <= commit_line;
          fill_accept_q[commit_set][alloc_way] <= accept_cycle_q[alloc_id];
          stale_q[commit_set][alloc_way]       <= found;
          stale_cycle_q[commit_set][alloc_way] <= first;
        end
      end
    end

    assign stale_hit = hit && stale_q[commit_set][hit_way] &&
        accept_cycle_q[alloc_id] > stale_cycle_q[commit_set][hit_way];

    a_no_hit_after_snoop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !stale_hit);

    a_no_output_in_reset :
    assert property (@(posedge clk_i)
        !rst_ni |-> !rob_rsp_o.r_valid && !mem_req_o.ar_valid && !mem_req_o.r_ready &&
        !rob_rsp_o.ar_ready);
`endif
  end

endmodule
