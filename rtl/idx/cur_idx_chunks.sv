// Index buffer chunk table and quad delivery

module cur_idx_chunks #(
    parameter  cur_pkg::cfg_t Cfg  = cur_pkg::CfgDefault,
    localparam int unsigned   RowW = $clog2(Cfg.idx_blocks) + 2
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  cur_pkg::job_t        [     Cfg.jobs-1:0]                    job_table_i,
    input  logic                                                        fetch_valid_i,
    output logic                                                        fetch_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  cur_pkg::fetch_t                                             fetch_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                        ready_valid_o,
    input  logic                                                        ready_ready_i,
    output logic                 [cur_pkg::WinW-1:0]                    ready_win_o,
    input  logic                                                        grant_valid_i,
    output logic                                                        grant_ready_o,
    input  cur_pkg::grant_t                                             grant_i,
    output logic                 [              1:0]                    cmd_valid_o,
    input  logic                 [              1:0]                    cmd_ready_i,
    output cur_idx_pkg::cmd_t                                           cmd_o,
    input  logic                 [              1:0]                    arrive_valid_i,
    input  cur_idx_pkg::arrive_t [              1:0]                    arrive_i,
    output logic                                                        read_o,
    output logic                 [         RowW-1:0]                    read_addr_o,
    input  logic                 [              3:0][cur_pkg::IndexW:0] read_index_i,
    input  logic                 [              3:0][   cur_pkg::FpW:0] read_weight_i,
    output logic                 [    Cfg.ports-1:0]                    quad_valid_o,
    input  logic                 [    Cfg.ports-1:0]                    quad_ready_i,
    output cur_pkg::quad_t       [    Cfg.ports-1:0]                    quad_o
);

  import cur_pkg::*;
  import cur_idx_pkg::*;

  localparam int unsigned JobIdxW = (Cfg.jobs > 1) ? $clog2(Cfg.jobs) : 1;
  localparam int unsigned P = Cfg.ports;
  localparam int unsigned S = Cfg.slots;
  localparam int unsigned G = Cfg.reducers * Cfg.slots;
  localparam int unsigned GW = $clog2(G);
  localparam int unsigned SW = $clog2(S);
  localparam int unsigned U = Cfg.idx_unslotted;
  localparam int unsigned UW = $clog2(U);
  localparam int unsigned BW = $clog2(Cfg.idx_blocks);
  localparam int unsigned Windows = 1 << WinW;
  localparam int unsigned QuadDepth = 4;
  localparam int unsigned QuadCountW = $clog2(QuadDepth + 1);
  localparam int unsigned CountW = InChunkW;
  localparam logic [FpW-1:0] FpOne = 32'h3F80_0000;

  // Hand out blocks
  logic                  free_avail;
  logic                  free_pop;
  logic [BW-1:0]         free_block;
  logic [   1:0]         free_push;
  logic [   1:0][BW-1:0] free_push_block;

  cur_idx_freelist #(
      .Blocks(Cfg.idx_blocks)
  ) u_freelist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .avail_o     (free_avail),
      .pop_i       (free_pop),
      .block_o     (free_block),
      .push_i      (free_push),
      .push_block_i(free_push_block),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Chunks waiting for a slot group, holding their first block
  logic [     U-1:0] wait_used_q;
  logic [  WinW-1:0] wait_win_q         [      U];
  logic [  JobW-1:0] wait_job_q         [      U];
  logic [  BagW-1:0] wait_bag_q         [      U];
  logic [CountW-1:0] wait_count_q       [      U];
  logic [    BW-1:0] wait_block_q       [      U];
  logic [     U-1:0] wait_index_done_q;
  logic [     U-1:0] wait_weight_done_q;
  logic [     U-1:0] wait_weights_q;
  logic [    UW-1:0] win_map_q          [Windows];
  logic              wait_avail;
  logic [    UW-1:0] wait_free;

  always_comb begin
    wait_avail = 1'b0;
    wait_free  = '0;
    for (int u = U - 1; u >= 0; u--) begin
      if (!wait_used_q[u]) begin
        wait_avail = 1'b1;
        wait_free  = UW'(u);
      end
    end
  end

  // Hold the block fetch command
  logic [1:0] cmd_pending_q;
  cmd_t       cmd_q;
  logic       cmd_free;

  assign cmd_free    = (cmd_pending_q & ~cmd_ready_i) == '0;
  assign cmd_valid_o = cmd_pending_q;
  assign cmd_o       = cmd_q;

  // Choose a slot group to refill
  logic [          G-1:0]         act_q;
  logic [      PortW-1:0]         port_q              [G];
  logic [       WinW-1:0]         win_q               [G];
  logic [       JobW-1:0]         job_q               [G];
  logic [       BagW-1:0]         bag_q               [G];
  logic [     CountW-1:0]         count_q             [G];
  logic [ChunkBlockW-1:0]         total_q             [G];
  logic [ChunkBlockW-1:0]         number_q            [G];
  logic [     CountW-1:0]         index_in_q          [G];
  logic [     CountW-1:0]         weight_in_q         [G];
  logic [     CountW-1:0]         sent_q              [G];
  logic [            3:0][BW-1:0] ring_q              [G];
  logic [          G-1:0]         weights_q;
  logic [          G-1:0]         need;
  logic [          G-1:0]         need_q;
  logic                           last_refill_valid_q;
  logic [         GW-1:0]         last_refill_q;
  logic [          G-1:0]         refill_req;
  logic [         GW-1:0]         refill_group;
  logic                           refill;
  logic                           stage_valid_q;
  logic [         GW-1:0]         stage_group_q;
  logic [         BW-1:0]         stage_block_q;
  logic [ChunkBlockW-1:0]         stage_number_q;
  logic [BlockEntryW-1:0]         stage_count_q;
  logic [       PosW-1:0]         stage_start;

  always_comb begin
    for (int g = 0; g < G; g++) begin
      logic [ChunkBlockW-1:0] held;
      held    = number_q[g] - ChunkBlockW'(sent_q[g][CountW-1:4]);
      need[g] = act_q[g] && (number_q[g] != total_q[g]) && (held < ChunkBlockW'(4));
    end
    refill_req = need_q;
    if (last_refill_valid_q) refill_req[last_refill_q] = 1'b0;
  end

  cur_rr_arb #(
      .N(G)
  ) u_refill_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (refill_req),
      .advance_i(refill),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .index_o  (refill_group)
  );

  assign refill = (refill_req != '0) && free_avail && !stage_valid_q;

  // Accept a new chunk when no refill needs the block or the command slot
  logic fetch_accept;

  assign fetch_ready_o = wait_avail && free_avail && cmd_free && !stage_valid_q && !refill;
  assign fetch_accept  = fetch_valid_i && fetch_ready_o;
  assign free_pop      = refill || fetch_accept;

  // Keep chunk start positions for refills. The start of a waiting chunk is read at the grant and
  // written for its group a cycle later, which is still ahead of the first refill of the group.
  logic            grant_take;
  logic [  GW-1:0] grant_group;
  logic [  UW-1:0] grant_wait;
  logic            start_write_q;
  logic [  GW-1:0] start_group_q;
  logic [PosW-1:0] wait_start;

  cur_ram_1r1w #(
      .Words(U),
      .Width(PosW)
  ) u_wait_start_ram (
      .clk_i       (clk_i),
      .write_i     (fetch_accept),
      .write_addr_i(wait_free),
      .wdata_i     (fetch_i.start),
      .read_i      (grant_take),
      .read_addr_i (grant_wait),
      .rdata_o     (wait_start)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_write_q <= 1'b0;
      start_group_q <= '0;
    end else begin
      start_write_q <= grant_take;
      start_group_q <= grant_group;
    end
  end

  cur_ram_1r1w #(
      .Words(G),
      .Width(PosW)
  ) u_start_ram (
      .clk_i       (clk_i),
      .write_i     (start_write_q),
      .write_addr_i(start_group_q),
      .wdata_i     (wait_start),
      .read_i      (refill),
      .read_addr_i (refill_group),
      .rdata_o     (stage_start)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q       <= 1'b0;
      cmd_pending_q       <= '0;
      last_refill_valid_q <= 1'b0;
      need_q              <= '0;
    end else begin
      need_q              <= need;
      last_refill_valid_q <= refill;
      if (refill) begin
        stage_valid_q <= 1'b1;
      end else if (cmd_free) begin
        stage_valid_q <= 1'b0;
      end
      if (stage_valid_q && cmd_free) begin
        cmd_pending_q <= {weights_q[stage_group_q], 1'b1};
      end else if (fetch_accept) begin
        cmd_pending_q <= {job_table_i[JobIdxW'(fetch_i.job)].desc.weights_en, 1'b1};
      end else begin
        cmd_pending_q <= cmd_pending_q & ~cmd_ready_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (refill) begin
      logic [ChunkBlockW-1:0] number;
      logic [     CountW-1:0] left;
      number = number_q[refill_group];
      left   = count_q[refill_group] - {number[CountW-5:0], 4'b0000};
      last_refill_q <= refill_group;
      stage_group_q <= refill_group;
      stage_block_q <= free_block;
      stage_number_q <= number;
      stage_count_q       <= (left > CountW'(IdxBlockEntries)) ? BlockEntryW'(IdxBlockEntries)
                                                              : BlockEntryW'(left);
    end
    if (stage_valid_q && cmd_free) begin
      cmd_q.granted <= 1'b1;
      cmd_q.ctx     <= CtxW'(stage_group_q);
      cmd_q.block   <= BlockW'(stage_block_q);
      cmd_q.ring    <= stage_number_q[1:0];
      cmd_q.job     <= job_q[stage_group_q];
      cmd_q.start   <= stage_start;
      cmd_q.number  <= stage_number_q;
      cmd_q.count   <= stage_count_q;
    end else if (fetch_accept) begin
      cmd_q.granted <= 1'b0;
      cmd_q.ctx <= CtxW'(wait_free);
      cmd_q.block <= BlockW'(free_block);
      cmd_q.ring <= 2'd0;
      cmd_q.job <= fetch_i.job;
      cmd_q.start <= fetch_i.start;
      cmd_q.number <= '0;
      cmd_q.count   <= (fetch_i.count > CountW'(IdxBlockEntries)) ? BlockEntryW'(IdxBlockEntries)
                                                                 : BlockEntryW'(fetch_i.count);
    end
  end

  // Report chunks whose first block is in, in fetch order
  // The report is registered from the head it will have next, with the arrivals of this cycle,
  // because looking the queue's head up in the waiting table left too little of the cycle at the
  // unit's output. The head of the queue sits in a register of its own ahead of the rest.
  logic            order_push;
  logic            order_valid;
  logic [  UW-1:0] order_first;
  logic            order_ready;
  logic            head_valid_q;
  logic [  UW-1:0] head_q;
  logic            head_load;
  logic            ready_valid_q;
  logic [WinW-1:0] ready_win_q;
  logic [     1:0] probe_in;

  assign head_load  = !head_valid_q || (ready_valid_q && ready_ready_i);
  assign order_push = fetch_accept && !(head_load && !order_valid);

  cur_fifo #(
      .data_t(logic [UW-1:0]),
      .Depth (U)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (order_push),
      .in_ready_o (order_ready),
      .in_data_i  (wait_free),
      .out_valid_o(order_valid),
      .out_ready_i(head_load),
      .out_data_o (order_first),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Judge the present head and the next in the queue with this cycle's arrivals
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic [UW-1:0] probe;
      logic [   1:0] arrived;
      probe = (c == 0) ? head_q : order_first;
      for (int s = 0; s < 2; s++) begin
        arrived[s] = arrive_valid_i[s] && !arrive_i[s].granted && arrive_i[s].block_done
            && (arrive_i[s].ctx == CtxW'(probe));
      end
      probe_in[c] = (wait_index_done_q[probe] || arrived[0])
          && (wait_weight_done_q[probe] || arrived[1] || !wait_weights_q[probe]);
    end
  end

  // Move the head and register the report; a chunk fetched into an empty queue is not in yet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      head_q        <= '0;
      ready_valid_q <= 1'b0;
    end else begin
      if (head_load) begin
        head_valid_q  <= order_valid || fetch_accept;
        head_q        <= order_valid ? order_first : wait_free;
        ready_valid_q <= order_valid && probe_in[1];
      end else begin
        ready_valid_q <= probe_in[0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      ready_win_q <= wait_win_q[order_first];
    end else begin
      ready_win_q <= wait_win_q[head_q];
    end
  end

  assign ready_valid_o = ready_valid_q;
  assign ready_win_o   = ready_win_q;

  // Take grants and cancels
  logic [GW-1:0] grant_target;

  assign grant_ready_o = 1'b1;
  assign grant_wait    = win_map_q[grant_i.win];
  assign grant_target  = GW'({grant_i.reducer, grant_i.slot[SW-1:0]});
  assign grant_take    = grant_valid_i && !grant_i.cancel;
  assign grant_group   = grant_target;

  // Update the waiting chunk table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_used_q <= '0;
    end else begin
      if (grant_valid_i) wait_used_q[grant_wait] <= 1'b0;
      if (fetch_accept) wait_used_q[wait_free] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_accept) begin
      win_map_q[fetch_i.win]    <= wait_free;
      wait_win_q[wait_free]     <= fetch_i.win;
      wait_job_q[wait_free]     <= fetch_i.job;
      wait_bag_q[wait_free]     <= fetch_i.bag;
      wait_count_q[wait_free]   <= fetch_i.count;
      wait_block_q[wait_free]   <= free_block;
      wait_weights_q[wait_free] <= job_table_i[JobIdxW'(fetch_i.job)].desc.weights_en;
    end
    for (int u = 0; u < U; u++) begin
      logic [1:0] hit;
      for (int s = 0; s < 2; s++) begin
        hit[s] = arrive_valid_i[s] && !arrive_i[s].granted && (arrive_i[s].ctx == CtxW'(u));
      end
      if (fetch_accept && (wait_free == UW'(u))) begin
        wait_index_done_q[u]  <= 1'b0;
        wait_weight_done_q[u] <= 1'b0;
      end else begin
        if (hit[0] && arrive_i[0].block_done) wait_index_done_q[u] <= 1'b1;
        if (hit[1] && arrive_i[1].block_done) wait_weight_done_q[u] <= 1'b1;
      end
    end
  end

  // Choose a quad per port, then read one a cycle
  logic  [                      G-1:0]                 eligible;
  logic  [                      G-1:0]                 eligible_q;
  logic  [                      P-1:0]                 cand_valid_q;
  logic  [                      P-1:0][        GW-1:0] cand_group_q;
  logic  [                      P-1:0][      RowW-1:0] cand_addr_q;
  logic  [                      P-1:0][           2:0] cand_count_q;
  logic  [                      P-1:0]                 cand_last_q;
  logic  [                      P-1:0]                 cand_free_q;
  logic  [                      P-1:0][        BW-1:0] cand_block_q;
  logic  [                      P-1:0][    CountW-1:0] cand_pos_q;
  logic  [                      P-1:0][    CountW-1:0] cand_total_q;
  logic  [                      P-1:0][    CountW-1:0] cand_index_in_q;
  logic  [                      P-1:0][    CountW-1:0] cand_weight_in_q;
  logic  [                      P-1:0]                 cand_weights_q;
  logic  [                      P-1:0]                 cand_after;
  logic  [                      P-1:0]                 cand_ok;
  logic  [                      P-1:0]                 port_pick;
  logic  [(P > 1 ? $clog2(P) : 1)-1:0]                 port_index;
  logic                                                deliver;
  logic  [                     GW-1:0]                 deliver_group;
  logic  [                      P-1:0]                 quad_room;
  logic  [                      P-1:0][QuadCountW-1:0] quad_count;
  logic                                                s4_valid_q;
  logic  [(P > 1 ? $clog2(P) : 1)-1:0]                 s4_port_q;
  quad_t                                               s4_q;
  logic                                                s4_weights_q;

  always_comb begin
    for (int g = 0; g < G; g++) begin
      logic index_ok;
      logic weight_ok;
      index_ok = (index_in_q[g] >= sent_q[g] + CountW'(4)) || (index_in_q[g] == count_q[g]);
      weight_ok = (weight_in_q[g] >= sent_q[g] + CountW'(4)) || (weight_in_q[g] == count_q[g]);
      eligible[g] = act_q[g] && (sent_q[g] != count_q[g]) && index_ok
          && (weight_ok || !weights_q[g]);
    end
  end

  for (genvar p = 0; p < P; p++) begin : g_port
    logic [ G-1:0] offer;
    logic          sched_valid;
    logic [GW-1:0] sched_group;
    logic          load;

    always_comb begin
      for (int g = 0; g < G; g++) begin
        offer[g] = eligible_q[g] && (port_q[g] == PortW'(p));
      end
      if (cand_valid_q[p]) offer[cand_group_q[p]] = 1'b0;
    end

    cur_idx_sched #(
        .Reducers(Cfg.reducers),
        .Slots   (S)
    ) u_sched (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .eligible_i(offer),
        .advance_i (load),
        .valid_o   (sched_valid),
        .group_o   (sched_group)
    );

    assign quad_room[p] = (quad_count[p] + QuadCountW'(s4_valid_q && (s4_port_q == p)))
        < QuadCountW'(QuadDepth);
    // A candidate stays eligible until it is delivered, because eligible_q never runs ahead of
    // the table, so the candidate needs no check of its group here.
    assign cand_ok[p] = cand_valid_q[p] && quad_room[p];
    assign load = sched_valid && (!cand_valid_q[p] || (deliver && port_pick[p]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cand_valid_q[p] <= 1'b0;
      end else if (load) begin
        cand_valid_q[p] <= 1'b1;
      end else if (deliver && port_pick[p]) begin
        cand_valid_q[p] <= 1'b0;
      end
    end

    // Judge the group as it will stand after this quad, from the counts seen at load
    // The arrival counts only grow, so a stale count can only hold the group back a cycle.
    always_comb begin
      logic [CountW-1:0] next_end;
      logic              index_ok;
      logic              weight_ok;
      next_end = cand_pos_q[p] + CountW'(8);
      index_ok = (cand_index_in_q[p] >= next_end) || (cand_index_in_q[p] == cand_total_q[p]);
      weight_ok = (cand_weight_in_q[p] >= next_end) || (cand_weight_in_q[p] == cand_total_q[p]);
      cand_after[p] = !cand_last_q[p] && index_ok && (weight_ok || !cand_weights_q[p]);
    end

    // Address the four entries from the sent count
    always_ff @(posedge clk_i) begin
      if (load) begin
        logic [CountW-1:0] sent;
        logic [CountW-1:0] left;
        logic [       1:0] ring;
        sent = sent_q[sched_group];
        left = count_q[sched_group] - sent;
        ring = sent[5:4];
        cand_group_q[p]     <= sched_group;
        cand_block_q[p]     <= ring_q[sched_group][ring];
        cand_addr_q[p]      <= {ring_q[sched_group][ring], sent[3:2]};
        cand_pos_q[p]       <= sent;
        cand_count_q[p]     <= (left >= CountW'(4)) ? 3'd4 : 3'(left);
        cand_last_q[p]      <= left <= CountW'(4);
        cand_free_q[p]      <= (left <= CountW'(4)) || (sent[3:2] == 2'b11);
        cand_total_q[p]     <= count_q[sched_group];
        cand_index_in_q[p]  <= index_in_q[sched_group];
        cand_weight_in_q[p] <= weight_in_q[sched_group];
        cand_weights_q[p]   <= weights_q[sched_group];
      end
    end
  end

  if (P > 1) begin : g_port_arb
    cur_rr_arb #(
        .N(P)
    ) u_port_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (cand_ok),
        .advance_i(deliver),
        .grant_o  (port_pick),
        .index_o  (port_index)
    );
  end else begin : g_one_port
    assign port_pick  = cand_ok;
    assign port_index = '0;
  end

  assign deliver            = cand_ok != '0;
  assign deliver_group      = cand_group_q[port_index];
  assign read_o             = deliver;
  assign read_addr_o        = cand_addr_q[port_index];

  assign free_push[0]       = deliver && cand_free_q[port_index];
  assign free_push_block[0] = cand_block_q[port_index];
  assign free_push[1]       = grant_valid_i && grant_i.cancel;
  assign free_push_block[1] = wait_block_q[grant_wait];

  // Update the slot group table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q      <= '0;
      eligible_q <= '0;
    end else begin
      eligible_q <= eligible;
      if (deliver) eligible_q[deliver_group] <= cand_after[port_index];
      if (deliver && cand_last_q[port_index]) act_q[deliver_group] <= 1'b0;
      if (grant_take) act_q[grant_target] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < G; g++) begin
      logic [1:0] hit;
      for (int s = 0; s < 2; s++) begin
        hit[s] = arrive_valid_i[s] && arrive_i[s].granted && (arrive_i[s].ctx == CtxW'(g));
      end
      if (grant_take && (grant_target == GW'(g))) begin
        logic [CountW-1:0] first;
        first = (wait_count_q[grant_wait] > CountW'(IdxBlockEntries)) ?
            CountW'(IdxBlockEntries) : wait_count_q[grant_wait];
        port_q[g]      <= grant_i.port;
        win_q[g]       <= wait_win_q[grant_wait];
        job_q[g]       <= wait_job_q[grant_wait];
        bag_q[g]       <= wait_bag_q[grant_wait];
        count_q[g]     <= wait_count_q[grant_wait];
        total_q[g]     <= ChunkBlockW'((wait_count_q[grant_wait] + CountW'(15)) >> 4);
        number_q[g]    <= ChunkBlockW'(1);
        index_in_q[g]  <= first;
        weight_in_q[g] <= first;
        sent_q[g]      <= '0;
        ring_q[g][0]   <= wait_block_q[grant_wait];
        weights_q[g]   <= wait_weights_q[grant_wait];
      end else begin
        if (refill && (refill_group == GW'(g))) begin
          number_q[g]                 <= number_q[g] + 1'b1;
          ring_q[g][number_q[g][1:0]] <= free_block;
        end
        if (hit[0]) begin
          index_in_q[g] <= index_in_q[g] + CountW'(arrive_i[0].count);
        end
        if (hit[1]) begin
          weight_in_q[g] <= weight_in_q[g] + CountW'(arrive_i[1].count);
        end
        if (deliver && (deliver_group == GW'(g))) begin
          sent_q[g] <= sent_q[g] + CountW'(cand_count_q[port_index]);
        end
      end
    end
  end

  // Read data arrives a cycle after the address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= deliver;
    end
  end

  always_ff @(posedge clk_i) begin
    if (deliver) begin
      s4_port_q    <= port_index;
      s4_weights_q <= weights_q[deliver_group];
      s4_q         <= '0;
      s4_q.reducer <= RedW'(deliver_group >> SW);
      s4_q.slot    <= SlotW'(deliver_group[SW-1:0]);
      s4_q.win     <= win_q[deliver_group];
      s4_q.job     <= job_q[deliver_group];
      s4_q.bag     <= bag_q[deliver_group];
      s4_q.pos     <= cand_pos_q[port_index];
      s4_q.count   <= cand_count_q[port_index];
      s4_q.last    <= cand_last_q[port_index];
    end
  end

  quad_t s4_quad;

  always_comb begin
    s4_quad     = s4_q;
    s4_quad.err = '0;
    for (int i = 0; i < QuadEntries; i++) begin
      s4_quad.index[i]  = read_index_i[i][IndexW-1:0];
      s4_quad.weight[i] = s4_weights_q ? read_weight_i[i][FpW-1:0] : FpOne;
      if (3'(i) < s4_q.count) begin
        s4_quad.err[i] = read_index_i[i][IndexW] || (s4_weights_q && read_weight_i[i][FpW]);
      end
    end
  end

  // Queue quads for each gather
  logic [P-1:0] quad_fifo_ready;

  for (genvar p = 0; p < P; p++) begin : g_quad
    cur_fifo #(
        .data_t(quad_t),
        .Depth (QuadDepth)
    ) u_quads (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (s4_valid_q && (s4_port_q == p)),
        .in_ready_o (quad_fifo_ready[p]),
        .in_data_i  (s4_quad),
        .out_valid_o(quad_valid_o[p]),
        .out_ready_i(quad_ready_i[p]),
        .out_data_o (quad_o[p]),
        .count_o    (quad_count[p])
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (S == (1 << SW));
    assert (Cfg.idx_blocks >= Cfg.idx_unslotted + G);
  end

  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_valid_o && !ready_ready_i |=> ready_valid_o && $stable(
      ready_win_o
  ));

  a_grant_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_i |-> wait_used_q[grant_wait] && (wait_win_q[grant_wait] == grant_i.win));

  a_grant_idle_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_take |-> !act_q[grant_target]);

  a_grant_whole_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_take |-> !(deliver && cand_last_q[port_index] && deliver_group == grant_target));

  a_refill_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refill |-> act_q[refill_group]);

  a_start_before_refill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_write_q |-> !(refill && (refill_group == start_group_q)));

  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_accept |-> order_ready);

  // The registered report must equal the lookup of the present head
  a_ready_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_valid_o == (head_valid_q && wait_index_done_q[head_q]
      && (wait_weight_done_q[head_q] || !wait_weights_q[head_q])));

  a_ready_win_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_valid_o |-> ready_win_o == wait_win_q[head_q]);

  a_head_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_valid_q |-> !order_valid);

  a_head_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_q |-> wait_used_q[head_q]);

  a_deliver_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deliver |-> eligible[deliver_group]);

  a_offer_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (eligible_q & ~eligible) == '0);

  for (genvar p = 0; p < P; p++) begin : g_cand_check
    a_cand_eligible :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cand_valid_q[p] |-> eligible[cand_group_q[p]] && (port_q[cand_group_q[p]] == PortW'(p)));
  end

  a_quad_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q |-> quad_fifo_ready[s4_port_q]);

  a_held_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      deliver |-> (number_q[deliver_group] - ChunkBlockW'(sent_q[deliver_group][CountW-1:4]))
      <= ChunkBlockW'(4));

  a_arrival_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrive_valid_i[0] && arrive_i[0].granted |->
      index_in_q[GW'(arrive_i[0].ctx)] + CountW'(arrive_i[0].count)
      <= count_q[GW'(arrive_i[0].ctx)]);
`endif

endmodule
