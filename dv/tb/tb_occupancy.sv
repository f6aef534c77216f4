// Resource occupancy monitors

module tb_occupancy #(
    parameter string       Name         = "resource",
    parameter int unsigned Size         = 1,
    parameter int unsigned BucketCycles = 256
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [31:0] level_i,
    input logic [31:0] enter_i
);

  longint first = -1;
  longint cycle = 0;
  longint level_sum  [$];
  longint enter_sum  [$];
  longint peak = 0;

  // Sum the level and the arrivals per bucket from the first arrival on
  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni) begin
      longint k;
      if (first < 0 && enter_i != 0) first = cycle;
      if (first >= 0) begin
        k = (cycle - first) / BucketCycles;
        while (level_sum.size() <= k) begin
          level_sum.push_back(0);
          enter_sum.push_back(0);
        end
        level_sum[k] += level_i;
        enter_sum[k] += enter_i;
        if (level_i > peak) peak = level_i;
      end
    end
  end

  // Report the middle 80% of the buckets that saw arrivals
  final begin
    longint last;
    longint lo;
    longint hi;
    longint level;
    longint enter;
    longint cycles;
    real    mean;
    real    rate;
    last = -1;
    for (int k = 0; k < enter_sum.size(); k++) if (enter_sum[k] != 0) last = k;
    if (last >= 0) begin
      lo = (last + 1) / 10;
      hi = last + 1 - (last + 1) / 10;
      if (hi <= lo) begin
        lo = 0;
        hi = last + 1;
      end
      level = 0;
      enter = 0;
      for (longint k = lo; k < hi; k++) begin
        level += level_sum[k];
        enter += enter_sum[k];
      end
      cycles = (hi - lo) * BucketCycles;
      mean   = real'(level) / real'(cycles);
      rate   = real'(enter) / real'(cycles);
      $display(
          "OCCUPANCY %-24s mean %8.1f of %5d (peak %5d), %7.4f a cycle, residence %8.1f cycles",
          Name, mean, Size, peak, rate, rate > 0.0 ? mean / rate : 0.0);
    end
  end

endmodule

// Chunk window and merge buffer blocks
bind cur_split tb_occupancy #(
    .Name("window entries"),
    .Size(Cfg.window)
) u_occ_window (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(32'(Cfg.window) - 32'(win_credit_q)),
    .enter_i(32'(admit))
);

bind cur_split tb_occupancy #(
    .Name("merge blocks"),
    .Size(cur_pkg::merge_blocks(Cfg))
) u_occ_merge (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(32'(cur_pkg::merge_blocks(Cfg)) - 32'(block_credit_q)),
    .enter_i(admit_chunk ? 32'(chunk_blocks) : 32'd0)
);

// Reducer slots held by chunks
bind cur_split_grant tb_occupancy #(
    .Name("reducer slots"),
    .Size(Cfg.reducers * Cfg.slots)
) u_occ_slots (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(32'(Cfg.reducers * Cfg.slots) - 32'($countones(free_q))),
    .enter_i(take ? 32'(1) << g2_log2_group_q : 32'd0)
);

// Waiting chunks, delivering slot groups and quad queues of the index buffer
bind cur_idx_chunks tb_occupancy #(
    .Name("waiting chunks"),
    .Size(Cfg.idx_unslotted)
) u_occ_waiting (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(32'($countones(wait_used_q))),
    .enter_i(32'(fetch_accept))
);

bind cur_idx_chunks tb_occupancy #(
    .Name("delivering groups"),
    .Size(Cfg.reducers * Cfg.slots)
) u_occ_groups (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(32'($countones(act_q))),
    .enter_i(32'(grant_take))
);

bind cur_idx_freelist tb_occupancy #(
    .Name("index blocks"),
    .Size(Blocks)
) u_occ_blocks (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(32'(Blocks) - 32'(free_q)),
    .enter_i(32'(pop_i))
);

// Reads in flight and reorder buffer beats of each port
bind cur_rob tb_occupancy #(
    .Name("reads in flight"),
    .Size(Reads)
) u_occ_reads (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(32'(used_q)),
    .enter_i(32'(accept))
);

bind cur_rob tb_occupancy #(
    .Name("reorder beats"),
    .Size(Beats)
) u_occ_beats (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(32'(Beats) - 32'(beats_free_q)),
    .enter_i(accept && is_row ? 32'(need) : 32'd0)
);

// Reducer pipeline stalls and lines refused at the reducer input
bind cur_reduce tb_occupancy #(
    .Name("reducer stalled"),
    .Size(1)
) u_occ_stall (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(32'(!en)),
    .enter_i(32'(push))
);

bind cur_reduce tb_occupancy #(
    .Name("reducer input held"),
    .Size(1)
) u_occ_input (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(32'(line_valid_i && !line_ready_o)),
    .enter_i(32'(line_valid_i && line_ready_o))
);

// Merge intake of drain lines
bind cur_merge tb_occupancy #(
    .Name("merge intake held"),
    .Size(1)
) u_occ_intake (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(32'(held_valid_q && !held_fire)),
    .enter_i(32'(held_fire))
);

// Beats that have arrived and wait for delivery
bind cur_rob tb_occupancy #(
    .Name("reorder beats arrived"),
    .Size(Beats)
) u_occ_arrived (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(32'($countones(present_q))),
    .enter_i(32'(beat_issue))
);

