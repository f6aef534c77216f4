// Test plan cover points inside the hot-row cache

module tb_cover_cache_lookup (
    input logic clk_i,
    input logic rst_ni,
    input logic accept,
    input logic enable,
    input logic side_lookup,
    input logic commit_valid,
    input logic first,
    input logic last,
    input logic line_alloc,
    input logic line_drop,
    input logic line_hit,
    input logic present,
    input logic burst_hit,
    input logic candidate,
    input logic do_alloc,
    input logic pin_overflow,
    input logic invalidate,
    input logic busy_ways
);

  // Lines of the burst at the commit stage
  logic some_hit_q;
  logic some_absent_q;
  logic some_hit;
  logic some_absent;

  always_comb begin
    some_hit    = (first ? 1'b0 : some_hit_q) || line_hit;
    some_absent = (first ? 1'b0 : some_absent_q) || !line_hit;
  end

  always @(posedge clk_i) begin
    if (commit_valid) begin
      some_hit_q    <= some_hit;
      some_absent_q <= some_absent;
    end
  end

  // Every line of a burst was valid
  c_hit_burst :
  cover property (@(posedge clk_i) rst_ni && commit_valid && last && burst_hit);
  // A hit burst of more than one line
  c_hit_long_burst :
  cover property (@(posedge clk_i) rst_ni && commit_valid && last && !first && burst_hit);
  // No line of a burst was valid
  c_miss_burst :
  cover property (@(posedge clk_i) rst_ni && commit_valid && last && !some_hit);
  // Some lines of a missing burst were valid
  c_partial_hit :
  cover property (@(posedge clk_i) rst_ni && commit_valid && last && some_hit && some_absent);
  // A burst met a pending line
  c_pending_hit :
  cover property (@(posedge clk_i) rst_ni && commit_valid && present && !line_hit);
  // A line was allocated
  c_allocate :
  cover property (@(posedge clk_i) rst_ni && do_alloc);
  // A queued hit kept a way from being the victim
  c_busy_way_kept :
  cover property (@(posedge clk_i) rst_ni && do_alloc && busy_ways);
  // An absent line found no candidate way
  c_no_candidate :
  cover property (@(posedge clk_i) rst_ni && commit_valid && !burst_hit && !present && line_alloc &&
                  enable && !candidate);
  // A snoop or an invalidate reached a line still in the lookup pipeline
  c_alloc_dropped_in_flight :
  cover property (@(posedge clk_i) rst_ni && do_alloc && line_drop && !invalidate);
  // A window line was allocated unpinned
  c_pin_overflow :
  cover property (@(posedge clk_i) rst_ni && pin_overflow);
  // An absent line of a no-allocate read
  c_no_allocate :
  cover property (@(posedge clk_i) rst_ni && commit_valid && !burst_hit && !present && !line_alloc);
  // A read passed to memory because the cache was disabled
  c_disabled_read :
  cover property (@(posedge clk_i) rst_ni && accept && side_lookup && !enable);
  // A read that the cache does not apply to
  c_no_lookup_read :
  cover property (@(posedge clk_i) rst_ni && accept && !side_lookup);

endmodule

module tb_cover_cache_state #(
    parameter int unsigned Sets = 256,
    parameter int unsigned SetW = 8
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [     3:0] pending_q     [Sets],
    input logic [     3:0] pinned_q      [Sets],
    input logic [     3:0] snoop_valid_i,
    input logic [     3:0] snoop_pending_i,
    input logic            fill_dropped_i,
    input logic            alloc_i,
    input logic [SetW-1:0] alloc_set_i,
    input logic            fill_i,
    input logic [SetW-1:0] fill_set_i,
    input logic [     1:0] fill_way_i,
    input logic            fill_ok_i,
    input logic            snoop_i,
    input logic [SetW-1:0] snoop_set_i,
    input logic [     3:0] snoop_ways_i,
    input logic            invalidate_i,
    input logic            unpin_i
);

  localparam int unsigned Named = 3;

  // Note the sets written in each cycle and their state before the write
  logic            named_q        [Named];
  logic [SetW-1:0] named_set_q    [Named];
  logic [     3:0] named_pending_q[Named];
  logic [     3:0] named_pinned_q [Named];
  logic            flash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < Named; n++) begin
        named_q[n] <= 1'b0;
      end
      flash_q <= 1'b0;
    end else begin
      named_q[0]         <= snoop_i;
      named_set_q[0]     <= snoop_set_i;
      named_pending_q[0] <= pending_q[snoop_set_i];
      named_pinned_q[0]  <= pinned_q[snoop_set_i];
      named_q[1]         <= fill_i;
      named_set_q[1]     <= fill_set_i;
      named_pending_q[1] <= pending_q[fill_set_i];
      named_pinned_q[1]  <= pinned_q[fill_set_i];
      named_q[2]         <= alloc_i;
      named_set_q[2]     <= alloc_set_i;
      named_pending_q[2] <= pending_q[alloc_set_i];
      named_pinned_q[2]  <= pinned_q[alloc_set_i];
      flash_q            <= invalidate_i || unpin_i;
    end
  end

  // Take each written set once
  logic counted[Named];

  always_comb begin
    for (int n = 0; n < Named; n++) begin
      counted[n] = named_q[n];
      for (int m = 0; m < n; m++) begin
        if (named_q[m] && named_set_q[m] == named_set_q[n]) counted[n] = 1'b0;
      end
    end
  end

  // Count pending lines, pinned lines and sets with three pinned ways. Only the sets written in
  // the last cycle change the counts. A command clears pinned bits in every set, so all sets are
  // counted again in the cycle after one.
  int pending_lines_q;
  int pinned_lines_q;
  int three_pinned_sets_q;
  int pending_lines;
  int pinned_lines;
  int three_pinned_sets;

  always_comb begin
    pending_lines     = pending_lines_q;
    pinned_lines      = pinned_lines_q;
    three_pinned_sets = three_pinned_sets_q;
    if (flash_q) begin
      pending_lines     = 0;
      pinned_lines      = 0;
      three_pinned_sets = 0;
      for (int s = 0; s < Sets; s++) begin
        pending_lines += $countones(pending_q[s]);
        pinned_lines += $countones(pinned_q[s]);
        three_pinned_sets += int'($countones(pinned_q[s]) == 3);
      end
    end else begin
      for (int n = 0; n < Named; n++) begin
        if (counted[n]) begin
          pending_lines += $countones(pending_q[named_set_q[n]]) - $countones(named_pending_q[n]);
          pinned_lines += $countones(pinned_q[named_set_q[n]]) - $countones(named_pinned_q[n]);
          three_pinned_sets += int'($countones(pinned_q[named_set_q[n]]) == 3) -
              int'($countones(named_pinned_q[n]) == 3);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_lines_q     <= 0;
      pinned_lines_q      <= 0;
      three_pinned_sets_q <= 0;
    end else begin
      pending_lines_q     <= pending_lines;
      pinned_lines_q      <= pinned_lines;
      three_pinned_sets_q <= three_pinned_sets;
    end
  end

  // A snoop invalidated a valid line
  c_snoop_valid :
  cover property (@(posedge clk_i) rst_ni && snoop_i && (snoop_ways_i & snoop_valid_i) != '0);
  // A snoop marked a pending line drop
  c_snoop_pending :
  cover property (@(posedge clk_i) rst_ni && snoop_i && (snoop_ways_i & snoop_pending_i) != '0);
  // An invalidate while fills were in flight
  c_invalidate_during_fill :
  cover property (@(posedge clk_i) rst_ni && invalidate_i && pending_lines != 0);
  // The owner's beat reached a dropped line
  c_fill_dropped :
  cover property (@(posedge clk_i) rst_ni && fill_i && fill_dropped_i);
  // The owner's beat carried an error
  c_fill_error :
  cover property (@(posedge clk_i) rst_ni && fill_i && !fill_ok_i);
  // A snoop or an invalidate in the cycle of the owner's beat
  c_fill_killed_same_cycle :
  cover property (@(posedge clk_i) rst_ni && fill_i && !fill_dropped_i &&
                  (invalidate_i || (snoop_i && snoop_set_i == fill_set_i &&
                                    snoop_ways_i[fill_way_i])));
  // Three ways of a set pinned
  c_three_pinned :
  cover property (@(posedge clk_i) rst_ni && three_pinned_sets != 0);
  // Unpin with pinned lines
  c_unpin :
  cover property (@(posedge clk_i) rst_ni && unpin_i && pinned_lines != 0);

endmodule

module tb_cover_cache_data (
    input logic clk_i,
    input logic rst_ni,
    input logic hit_ready,
    input logic mem_r_valid_i,
    input logic mem_grant,
    input logic hit_grant,
    input logic release_ready
);

  // Hit beats and memory beats wait together
  c_hit_and_memory :
  cover property (@(posedge clk_i) rst_ni && hit_ready && mem_r_valid_i);
  // The memory's RREADY held low for a hit beat
  c_memory_held :
  cover property (@(posedge clk_i) rst_ni && mem_r_valid_i && !mem_grant && hit_grant);
  // Queued hits of a missing burst released
  c_release :
  cover property (@(posedge clk_i) rst_ni && release_ready);

endmodule

bind cur_cache_lookup tb_cover_cache_lookup u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .accept      (accept),
    .enable      (ctrl_i.enable),
    .side_lookup (side_i.lookup),
    .commit_valid(commit_valid),
    .first       (l3_q.beat == '0),
    .last        (l3_q.last),
    .line_alloc  (l3_q.alloc),
    .line_drop   (l3_q.drop),
    .line_hit    (line_hit),
    .present     (present),
    .burst_hit   (burst_hit),
    .candidate   (candidate),
    .do_alloc    (do_alloc),
    .pin_overflow(pin_overflow_o),
    .invalidate  (invalidate_i),
    .busy_ways   (view_busy != '0)
);

bind cur_cache_state tb_cover_cache_state #(
    .Sets(Sets),
    .SetW(SetW)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pending_q      (pending_q),
    .pinned_q       (pinned_q),
    .snoop_valid_i  (valid_q[snoop_set_i]),
    .snoop_pending_i(pending_q[snoop_set_i]),
    .fill_dropped_i (drop_q[fill_set_i][fill_way_i]),
    .alloc_i        (commit_i && alloc_i),
    .alloc_set_i    (commit_set_i),
    .fill_i         (fill_i),
    .fill_set_i     (fill_set_i),
    .fill_way_i     (fill_way_i),
    .fill_ok_i      (fill_ok_i),
    .snoop_i        (snoop_i),
    .snoop_set_i    (snoop_set_i),
    .snoop_ways_i   (snoop_ways_i),
    .invalidate_i   (invalidate_i),
    .unpin_i        (unpin_i)
);

bind cur_cache_data tb_cover_cache_data u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .hit_ready    (hit_ready),
    .mem_r_valid_i(mem_r_valid_i),
    .mem_grant    (mem_grant),
    .hit_grant    (hit_grant),
    .release_ready(release_ready)
);
