// Hot-row cache line state

module cur_cache_state #(
    parameter cur_pkg::cfg_t Cfg      = cur_pkg::CfgDefault,
    parameter int unsigned   HitDepth = 64,
    parameter int unsigned   SetW     = $clog2(Cfg.cache_lines / cur_pkg::CacheWays)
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
  localparam int unsigned HitPtrW = $clog2(HitDepth);

  typedef struct packed {
    logic valid;
    logic pending;
    logic drop;
    logic pinned;
  } line_t;

  // Next state of one line under the events of a cycle that name it
  function automatic line_t line_next(line_t line, logic kill, logic unpin, logic fill,
                                      logic fill_ok, logic alloc, logic alloc_drop,
                                      logic alloc_pin);
    line_t next;
    next = line;

    // Invalidate or snoop: valid lines go, pending lines are dropped at their fill
    if (kill) begin
      next.valid = 1'b0;
      if (line.pending) begin
        next.drop = 1'b1;
      end else begin
        next.pinned = 1'b0;
      end
    end
    if (unpin) begin
      next.pinned = 1'b0;
    end

    // Owner's beat
    if (fill) begin
      next.valid   = fill_ok && !next.drop;
      next.pending = 1'b0;
      next.drop    = 1'b0;
      if (!next.valid) begin
        next.pinned = 1'b0;
      end
    end

    // Allocation takes the way whatever else happens to it in this cycle
    if (alloc) begin
      next.valid   = 1'b0;
      next.pending = 1'b1;
      next.drop    = alloc_drop;
      next.pinned  = alloc_pin;
    end
    return next;
  endfunction

  logic [CacheWays-1:0]           valid_q     [Sets];
  logic [CacheWays-1:0]           pending_q   [Sets];
  logic [CacheWays-1:0]           drop_q      [Sets];
  logic [CacheWays-1:0]           pinned_q    [Sets];
  logic [          2:0]           lru_q       [Sets];

  // Lines of queued hits, in the order of their release
  logic [ HitDepth-1:0]           hit_live_q;
  logic [ HitDepth-1:0][SetW-1:0] hit_set_q;
  logic [ HitDepth-1:0][     1:0] hit_way_q;
  logic [  HitPtrW-1:0]           hit_write_q;
  logic [  HitPtrW-1:0]           hit_read_q;
  logic                           hit_push;

  assign hit_push = commit_i && hit_i;

  // Read one set
  always_comb begin
    read_valid_o   = valid_q[read_set_i];
    read_pending_o = pending_q[read_set_i];
    read_pinned_o  = pinned_q[read_set_i];
    read_lru_o     = lru_q[read_set_i];
    read_busy_o    = '0;
    for (int e = 0; e < HitDepth; e++) begin
      if (hit_live_q[e] && hit_set_q[e] == read_set_i) begin
        read_busy_o[hit_way_q[e]] = 1'b1;
      end
    end
  end

  // Work out the lines that the fill, the snoop and the allocation name
  line_t                 fill_line;
  line_t                 fill_next;
  line_t [CacheWays-1:0] snoop_next;
  line_t                 alloc_next;

  always_comb begin
    fill_line = {
      valid_q[fill_set_i][fill_way_i],
      pending_q[fill_set_i][fill_way_i],
      drop_q[fill_set_i][fill_way_i],
      pinned_q[fill_set_i][fill_way_i]
    };
    fill_next = line_next(
      fill_line,
      invalidate_i || (snoop_i && snoop_set_i == fill_set_i && snoop_ways_i[fill_way_i]),
      unpin_i,
      1'b1,
      fill_ok_i,
      commit_i && alloc_i && commit_set_i == fill_set_i && alloc_way_i == fill_way_i,
      alloc_drop_i,
      alloc_pin_i
    );

    for (int w = 0; w < CacheWays; w++) begin
      line_t line;
      line = {
        valid_q[snoop_set_i][w],
        pending_q[snoop_set_i][w],
        drop_q[snoop_set_i][w],
        pinned_q[snoop_set_i][w]
      };
      snoop_next[w] = line_next(
        line,
        1'b1,
        unpin_i,
        fill_i && fill_set_i == snoop_set_i && fill_way_i == 2'(w),
        fill_ok_i,
        commit_i && alloc_i && commit_set_i == snoop_set_i && alloc_way_i == 2'(w),
        alloc_drop_i,
        alloc_pin_i
      );
    end

    alloc_next = line_next('0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, alloc_drop_i, alloc_pin_i);
  end

  // Write the named lines over the flash clears. Each named line's next state takes in every
  // event of the cycle, so a line named twice gets the same value from both writes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Sets; s++) begin
        valid_q[s]   <= '0;
        pending_q[s] <= '0;
        drop_q[s]    <= '0;
        pinned_q[s]  <= '0;
        lru_q[s]     <= '0;
      end
    end else begin
      // Clear every line on a command
      if (invalidate_i || unpin_i) begin
        for (int s = 0; s < Sets; s++) begin
          if (invalidate_i) begin
            valid_q[s] <= '0;
            drop_q[s]  <= drop_q[s] | pending_q[s];
          end
          pinned_q[s] <= pinned_q[s] & (invalidate_i ? pending_q[s] : '1) & {CacheWays{!unpin_i}};
        end
      end

      // Write the snooped ways
      if (snoop_i) begin
        for (int w = 0; w < CacheWays; w++) begin
          if (snoop_ways_i[w]) begin
            valid_q[snoop_set_i][w]   <= snoop_next[w].valid;
            pending_q[snoop_set_i][w] <= snoop_next[w].pending;
            drop_q[snoop_set_i][w]    <= snoop_next[w].drop;
            pinned_q[snoop_set_i][w]  <= snoop_next[w].pinned;
          end
        end
      end

      // Write the filled line
      if (fill_i) begin
        valid_q[fill_set_i][fill_way_i]   <= fill_next.valid;
        pending_q[fill_set_i][fill_way_i] <= fill_next.pending;
        drop_q[fill_set_i][fill_way_i]    <= fill_next.drop;
        pinned_q[fill_set_i][fill_way_i]  <= fill_next.pinned;
      end

      // Write the allocated line and the replacement order
      if (commit_i && alloc_i) begin
        valid_q[commit_set_i][alloc_way_i]   <= alloc_next.valid;
        pending_q[commit_set_i][alloc_way_i] <= alloc_next.pending;
        drop_q[commit_set_i][alloc_way_i]    <= alloc_next.drop;
        pinned_q[commit_set_i][alloc_way_i]  <= alloc_next.pinned;
      end
      if (commit_i && lru_write_i) begin
        lru_q[commit_set_i] <= lru_i;
      end
    end
  end

  // Queue a hit's line at its commit, and retire the oldest at its release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_live_q  <= '0;
      hit_write_q <= '0;
      hit_read_q  <= '0;
    end else begin
      if (release_i) begin
        hit_live_q[hit_read_q] <= 1'b0;
        hit_read_q <= (hit_read_q == HitPtrW'(HitDepth - 1)) ? '0 : hit_read_q + 1'b1;
      end
      if (hit_push) begin
        hit_live_q[hit_write_q] <= 1'b1;
        hit_write_q <= (hit_write_q == HitPtrW'(HitDepth - 1)) ? '0 : hit_write_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hit_push) begin
      hit_set_q[hit_write_q] <= commit_set_i;
      hit_way_q[hit_write_q] <= hit_way_i;
    end
  end

`ifndef SYNTHESIS
  initial assert (Sets >= 2 && (Sets & (Sets - 1)) == 0);
  initial assert (HitDepth >= 2);

  // Tell whether a hit is queued on a line
  function automatic logic queued(logic [SetW-1:0] set, logic [1:0] way);
    for (int e = 0; e < HitDepth; e++) begin
      if (hit_live_q[e] && hit_set_q[e] == set && hit_way_q[e] == way) return 1'b1;
    end
    return 1'b0;
  endfunction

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
      !pinned_q[commit_set_i][alloc_way_i] && !queued(
      commit_set_i, alloc_way_i
  ));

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

  // Releases come in the order of the hits, so each one retires the oldest queued line
  a_release_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i |-> hit_live_q[hit_read_q] && hit_set_q[hit_read_q] == release_set_i &&
      hit_way_q[hit_read_q] == release_way_i);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_push |-> !hit_live_q[hit_write_q]);

  a_hit_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i && hit_i |-> !pending_q[commit_set_i][hit_way_i]);

  a_alloc_hit_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> !(alloc_i && hit_i));

  // Note the lines written in each cycle and their pending bits before the write
  localparam int unsigned Named = 3;

  logic                 named_q        [Named];
  logic [     SetW-1:0] named_set_q    [Named];
  logic [CacheWays-1:0] named_ways_q   [Named];
  logic [CacheWays-1:0] named_pending_q[Named];
  logic                 filled_q;
  logic [     SetW-1:0] filled_set_q;
  logic [          1:0] filled_way_q;
  logic                 flash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < Named; n++) begin
        named_q[n] <= 1'b0;
      end
      filled_q <= 1'b0;
      flash_q  <= 1'b0;
    end else begin
      named_q[0]         <= snoop_i;
      named_set_q[0]     <= snoop_set_i;
      named_ways_q[0]    <= snoop_ways_i;
      named_pending_q[0] <= pending_q[snoop_set_i];
      named_q[1]         <= fill_i;
      named_set_q[1]     <= fill_set_i;
      named_ways_q[1]    <= CacheWays'(1) << fill_way_i;
      named_pending_q[1] <= pending_q[fill_set_i];
      named_q[2]         <= commit_i && alloc_i;
      named_set_q[2]     <= commit_set_i;
      named_ways_q[2]    <= CacheWays'(1) << alloc_way_i;
      named_pending_q[2] <= pending_q[commit_set_i];
      filled_q           <= fill_i;
      filled_set_q       <= fill_set_i;
      filled_way_q       <= fill_way_i;
      flash_q            <= invalidate_i || unpin_i;
    end
  end

  // Tell whether a stored line breaks the rules of its state bits
  function automatic logic line_bad(logic [SetW-1:0] set, logic [1:0] way);
    return (pending_q[set][way] && valid_q[set][way]) || (drop_q[set][way] && !pending_q[set][way]) ||
        (pinned_q[set][way] && !valid_q[set][way] && !pending_q[set][way]);
  endfunction

  // Check the lines written in the last cycle: a pending line ends only at its owner's beat, state
  // bits agree, and no set has four pinned ways. Sweep every line only after a command.
  logic line_fault;

  always_comb begin
    line_fault = 1'b0;
    for (int n = 0; n < Named; n++) begin
      if (named_q[n]) begin
        for (int w = 0; w < CacheWays; w++) begin
          if (named_ways_q[n][w]) begin
            if (named_pending_q[n][w] && !pending_q[named_set_q[n]][w] &&
                !(filled_q && filled_set_q == named_set_q[n] && filled_way_q == 2'(w))) begin
              line_fault = 1'b1;
            end
            if (line_bad(named_set_q[n], 2'(w))) line_fault = 1'b1;
          end
        end
        if (&pinned_q[named_set_q[n]]) line_fault = 1'b1;
      end
    end
    if (flash_q) begin
      for (int s = 0; s < Sets; s++) begin
        for (int w = 0; w < CacheWays; w++) begin
          if (line_bad(SetW'(s), 2'(w))) line_fault = 1'b1;
        end
        if (&pinned_q[s]) line_fault = 1'b1;
      end
    end
  end

  a_line_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_fault);
`endif

endmodule
