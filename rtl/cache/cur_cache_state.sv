// Hot-row cache line state

module cur_cache_state #(
    parameter cur_pkg::cfg_t Cfg      = cur_pkg::CfgDefault,
    parameter int unsigned   HitDepth = 64,
    parameter int unsigned   SetW     = $clog2(Cfg.cache_lines / cur_pkg::CacheWays),
    parameter int unsigned   CountW   = $clog2(HitDepth + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // lookup snapshot of one set
    input  logic [              SetW-1:0] read_set_i,
    output logic [cur_pkg::CacheWays-1:0] read_valid_o,
    output logic [cur_pkg::CacheWays-1:0] read_pending_o,
    output logic [cur_pkg::CacheWays-1:0] read_pinned_o,
    output logic [cur_pkg::CacheWays-1:0] read_busy_o,
    output logic [                   2:0] read_lru_o,
    // lookup commit: allocation, queued hit and replacement order
    input  logic                          commit_i,
    input  logic [              SetW-1:0] commit_set_i,
    input  logic                          alloc_i,
    input  logic [                   1:0] alloc_way_i,
    input  logic                          alloc_drop_i,
    input  logic                          alloc_pin_i,
    input  logic [   cur_pkg::RowIdW-1:0] alloc_id_i,
    input  logic                          hit_i,
    input  logic [                   1:0] hit_way_i,
    input  logic                          lru_write_i,
    input  logic [                   2:0] lru_i,
    // owner's beat of a pending line
    input  logic                          fill_i,
    input  logic [              SetW-1:0] fill_set_i,
    input  logic [                   1:0] fill_way_i,
    input  logic                          fill_ok_i,
    input  logic [   cur_pkg::RowIdW-1:0] fill_id_i,
    // queued hit read or released
    input  logic                          release_i,
    input  logic [              SetW-1:0] release_set_i,
    input  logic [                   1:0] release_way_i,
    // snoop of one line
    input  logic                          snoop_i,
    input  logic [              SetW-1:0] snoop_set_i,
    input  logic [cur_pkg::CacheWays-1:0] snoop_ways_i,
    // commands
    input  logic                          invalidate_i,
    input  logic                          unpin_i
);

  import cur_pkg::*;

  localparam int unsigned Sets = Cfg.cache_lines / CacheWays;

  logic [CacheWays-1:0]             valid_q  [Sets];
  logic [CacheWays-1:0]             pending_q[Sets];
  logic [CacheWays-1:0]             drop_q   [Sets];
  logic [CacheWays-1:0]             pinned_q [Sets];
  logic [CacheWays-1:0][CountW-1:0] count_q  [Sets];
  logic [          2:0]             lru_q    [Sets];

  // Read one set
  always_comb begin
    read_valid_o   = valid_q[read_set_i];
    read_pending_o = pending_q[read_set_i];
    read_pinned_o  = pinned_q[read_set_i];
    read_lru_o     = lru_q[read_set_i];
    for (int w = 0; w < CacheWays; w++) begin
      read_busy_o[w] = count_q[read_set_i][w] != '0;
    end
  end

  logic [CacheWays-1:0]             valid_d  [Sets];
  logic [CacheWays-1:0]             pending_d[Sets];
  logic [CacheWays-1:0]             drop_d   [Sets];
  logic [CacheWays-1:0]             pinned_d [Sets];
  logic [CacheWays-1:0][CountW-1:0] count_d  [Sets];

  // Work out the next state of every line
  always_comb begin
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < CacheWays; w++) begin
        logic valid;
        logic pending;
        logic drop;
        logic pinned;
        logic kill;
        logic commit_here;
        logic fill_here;

        valid       = valid_q[s][w];
        pending     = pending_q[s][w];
        drop        = drop_q[s][w];
        pinned      = pinned_q[s][w];
        commit_here = commit_i && (commit_set_i == SetW'(s));
        fill_here   = fill_i && (fill_set_i == SetW'(s)) && (fill_way_i == 2'(w));

        // Invalidate or snoop: valid lines go, pending lines are dropped at their fill
        kill        = invalidate_i || (snoop_i && (snoop_set_i == SetW'(s)) && snoop_ways_i[w]);
        if (kill) begin
          valid = 1'b0;
          if (pending) begin
            drop = 1'b1;
          end else begin
            pinned = 1'b0;
          end
        end
        if (unpin_i) begin
          pinned = 1'b0;
        end

        // Owner's beat
        if (fill_here) begin
          valid   = fill_ok_i && !drop;
          pending = 1'b0;
          drop    = 1'b0;
          if (!valid) begin
            pinned = 1'b0;
          end
        end

        // Allocation takes the way whatever else happens to it in this cycle
        if (commit_here && alloc_i && (alloc_way_i == 2'(w))) begin
          valid   = 1'b0;
          pending = 1'b1;
          drop    = alloc_drop_i;
          pinned  = alloc_pin_i;
        end

        valid_d[s][w] = valid;
        pending_d[s][w] = pending;
        drop_d[s][w] = drop;
        pinned_d[s][w] = pinned;

        // Queued hits
        count_d[s][w] = count_q[s][w]
            + CountW'(commit_here && hit_i && (hit_way_i == 2'(w)))
            - CountW'(release_i && (release_set_i == SetW'(s)) && (release_way_i == 2'(w)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Sets; s++) begin
        valid_q[s]   <= '0;
        pending_q[s] <= '0;
        drop_q[s]    <= '0;
        pinned_q[s]  <= '0;
        count_q[s]   <= '0;
        lru_q[s]     <= '0;
      end
    end else begin
      for (int s = 0; s < Sets; s++) begin
        valid_q[s]   <= valid_d[s];
        pending_q[s] <= pending_d[s];
        drop_q[s]    <= drop_d[s];
        pinned_q[s]  <= pinned_d[s];
        count_q[s]   <= count_d[s];
        if (commit_i && lru_write_i && (commit_set_i == SetW'(s))) begin
          lru_q[s] <= lru_i;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // A burst may meet each set only once. The shipped builds have at least 64 sets for bursts of
  // up to 64 lines, and the formal harness builds 2 sets and keeps its bursts within 2 lines.
`ifdef FORMAL
  initial assert (Sets >= 2 && (Sets & (Sets - 1)) == 0);
`else
  initial assert (Sets >= 64 && (Sets & (Sets - 1)) == 0);
`endif

  // Shadow of the owner of each pending line
  logic [RowIdW-1:0] owner_q[Sets][CacheWays];

  always_ff @(posedge clk_i) begin
    if (commit_i && alloc_i) begin
      owner_q[commit_set_i][alloc_way_i] <= alloc_id_i;
    end
  end

  a_fill_by_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_i |-> owner_q[fill_set_i][fill_way_i] == fill_id_i);

  a_victim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i && alloc_i |-> !pending_q[commit_set_i][alloc_way_i] &&
      !pinned_q[commit_set_i][alloc_way_i] && count_q[commit_set_i][alloc_way_i] == '0);

  a_fill_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_i |-> pending_q[fill_set_i][fill_way_i]);

  a_dropped_stays_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_i && (drop_q[fill_set_i][fill_way_i] || invalidate_i ||
                 (snoop_i && snoop_set_i == fill_set_i && snoop_ways_i[fill_way_i]))
      |=> !valid_q[$past(
      fill_set_i
  )][$past(
      fill_way_i
  )]);

  a_error_stays_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_i && !fill_ok_i |=> !valid_q[$past(
      fill_set_i
  )][$past(
      fill_way_i
  )]);

  a_release_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i |-> count_q[release_set_i][release_way_i] != '0 ||
      (commit_i && hit_i && commit_set_i == release_set_i && hit_way_i == release_way_i));

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i && hit_i |-> count_q[commit_set_i][hit_way_i] < CountW'(HitDepth));

  a_hit_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i && hit_i |-> !pending_q[commit_set_i][hit_way_i]);

  a_alloc_hit_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> !(alloc_i && hit_i));

  // Check every line at once: a pending line ends only at its owner's beat, state bits agree,
  // and no set has four pinned ways
  logic line_fault;

  always_comb begin
    line_fault = 1'b0;
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < CacheWays; w++) begin
        if (pending_q[s][w] && !pending_d[s][w] &&
            !(fill_i && fill_set_i == SetW'(s) && fill_way_i == 2'(w))) begin
          line_fault = 1'b1;
        end
        if (pending_q[s][w] && valid_q[s][w]) line_fault = 1'b1;
        if (drop_q[s][w] && !pending_q[s][w]) line_fault = 1'b1;
        if (pinned_q[s][w] && !valid_q[s][w] && !pending_q[s][w]) line_fault = 1'b1;
      end
      if (&pinned_q[s]) line_fault = 1'b1;
    end
  end

  a_line_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_fault);
`endif

endmodule
