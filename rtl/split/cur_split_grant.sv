// Reducer slot choice

module cur_split_grant #(
    parameter cur_pkg::cfg_t Cfg    = cur_pkg::CfgDefault,
    parameter type           info_t = logic
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  cur_pkg::job_t       [        Cfg.jobs-1:0]                     job_table_i,
    input  logic                [cur_pkg::MaxJobs-1:0]                     stop_i,
    input  logic                [cur_pkg::MaxJobs-1:0][ cur_pkg::BagW-1:0] stop_bag_i,
    input  logic                                                           info_write_i,
    input  logic                [   cur_pkg::WinW-1:0]                     info_win_i,
    input  info_t                                                          info_i,
    input  logic                                                           ready_valid_i,
    output logic                                                           ready_ready_o,
    input  logic                [   cur_pkg::WinW-1:0]                     ready_win_i,
    output logic                                                           grant_valid_o,
    input  logic                                                           grant_ready_i,
    output cur_pkg::grant_t                                                grant_o,
    output logic                                                           skip_valid_o,
    input  logic                                                           skip_ready_i,
    output logic                [   cur_pkg::WinW-1:0]                     skip_win_o,
    input  logic                [    Cfg.reducers-1:0]                     slot_free_valid_i,
    input  cur_pkg::slot_free_t [    Cfg.reducers-1:0]                     slot_free_i,
    input  logic                [    Cfg.reducers-1:0]                     line_done_i,
    input  logic                [       Cfg.ports-1:0]                     issued_valid_i,
    input  logic                [       Cfg.ports-1:0][ cur_pkg::RedW-1:0] issued_reducer_i,
    input  logic                [       Cfg.ports-1:0][cur_pkg::SlotW-1:0] issued_slot_i
);

  import cur_pkg::*;

  // Descriptors carry fields that other units use
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned JobIdxW = (Cfg.jobs > 1) ? $clog2(Cfg.jobs) : 1;
  localparam int unsigned R = Cfg.reducers;
  localparam int unsigned P = Cfg.ports;
  localparam int unsigned S = Cfg.slots;
  localparam int unsigned Windows = Cfg.window;
  localparam int unsigned Levels = $clog2(R);
  localparam int unsigned Leaves = 1 << Levels;
  localparam int unsigned WorkW = 24;
  localparam int unsigned LinesW = InChunkW + LineW + 1;
  localparam int unsigned LaneLog2 = $clog2(Cfg.lanes);
  localparam int unsigned FifoDepth = 2;
  // Chunks that may hold one slot group at once: one issuing, the rest waiting for their rows
  localparam int unsigned Tenants = 2;
  localparam int unsigned TenantW = $clog2(Tenants + 1);
  localparam int unsigned BeatLog2 = $clog2(RowBeatBytes);

  // Ports that feed reducer r: r mod P, or every p with p mod R = r when R < P
  function automatic int unsigned feeds_of(int unsigned r);
    return (R >= P) ? 1 : (P - r + R - 1) / R;
  endfunction

  // Free a group at the gather's report only where one port feeds its reducer, because two
  // ports could deliver the rows of two chunks of one group in either order.
  function automatic bit early_free(int unsigned r);
    return feeds_of(r) == 1;
  endfunction

  // Keep chunk details by window index
  logic  ready_take;
  info_t info_read;

  assign ready_take = ready_valid_i && ready_ready_o;

  cur_ram_1r1w #(
      .Words(Windows),
      .Width($bits(info_t))
  ) u_info_ram (
      .clk_i       (clk_i),
      .write_i     (info_write_i),
      .write_addr_i(info_win_i),
      .wdata_i     (info_i),
      .read_i      (ready_take),
      .read_addr_i (ready_win_i),
      .rdata_o     (info_read)
  );

  // Size the group and decide on a cancel
  logic             g1_valid_q;
  logic             g1_fresh_q;
  logic  [WinW-1:0] g1_win_q;
  info_t            g1_hold_q;
  info_t            g1_info;
  desc_t            g1_desc;
  logic  [     1:0] g1_log2_group;
  logic  [ LineW:0] g1_row_lines;
  logic  [ LineW:0] g1_row_beats;
  logic             g1_cancel;
  logic             g1_advance;
  logic             g2_ready;

  assign g1_info = g1_fresh_q ? info_read : g1_hold_q;
  assign g1_desc = job_table_i[JobIdxW'(g1_info.job)].desc;
  assign g1_row_lines = (LineW + 1)'((12'(g1_desc.dim) + 12'(Cfg.lanes - 1)) >> LaneLog2);
  assign g1_row_beats = (LineW + 1)'((13'(row_bytes(
      g1_desc.row_fmt, g1_desc.dim
  )) + 13'(RowBeatBytes - 1)) >> BeatLog2);
  assign g1_cancel = stop_i[g1_info.job] && (g1_info.bag > stop_bag_i[g1_info.job]);
  assign g1_advance = g1_valid_q && g2_ready;
  assign ready_ready_o = !g1_valid_q || g1_advance;

  always_comb begin
    if (g1_desc.dim <= 11'd128) begin
      g1_log2_group = 2'd0;
    end else if (g1_desc.dim <= 11'd256) begin
      g1_log2_group = 2'd1;
    end else if (g1_desc.dim <= 11'd512) begin
      g1_log2_group = 2'd2;
    end else begin
      g1_log2_group = 2'd3;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= 1'b0;
      g1_fresh_q <= 1'b0;
    end else begin
      g1_fresh_q <= ready_take;
      if (ready_ready_o) g1_valid_q <= ready_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    g1_hold_q <= g1_info;
    if (ready_take) g1_win_q <= ready_win_i;
  end

  // Chunk being placed, in two phases: each reducer's free group, then the choice by least work
  logic                  g2_valid_q;
  logic                  g2_phase_q;
  logic   [    WinW-1:0] g2_win_q;
  logic   [         1:0] g2_log2_group_q;
  logic   [  LinesW-1:0] g2_lines_q;
  logic   [InChunkW-1:0] g2_count_q;
  logic   [     LineW:0] g2_row_beats_q;
  logic                  g2_cancel_q;
  logic                  g2_done;
  logic                  found;
  logic                  grant_room;
  logic                  skip_room;
  logic                  grant_push;
  logic                  skip_push;
  grant_t                grant_in;

  assign g2_ready = !g2_valid_q || g2_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g2_valid_q <= 1'b0;
      g2_phase_q <= 1'b0;
    end else begin
      if (g2_ready) begin
        g2_valid_q <= g1_valid_q;
        g2_phase_q <= 1'b0;
      end else if (g2_valid_q && !g2_phase_q && !g2_cancel_q && found) begin
        g2_phase_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (g1_advance) begin
      g2_win_q        <= g1_win_q;
      g2_log2_group_q <= g1_log2_group;
      g2_lines_q      <= LinesW'(g1_info.count) * LinesW'(g1_row_lines);
      g2_count_q      <= g1_info.count;
      g2_row_beats_q  <= g1_row_beats;
      g2_cancel_q     <= g1_cancel;
    end
  end

  // Find free aligned groups with room for another chunk
  logic [          R-1:0][        S-1:0]              free_q;
  logic [          R-1:0][    WorkW-1:0]              active_q;
  logic [          R-1:0][    WorkW-1:0]              done_q;
  logic [          R-1:0][    WorkW-1:0]              work_q;
  logic [            1:0]                             group_log2_q   [MaxReducers][S];
  logic [          R-1:0][   LinesW-1:0]              group_released;
  logic [MaxReducers-1:0][        S-1:0]              tenant_head_q;
  logic [MaxReducers-1:0][        S-1:0][TenantW-1:0] tenants_q;
  logic [          R-1:0]                             has;
  logic [          R-1:0][$clog2(S)-1:0]              base;
  logic [          S-1:0]                             group_mask;

  assign group_mask = S'((1 << (1 << g2_log2_group_q)) - 1);

  always_comb begin
    for (int r = 0; r < R; r++) begin
      has[r]  = 1'b0;
      base[r] = '0;
      for (int b = S - 1; b >= 0; b--) begin
        logic [S-1:0] mask;
        mask = group_mask << b;
        if (((b & ((1 << g2_log2_group_q) - 1)) == 0) && ((free_q[r] & mask) == mask) &&
            (tenants_q[r][b] != TenantW'(Tenants))) begin
          has[r]  = 1'b1;
          base[r] = ($clog2(S))'(b);
        end
      end
    end
  end

  // Register each reducer's free group, and compare the work of every pair of reducers meanwhile
  logic [     R-1:0]                has_q;
  logic [     R-1:0][$clog2(S)-1:0] base_q;
  logic [Leaves-1:0][   Leaves-1:0] less_q;

  assign found = has != '0;

  always_ff @(posedge clk_i) begin
    if (g2_valid_q && !g2_phase_q) begin
      has_q  <= has;
      base_q <= base;
    end
  end

  // Reset the compares, so that those of no pair hold zero and synthesis drops them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      less_q <= '0;
    end else if (g2_valid_q && !g2_phase_q) begin
      for (int a = 0; a < Leaves; a++) begin
        for (int b = 0; b < Leaves; b++) begin
          less_q[a][b] <= (a < b) && (b < R) && (work_q[b%R] < work_q[a%R]);
        end
      end
    end
  end

  // Choose by least work in a balanced tree, the lower reducer on a tie
  logic [        R-1:0][PortW-1:0] reducer_port;
  logic                            pick_valid;
  logic [     RedW-1:0]            pick_reducer;
  logic [        R-1:0]            pick_one;
  logic [$clog2(S)-1:0]            pick_base;
  logic [    PortW-1:0]            pick_port;

  // Every reducer on the right of a node has a higher index than those on its left, so the node
  // needs only the registered compare of its two winners.
  always_comb begin
    logic [Leaves-1:0]                valid;
    logic [Leaves-1:0][   Levels-1:0] index;
    logic [Leaves-1:0][$clog2(S)-1:0] slot;
    logic [Leaves-1:0][    PortW-1:0] port;
    for (int i = 0; i < Leaves; i++) begin
      valid[i] = (i < R) && has_q[i%R];
      index[i] = Levels'(i);
      slot[i]  = base_q[i%R];
      port[i]  = reducer_port[i%R];
    end
    for (int level = 1; level <= Levels; level++) begin
      for (int i = 0; i < (Leaves >> level); i++) begin
        logic right;
        right = valid[2*i+1] && (!valid[2*i] || less_q[index[2*i]][index[2*i+1]]);
        valid[i] = valid[2*i] || valid[2*i+1];
        index[i] = right ? index[2*i+1] : index[2*i];
        slot[i] = right ? slot[2*i+1] : slot[2*i];
        port[i] = right ? port[2*i+1] : port[2*i];
      end
    end
    pick_valid   = valid[0];
    pick_reducer = RedW'(index[0]);
    pick_base    = slot[0];
    pick_port    = port[0];
  end

  for (genvar r = 0; r < R; r++) begin : g_pick_one
    assign pick_one[r] = pick_reducer == RedW'(r);
  end

  // Send each chunk through its reducer's port, or where several ports feed the reducer, the one
  // with fewer beats granted and not yet drained
  logic [R-1:0][LinesW-1:0] group_released_beats;
  logic [R-1:0][PortW-1:0] group_released_port;

  // Multiply in the cycle after the chunk arrives, which is always before its grant
  logic [LinesW-1:0] g2_beats_q;

  always_ff @(posedge clk_i) begin
    g2_beats_q <= LinesW'(g2_count_q) * LinesW'(g2_row_beats_q);
  end

  always_comb begin
    grant_push       = 1'b0;
    skip_push        = 1'b0;
    g2_done          = 1'b0;
    grant_in         = '0;
    grant_in.win     = g2_win_q;
    grant_in.cancel  = g2_cancel_q;
    grant_in.port    = pick_port;
    grant_in.reducer = pick_reducer;
    grant_in.slot    = SlotW'(pick_base);
    if (g2_valid_q && g2_cancel_q) begin
      grant_push = grant_room && skip_room;
      skip_push  = grant_push;
      g2_done    = grant_push;
      grant_in.port    = '0;
      grant_in.reducer = '0;
      grant_in.slot    = '0;
    end else if (g2_valid_q && g2_phase_q) begin
      grant_push = grant_room;
      g2_done    = grant_room;
    end
  end

  logic         take;
  logic [R-1:0] take_one;

  assign take     = grant_push && !g2_cancel_q;
  assign take_one = take ? pick_one : '0;

  // Count beats per port and choose ports
  if (R < P) begin : g_port_choice
    logic [P-1:0][WorkW-1:0] port_work_q;
    logic [R-1:0][PortW-1:0] best_port_q;

    assign reducer_port = best_port_q;

    // Count from grant to drain
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_work_q <= '0;
      end else begin
        for (int p = 0; p < P; p++) begin
          logic [WorkW-1:0] work;
          work = port_work_q[p];
          if (take && (pick_port == PortW'(p))) begin
            work = work + WorkW'(g2_beats_q);
          end
          if (slot_free_valid_i[p%R] && (group_released_port[p%R] == PortW'(p))) begin
            work = work - WorkW'(group_released_beats[p%R]);
          end
          port_work_q[p] <= work;
        end
      end
    end

    // Choose each reducer's port a cycle ahead, lowest port on a tie
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int r = 0; r < R; r++) begin
          best_port_q[r] <= PortW'(r);
        end
      end else begin
        for (int r = 0; r < R; r++) begin
          logic [PortW-1:0] best;
          best = PortW'(r);
          for (int p = r + R; p < P; p += R) begin
            if (port_work_q[p] < port_work_q[best]) best = PortW'(p);
          end
          best_port_q[r] <= best;
        end
      end
    end

`ifndef SYNTHESIS
    for (genvar p = 0; p < P; p++) begin : g_port_check
      a_port_work_owed :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          slot_free_valid_i[p%R] && (group_released_port[p%R] == PortW'(p)) |->
          port_work_q[p] >= WorkW'(group_released_beats[p%R]));
    end
`endif
  end else begin : g_port_fixed
    logic unused_beats;

    assign unused_beats = ^{g2_beats_q, group_released_beats, group_released_port};

    for (genvar r = 0; r < R; r++) begin : g_port
      assign reducer_port[r] = PortW'(r % P);
    end
  end

  // Track slot maps, chunks per group and outstanding work
  // A group is free again once the gather has taken its chunk's last entry, and the chunk's
  // work is released when the reducer drains it, from the oldest entry of the group's queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q        <= '1;
      active_q      <= '0;
      done_q        <= '0;
      work_q        <= '0;
      tenant_head_q <= '0;
      tenants_q     <= '0;
    end else begin
      for (int r = 0; r < R; r++) begin
        logic [     S-1:0] free;
        logic [ WorkW-1:0] active;
        logic [ WorkW-1:0] active_taken;
        logic [ WorkW-1:0] done;
        logic [LinesW-1:0] released;
        logic [ SlotW-1:0] drained;
        free = free_q[r];
        active = active_q[r];
        done = done_q[r] + WorkW'(line_done_i[r]);
        drained = slot_free_i[r].slot;
        released = group_released[r];
        for (int p = 0; p < P; p++) begin
          if (early_free(r) && issued_valid_i[p] && (issued_reducer_i[p] == RedW'(r))) begin
            logic [$clog2(S)-1:0] slot;
            slot = issued_slot_i[p][$clog2(S)-1:0];
            free = free | (S'((1 << (1 << group_log2_q[r][slot])) - 1) << slot);
          end
        end
        if (slot_free_valid_i[r]) begin
          if (!early_free(r)) begin
            free = free | (S'((1 << (1 << slot_free_i[r].log2_group)) - 1) << slot_free_i[r].slot);
          end
          active = active - WorkW'(released);
          done   = (done > WorkW'(released)) ? done - WorkW'(released) : '0;
          tenant_head_q[r][drained[$clog2(S)-1:0]] <= !tenant_head_q[r][drained[$clog2(S)-1:0]];
        end
        for (int b = 0; b < S; b++) begin
          tenants_q[r][b] <=
              tenants_q[r][b] + TenantW'(take_one[r] && (base_q[r] == ($clog2(S))'(b))) -
              TenantW'(slot_free_valid_i[r] && (drained == SlotW'(b)));
        end
        if (take_one[r]) begin
          free = free & ~(group_mask << base_q[r]);
        end

        // Work with and without this cycle's grant, chosen last, since the choice settles late
        active_taken = active + WorkW'(g2_lines_q);
        free_q[r]   <= free;
        active_q[r] <= take_one[r] ? active_taken : active;
        done_q[r]   <= done;
        if (take_one[r]) begin
          work_q[r] <= (active_taken > done) ? active_taken - done : '0;
        end else begin
          work_q[r] <= (active > done) ? active - done : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < R; r++) begin
      if (take_one[r]) group_log2_q[r][base_q[r]] <= g2_log2_group_q;
    end
  end

  // Keep the line counts of each reducer's groups apart, since every reducer reads one a cycle and
  // a single array of all of them is over the flop limit.
  for (genvar r = 0; r < R; r++) begin : g_group_lines
    logic [   LinesW-1:0] lines_q        [S][Tenants];
    logic [$clog2(S)-1:0] drained_base;
    logic                 drained_tenant;

    assign drained_base = slot_free_i[r].slot[$clog2(S)-1:0];
    assign drained_tenant = tenant_head_q[r][drained_base];
    assign group_released[r] = lines_q[drained_base][drained_tenant];

    // Write at the reducer's own free group, which is the grant's slot when it is chosen
    logic [$clog2(S)-1:0] taken_base;
    logic                 taken_tenant;

    assign taken_base   = base_q[r];
    assign taken_tenant = tenant_head_q[r][taken_base] ^ (tenants_q[r][taken_base] != '0);

    always_ff @(posedge clk_i) begin
      if (take_one[r]) begin
        lines_q[taken_base][taken_tenant] <= g2_lines_q;
      end
    end

    // Keep the port and beats of each chunk where the reducer has several ports
    if (feeds_of(r) > 1) begin : g_port_beats
      logic [LinesW-1:0] beats_q[S][Tenants];
      logic [ PortW-1:0] port_q [S][Tenants];

      assign group_released_beats[r] = beats_q[drained_base][drained_tenant];
      assign group_released_port[r]  = port_q[drained_base][drained_tenant];

      always_ff @(posedge clk_i) begin
        if (take_one[r]) begin
          beats_q[taken_base][taken_tenant] <= g2_beats_q;
          port_q[taken_base][taken_tenant]  <= pick_port;
        end
      end
    end else begin : g_port_single
      assign group_released_beats[r] = '0;
      assign group_released_port[r]  = PortW'(r % P);
    end
  end

  // Queue grants to idx and skips to merge
  cur_fifo #(
      .data_t(grant_t),
      .Depth (FifoDepth)
  ) u_grant_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grant_push),
      .in_ready_o (grant_room),
      .in_data_i  (grant_in),
      .out_valid_o(grant_valid_o),
      .out_ready_i(grant_ready_i),
      .out_data_o (grant_o),
      .count_o    ()
  );

  cur_fifo #(
      .data_t(logic [WinW-1:0]),
      .Depth (FifoDepth)
  ) u_skip_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (skip_push),
      .in_ready_o (skip_room),
      .in_data_i  (g2_win_q),
      .out_valid_o(skip_valid_o),
      .out_ready_i(skip_ready_i),
      .out_data_o (skip_win_o),
      .count_o    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> (free_q[pick_reducer] & (group_mask << pick_base)) == (group_mask << pick_base));

  a_take_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> pick_valid);

  // A group found in the first phase must still be free and have room in the second
  a_found_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      g2_valid_q && g2_phase_q && !g2_cancel_q |->
      (free_q[pick_reducer] & (group_mask << pick_base)) == (group_mask << pick_base)
      && tenants_q[pick_reducer][pick_base] != TenantW'(Tenants));

  a_grant_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o && !grant_ready_i |=> grant_valid_o && $stable(
      grant_o
  ));

  a_skip_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skip_valid_o && !skip_ready_i |=> skip_valid_o && $stable(
      skip_win_o
  ));

  for (genvar r = 0; r < R; r++) begin : g_check
    a_drain_tenant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_free_valid_i[r] |-> tenants_q[r][slot_free_i[r].slot[$clog2(
        S
    )-1:0]] != '0);

    a_tenant_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        take && (pick_reducer == RedW'(r)) |-> tenants_q[r][pick_base] != TenantW'(Tenants));
  end

  for (genvar p = 0; p < P; p++) begin : g_early
    if (early_free((R >= P) ? 0 : p % R)) begin : g_issued_check
      a_issued_busy_group :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        issued_valid_i[p] |->
        (free_q[issued_reducer_i[p]] & (S'((1 << (1 << group_log2_q[issued_reducer_i[p]][
        issued_slot_i[p][$clog2(
          S
      )-1:0]])) - 1) << issued_slot_i[p][$clog2(
          S
      )-1:0])) == '0);
    end
  end
`endif

endmodule
