// Row read generation

module cur_gather #(
    parameter cur_pkg::cfg_t Cfg  = cur_pkg::CfgDefault,
    parameter int unsigned   Port = 0
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  cur_pkg::job_t  [      Cfg.jobs-1:0] job_table_i,
    input  logic                                quad_valid_i,
    output logic                                quad_ready_o,
    input  cur_pkg::quad_t                      quad_i,
    output logic                                rd_valid_o,
    input  logic                                rd_ready_i,
    output cur_pkg::rd_t                        rd_o,
    output logic                                stop_valid_o,
    output cur_pkg::stop_t                      stop_o,
    output logic                                issued_valid_o,
    output logic           [ cur_pkg::RedW-1:0] issued_reducer_o,
    output logic           [cur_pkg::SlotW-1:0] issued_slot_o
);

  import cur_pkg::*;

  localparam int unsigned Stages = 6;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned CreditW = $clog2(FifoDepth + Stages + 1);
  localparam int unsigned PageBits = 12;
  localparam int unsigned BeatBits = 6;
  localparam int unsigned RowBytesW = DimW + 3;
  localparam int unsigned JobIdxW = (Cfg.jobs > 1) ? $clog2(Cfg.jobs) : 1;

  // Fields that ride along unchanged
  typedef struct packed {
    logic [RedW-1:0]     reducer;
    logic [SlotW-1:0]    slot;
    logic [WinW-1:0]     win;
    logic [JobW-1:0]     job;
    logic [BagW-1:0]     bag;
    logic [InChunkW-1:0] pos;
    logic [FpW-1:0]      weight;
    logic                chunk_last;
  } tag_t;

  // Entry waiting for the read split
  typedef struct packed {
    rd_kind_e                  kind;
    status_e                   status;
    logic [AddrW-1:0]          addr;
    logic [AddrW-PageBits-1:0] next_page;
    logic [PageBits:0]         end_byte;
    tag_t                      tag;
  } pend_t;

  // Hold two quads per reducer of the port and take their entries in turn
  // The reorder buffer delivers in issue order, so whole chunks issued back to back leave one
  // reducer idle behind the other and run rows of one slot into the adder interlock. Each reducer
  // is also paced to the lines it can take, so the index side keeps several chunks open.
  // An entry enters the pipeline only with room reserved in the split queue, so no stage ever stalls.
  localparam int unsigned Locals = (Cfg.reducers >= Cfg.ports) ?
      (Cfg.reducers + Cfg.ports - 1) / Cfg.ports : 1;
  localparam int unsigned Ways = 2;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned Holders = Ways * Locals;
  localparam int unsigned HolderW = $clog2(Holders);
  localparam int unsigned LocalW = (Locals > 1) ? $clog2(Locals) : 1;
  localparam int unsigned PortShift = $clog2(Cfg.ports);
  localparam int unsigned LanesW = $clog2(Cfg.lanes);
  localparam int unsigned LinesW = LineW + 1;
  localparam int unsigned PaceW = LinesW + 2;
  localparam int unsigned LinePace = 16;
  localparam int unsigned BeatPace = 16;
  // The reducer interlock spaces two rows of one slot by six cycles, however short the rows
  localparam int unsigned SlotSpacing = 6;

  quad_t [            Holders-1:0]             hold_q;
  logic  [            Holders-1:0]             hold_valid_q;
  logic  [            Holders-1:0][       1:0] hold_entry_q;
  logic  [            Holders-1:0][LinesW-1:0] hold_lines_q;
  logic  [            Holders-1:0][BeatBits:0] hold_beats_q;
  logic  [             Locals-1:0][ PaceW-1:0] line_pace_q;
  logic  [              PaceW-1:0]             beat_pace_q;
  logic  [             Locals-1:0][ SlotW-1:0] last_slot_q;
  logic  [             LinesW-1:0]             take_cost;
  logic  [            Holders-1:0]             hold_req;
  logic  [            HolderW-1:0]             hold_index;
  quad_t                                       pick_quad;
  logic  [                    1:0]             entry_q;
  logic                                        entry_last;
  logic                                        take;
  logic                                        credit_ok;
  logic  [            CreditW-1:0]             inflight_q;
  logic  [$clog2(FifoDepth+1)-1:0]             fifo_count;

  // Place an arriving quad among its reducer's quads, never beside its own chunk
  logic  [             LocalW-1:0]             in_local;
  logic  [            HolderW-1:0]             in_base;
  logic  [               Ways-1:0]             in_free;
  logic  [               Ways-1:0]             in_same;
  logic  [               WayW-1:0]             in_way;
  logic                                        in_take;
  logic  [            HolderW-1:0]             in_holder;
  logic  [             LinesW-1:0]             in_lines;
  logic  [             BeatBits:0]             in_beats;
  logic  [          RowBytesW-1:0]             in_row_bytes;

  assign in_local = (Cfg.reducers >= Cfg.ports) ? LocalW'(quad_i.reducer >> PortShift) : '0;
  if (Locals > 1) begin : g_base
    assign in_base = HolderW'(in_local) << WayW;
  end else begin : g_base_single
    logic unused_local;
    assign unused_local = ^in_local;
    assign in_base = '0;
  end

  always_comb begin
    in_way = '0;
    for (int k = Ways - 1; k >= 0; k--) begin
      in_free[k] = !hold_valid_q[in_base+HolderW'(k)];
      in_same[k] = hold_valid_q[in_base+HolderW'(k)] &&
          (hold_q[in_base+HolderW'(k)].slot == quad_i.slot);
      if (in_free[k]) in_way = WayW'(k);
    end
  end

  assign in_take = quad_valid_i && (in_free != '0) && (in_same == '0);
  assign in_holder = in_base + HolderW'(in_way);
  assign quad_ready_o = in_take;
  assign in_row_bytes = row_bytes(
      job_table_i[JobIdxW'(quad_i.job)].desc.row_fmt, job_table_i[JobIdxW'(quad_i.job)].desc.dim
  );
  assign in_lines = LinesW'((job_table_i[JobIdxW'(quad_i.job)].desc.dim + DimW'(Cfg.lanes - 1)) >> LanesW);
  assign in_beats = (BeatBits + 1)'((in_row_bytes + RowBytesW'(RowBeatBytes - 1)) >> BeatBits);

  // Rotate over held quads whose reducer has pace left
  always_comb begin
    for (int h = 0; h < Holders; h++) begin
      hold_req[h] = hold_valid_q[h] && !line_pace_q[h>>WayW][PaceW-1];
    end
  end

  // Rotate over reducers, then over each reducer's own quads
  logic [Locals-1:0]           local_req;
  logic [Locals-1:0]           local_pick;
  logic [LocalW-1:0]           local_index;
  logic [Locals-1:0][WayW-1:0] way_index;

  for (genvar l = 0; l < Locals; l++) begin : g_local
    assign local_req[l] = hold_req[l*Ways+:Ways] != '0;

    cur_rr_arb #(
        .N(Ways)
    ) u_way_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (hold_req[l*Ways+:Ways]),
        .advance_i(take && local_pick[l]),
        /* verilator lint_off PINCONNECTEMPTY */
        .grant_o  (),
        /* verilator lint_on PINCONNECTEMPTY */
        .index_o  (way_index[l])
    );
  end

  cur_rr_arb #(
      .N(Locals)
  ) u_local_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (local_req),
      .advance_i(take),
      .grant_o  (local_pick),
      .index_o  (local_index)
  );

  assign hold_index = HolderW'({local_index, way_index[local_index]});

  assign credit_ok  = (inflight_q + CreditW'(fifo_count)) < CreditW'(FifoDepth);
  assign take       = (hold_req != '0) && credit_ok && !beat_pace_q[PaceW-1];
  assign pick_quad  = hold_q[hold_index];
  assign entry_q    = hold_entry_q[hold_index];
  assign entry_last = ({1'b0, entry_q} == pick_quad.count - 3'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      hold_entry_q <= '0;
    end else begin
      if (take) begin
        hold_entry_q[hold_index] <= entry_q + 2'd1;
        if (entry_last) hold_valid_q[hold_index] <= 1'b0;
      end
      if (in_take) begin
        hold_valid_q[in_holder] <= 1'b1;
        hold_entry_q[in_holder] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) begin
      hold_q[in_holder]       <= quad_i;
      hold_lines_q[in_holder] <= in_lines;
      hold_beats_q[in_holder] <= in_beats;
    end
  end

  // Earn one line a cycle per reducer and one beat a cycle for the port, spend them per entry
  always_comb begin
    take_cost = hold_lines_q[hold_index];
    if ((pick_quad.slot == last_slot_q[local_index]) && (take_cost < LinesW'(SlotSpacing))) begin
      take_cost = LinesW'(SlotSpacing);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_pace_q <= {Locals{PaceW'(LinePace)}};
      beat_pace_q <= PaceW'(BeatPace);
      last_slot_q <= '0;
    end else begin
      if (take) last_slot_q[local_index] <= pick_quad.slot;
      for (int l = 0; l < Locals; l++) begin
        logic [PaceW-1:0] earn;
        logic [PaceW-1:0] spend;
        earn  = PaceW'(line_pace_q[l] != PaceW'(LinePace));
        spend = (take && (local_index == LocalW'(l))) ? PaceW'(take_cost) : '0;
        line_pace_q[l] <= line_pace_q[l] + earn - spend;
      end
      beat_pace_q <= beat_pace_q + PaceW'(beat_pace_q != PaceW'(BeatPace))
          - (take ? PaceW'(hold_beats_q[hold_index]) : '0);
    end
  end

  // Take one entry and its job fields
  logic              s1_valid_q;
  tag_t              s1_tag_q;
  logic              s1_err_q;
  logic [IndexW-1:0] s1_index_q;
  logic [      31:0] s1_row_count_q;
  logic [      31:0] s1_stride_q;
  logic              s1_pad_en_q;
  logic              s1_index64_q;
  logic [IndexW-1:0] s1_pad_index_q;
  logic              s1_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_tag_q.reducer    <= pick_quad.reducer;
      s1_tag_q.slot       <= pick_quad.slot;
      s1_tag_q.win        <= pick_quad.win;
      s1_tag_q.job        <= pick_quad.job;
      s1_tag_q.bag        <= pick_quad.bag;
      s1_tag_q.pos        <= pick_quad.pos + InChunkW'(entry_q);
      s1_tag_q.weight     <= pick_quad.weight[entry_q];
      s1_tag_q.chunk_last <= pick_quad.last && entry_last;
      s1_err_q            <= pick_quad.err[entry_q];
      s1_index_q          <= pick_quad.index[entry_q];
      s1_row_count_q      <= job_table_i[JobIdxW'(pick_quad.job)].desc.row_count;
      s1_stride_q         <= job_table_i[JobIdxW'(pick_quad.job)].desc.row_stride;
      s1_pad_en_q         <= job_table_i[JobIdxW'(pick_quad.job)].desc.pad_en;
      s1_index64_q        <= job_table_i[JobIdxW'(pick_quad.job)].desc.index64;
      s1_pad_index_q      <= job_table_i[JobIdxW'(pick_quad.job)].desc.pad_index;
      s1_abort_q          <= job_table_i[JobIdxW'(pick_quad.job)].desc.bounds_abort;
    end
  end

  // Check bounds and padding, form 16x8 partial products
  logic                  s2_valid_q;
  tag_t                  s2_tag_q;
  logic                  s2_err_q;
  logic                  s2_pad_q;
  logic                  s2_in_range_q;
  logic                  s2_abort_q;
  logic [1:0][3:0][23:0] s2_part_q;
  logic                  s1_pad;

  assign s1_pad = s1_pad_en_q && (s1_index_q[31:0] == s1_pad_index_q[31:0]) &&
      (!s1_index64_q || (s1_index_q[63:32] == s1_pad_index_q[63:32]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_tag_q      <= s1_tag_q;
      s2_err_q      <= s1_err_q;
      s2_pad_q      <= s1_pad;
      s2_in_range_q <= (s1_index_q[63:32] == '0) && (s1_index_q[31:0] < s1_row_count_q);
      s2_abort_q    <= s1_abort_q;
      for (int h = 0; h < 2; h++) begin
        for (int q = 0; q < 4; q++) begin
          s2_part_q[h][q] <= 24'(s1_index_q[16*h+:16]) * 24'(s1_stride_q[8*q+:8]);
        end
      end
    end
  end

  // Classify the entry, add up 16x16 products
  logic                            s3_valid_q;
  tag_t                            s3_tag_q;
  rd_kind_e                        s3_kind_q;
  status_e                         s3_status_q;
  logic                            s3_drop_q;
  logic     [      1:0][1:0][31:0] s3_prod_q;
  logic     [AddrW-1:0]            s3_base_q;
  rd_kind_e                        s2_kind;
  status_e                         s2_status;
  logic                            s2_drop;

  always_comb begin
    s2_kind   = RdRow;
    s2_status = StatusOk;
    s2_drop   = 1'b0;
    if (s2_err_q) begin
      s2_kind   = RdErr;
      s2_status = StatusReadError;
    end else if (s2_pad_q) begin
      s2_kind = RdEnd;
      s2_drop = !s2_tag_q.chunk_last;
    end else if (!s2_in_range_q) begin
      s2_kind   = s2_abort_q ? RdErr : RdZero;
      s2_status = s2_abort_q ? StatusOutOfRange : StatusOk;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_tag_q    <= s2_tag_q;
      s3_kind_q   <= s2_kind;
      s3_status_q <= s2_status;
      s3_drop_q   <= s2_drop;
      s3_base_q   <= job_table_i[JobIdxW'(s2_tag_q.job)].desc.table_base;
      for (int h = 0; h < 2; h++) begin
        for (int k = 0; k < 2; k++) begin
          s3_prod_q[h][k] <= 32'(s2_part_q[h][2*k]) + {s2_part_q[h][2*k+1], 8'd0};
        end
      end
    end
  end

  // Add the cross products, and the table base to the outer products
  logic            s4_valid_q;
  tag_t            s4_tag_q;
  rd_kind_e        s4_kind_q;
  status_e         s4_status_q;
  logic            s4_drop_q;
  logic     [32:0] s4_mid_q;
  logic     [32:0] s4_low_q;
  logic     [31:0] s4_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_tag_q    <= s3_tag_q;
      s4_kind_q   <= s3_kind_q;
      s4_status_q <= s3_status_q;
      s4_drop_q   <= s3_drop_q;
      s4_mid_q    <= 33'(s3_prod_q[0][1]) + 33'(s3_prod_q[1][0]);
      s4_low_q    <= 33'(s3_prod_q[0][0]) + 33'(s3_base_q[31:0]);
      s4_high_q   <= s3_prod_q[1][1] + s3_base_q[63:32];
    end
  end

  // Add the cross products to each half, look up row size
  // The low half's carries are held apart and added to the high half a stage later, so no stage of
  // the row address holds more than one 32-bit add.
  logic                     s5_valid_q;
  tag_t                     s5_tag_q;
  rd_kind_e                 s5_kind_q;
  status_e                  s5_status_q;
  logic                     s5_drop_q;
  logic     [         33:0] s5_low_q;
  logic     [         31:0] s5_high_q;
  logic     [   PageBits:0] s5_last_byte_q;
  logic     [RowBytesW-1:0] s4_row_bytes;

  assign s4_row_bytes = row_bytes(
      job_table_i[JobIdxW'(s4_tag_q.job)].desc.row_fmt, job_table_i[JobIdxW'(s4_tag_q.job)].desc.dim
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_tag_q       <= s4_tag_q;
      s5_kind_q      <= s4_kind_q;
      s5_status_q    <= s4_status_q;
      s5_drop_q      <= s4_drop_q;
      s5_low_q       <= 34'(s4_low_q) + 34'({s4_mid_q[15:0], 16'd0});
      s5_high_q      <= s4_high_q + 32'(s4_mid_q[32:16]);
      s5_last_byte_q <= (PageBits + 1)'(s4_row_bytes - RowBytesW'(1));
    end
  end

  // Carry into the high half
  logic                  s6_valid_q;
  tag_t                  s6_tag_q;
  rd_kind_e              s6_kind_q;
  status_e               s6_status_q;
  logic                  s6_drop_q;
  logic     [ AddrW-1:0] s6_addr_q;
  logic     [PageBits:0] s6_last_byte_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_tag_q       <= s5_tag_q;
      s6_kind_q      <= s5_kind_q;
      s6_status_q    <= s5_status_q;
      s6_drop_q      <= s5_drop_q;
      s6_addr_q      <= {s5_high_q + 32'(s5_low_q[33:32]), s5_low_q[31:0]};
      s6_last_byte_q <= s5_last_byte_q;
    end
  end

  // Count entries between the quad and the split queue
  logic s6_push;

  assign s6_push = s6_valid_q && !s6_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + CreditW'(take) - CreditW'(s6_valid_q);
    end
  end

  // Queue entries with their page end
  pend_t s6_pend;
  pend_t head;
  logic  head_valid;
  logic  head_pop;
  logic  fifo_in_ready;

  always_comb begin
    s6_pend.kind      = s6_kind_q;
    s6_pend.status    = s6_status_q;
    s6_pend.addr      = s6_addr_q;
    s6_pend.next_page = s6_addr_q[AddrW-1:PageBits] + 1'b1;
    s6_pend.end_byte  = {1'b0, s6_addr_q[PageBits-1:0]} + s6_last_byte_q;
    s6_pend.tag       = s6_tag_q;
  end

  cur_fifo #(
      .data_t(pend_t),
      .Depth (FifoDepth)
  ) u_split_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s6_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (s6_pend),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (fifo_count)
  );

  // Report a chunk whose last entry has entered the pipeline
  // Later chunks of the same slot group issue behind it and reach the reducer after it, so split
  // can give the group to the next chunk now instead of after the reducer drains this one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_valid_o <= 1'b0;
    end else begin
      issued_valid_o <= take && entry_last && pick_quad.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      issued_reducer_o <= pick_quad.reducer;
      issued_slot_o    <= pick_quad.slot;
    end
  end

  // Report bounds and index read errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_valid_o <= 1'b0;
    end else begin
      stop_valid_o <= s6_valid_q && (s6_kind_q == RdErr);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q && (s6_kind_q == RdErr)) begin
      stop_o.job    <= s6_tag_q.job;
      stop_o.bag    <= s6_tag_q.bag;
      stop_o.status <= s6_status_q;
    end
  end

  // Split rows at the 4 KB page end
  logic                piece_q;
  logic                page_cross;
  logic [BeatBits-1:0] first_beat;
  logic [BeatBits-1:0] end_beat;
  logic [BeatBits-1:0] page_rest;
  logic [BeatBits-1:0] row_span;
  logic                load;
  rd_t                 rd_next;
  logic                rd_valid_q;

  assign page_cross = head.end_byte[PageBits];
  assign first_beat = head.addr[PageBits-1:BeatBits];
  assign end_beat   = head.end_byte[PageBits-1:BeatBits];
  assign page_rest  = ~first_beat;
  assign row_span   = end_beat - first_beat;
  assign load       = head_valid && (!rd_valid_q || rd_ready_i);
  assign head_pop   = load && ((head.kind != RdRow) || !page_cross || piece_q);

  always_comb begin
    rd_next.kind       = head.kind;
    rd_next.addr       = '0;
    rd_next.len        = '0;
    rd_next.row_first  = 1'b1;
    rd_next.row_last   = 1'b1;
    rd_next.chunk_last = head.tag.chunk_last;
    rd_next.offset     = '0;
    rd_next.reducer    = head.tag.reducer;
    rd_next.slot       = head.tag.slot;
    rd_next.win        = head.tag.win;
    rd_next.job        = head.tag.job;
    rd_next.bag        = head.tag.bag;
    rd_next.pos        = head.tag.pos;
    rd_next.status     = head.status;
    rd_next.weight     = head.tag.weight;
    rd_next.upd        = 1'b0;
    if (head.kind == RdRow) begin
      if (!piece_q) begin
        rd_next.addr   = {head.addr[AddrW-1:BeatBits], {BeatBits{1'b0}}};
        rd_next.offset = head.addr[BeatBits-1:0];
        if (page_cross) begin
          rd_next.len      = {2'b00, page_rest};
          rd_next.row_last = 1'b0;
        end else begin
          rd_next.len = {2'b00, row_span};
        end
      end else begin
        rd_next.addr      = {head.next_page, {PageBits{1'b0}}};
        rd_next.len       = {2'b00, end_beat};
        rd_next.row_first = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      piece_q    <= 1'b0;
    end else begin
      if (load) begin
        rd_valid_q <= 1'b1;
        piece_q    <= !head_pop;
      end else if (rd_ready_i) begin
        rd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      rd_o <= rd_next;
    end
  end

  assign rd_valid_o = rd_valid_q;

`ifndef SYNTHESIS
  a_quad_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quad_valid_i && !quad_ready_o |=> quad_valid_i && $stable(
      quad_i
  ));

  a_quad_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quad_valid_i |-> (32'(quad_i.reducer) < Cfg.reducers) &&
      ((Cfg.reducers >= Cfg.ports) ? (32'(quad_i.reducer) % Cfg.ports == Port)
                                   : (Port % Cfg.reducers == 32'(quad_i.reducer))));

  a_quad_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quad_valid_i |-> quad_i.count inside {[3'd1 : 3'd4]});

  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_o
  ));

  a_split_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s6_push |-> fifo_in_ready);

  a_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q <= CreditW'(Stages));

  // One held quad per chunk, so entries of a chunk leave in index order
  for (genvar h = 0; h < Holders; h++) begin : g_hold_checks
    for (genvar k = 0; k < Holders; k++) begin : g_other
      if ((k != h) && (k >> WayW == h >> WayW)) begin : g_sibling
        a_hold_distinct :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            hold_valid_q[h] && hold_valid_q[k] |-> (hold_q[h].slot != hold_q[k].slot) &&
            (hold_q[h].reducer == hold_q[k].reducer));
      end
    end
  end

  a_take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> hold_valid_q[hold_index] && ({1'b0, entry_q} < pick_quad.count));

  a_read_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && (rd_o.kind == RdRow) |-> (rd_o.addr[BeatBits-1:0] == '0) && (rd_o.len < 8'd64));

  a_read_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && (rd_o.kind == RdRow)
      |-> ({1'b0, rd_o.addr[PageBits-1:BeatBits]} + rd_o.len[BeatBits:0]) < 7'd64);

  a_no_read_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && (rd_o.kind != RdRow) |-> rd_o.row_first && rd_o.row_last);
`endif

endmodule
