// Row update path control

module cur_update_row_ctl #(
    // The row path has no build parameters of its own
    /* verilator lint_off UNUSEDPARAM */
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgTraining
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   ctx_valid_i,
    output logic                                                   ctx_ready_o,
    input  cur_update_pkg::rctx_t                                  ctx_i,
    input  logic                                                   beat_valid_i,
    output logic                                                   beat_ready_o,
    input  cur_pkg::beat_t                                         beat_i,
    input  logic                   [        cur_pkg::RowDataW-1:0] beat_data_i,
    output logic                                                   line_valid_o,
    input  logic                                                   line_ready_i,
    output cur_update_pkg::gline_t                                 line_o,
    input  logic                                                   gline_valid_i,
    input  logic                   [cur_update_pkg::LineDataW-1:0] gline_data_i,
    output logic                                                   wcmd_valid_o,
    input  logic                                                   wcmd_ready_i,
    output cur_pkg::wcmd_t                                         wcmd_o,
    output logic                                                   wdata_valid_o,
    input  logic                                                   wdata_ready_i,
    output cur_pkg::wdata_t                                        wdata_o,
    output logic                                                   done_valid_o,
    output cur_update_pkg::rdone_t                                 done_o,
    output logic                                                   lane_en_o,
    output logic                   [cur_update_pkg::LineDataW-1:0] lane_value_o,
    output logic                   [cur_update_pkg::LineDataW-1:0] lane_grad_o,
    output logic                   [             cur_pkg::FpW-1:0] lane_scale_o,
    output logic                   [             cur_pkg::FpW-1:0] lane_rate_o,
    input  logic                   [cur_update_pkg::LineDataW-1:0] lane_updated_i
);

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam int unsigned Lanes = UpdLanes;
  localparam int unsigned LanesW = $clog2(Lanes);
  localparam int unsigned HalfBits = RowDataW / 2;
  localparam int unsigned LineCountW = RowLineW + 1;
  localparam int unsigned CtxDepth = 128;
  localparam int unsigned BeatDepth = 2;
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned WriteDepth = 2;
  // G lines requested and not yet used; the gradient unit cannot stall its answers
  localparam int unsigned GradCredits = 8;
  localparam int unsigned CreditW = $clog2(GradCredits + 1);
  localparam int unsigned RowsW = 6;
  localparam int unsigned LastStage = 2 * LaneMulStages + LaneAddStages;

  typedef struct packed {
    logic [GradSlotW-1:0] slot;
    logic [DimW-1:0]      dim;
  } lreq_t;

  typedef struct packed {
    logic [HazW-1:0]  entry;
    logic [AddrW-1:0] addr;
    logic             bf16;
    logic [DimW-1:0]  dim;
    logic [FpW-1:0]   scale;
    logic [FpW-1:0]   rate;
  } row_ctx_t;

  typedef struct packed {
    beat_t               beat;
    logic [RowDataW-1:0] data;
  } in_entry_t;

  // Row fields that travel with every vector
  typedef struct packed {
    logic                first;
    logic                last;
    logic                bf16;
    logic                high;
    logic                err;
    logic                poison;
    logic [5:0]          offset;
    logic [WrBytesW-1:0] bytes;
    logic [HazW-1:0]     entry;
  } vmeta_t;

  typedef struct packed {
    logic [LineDataW-1:0] data;
    vmeta_t               meta;
  } out_entry_t;

  typedef struct packed {
    logic [RowDataW-1:0] data;
    logic                last;
    logic [HazW-1:0]     entry;
    logic                err;
    logic                poison;
  } write_entry_t;

  // Queue the contexts for the G requests and for the row beats
  logic     ctx_room;
  logic     lreq_room;
  logic     ctx_push;
  lreq_t    lreq_in;
  logic     lreq_valid;
  logic     lreq_pop;
  lreq_t    lreq;
  logic     rctx_valid;
  logic     rctx_pop;
  row_ctx_t rctx_in;
  row_ctx_t rctx;

  assign ctx_ready_o   = ctx_room && lreq_room;
  assign ctx_push      = ctx_valid_i && ctx_ready_o;
  assign lreq_in.slot  = ctx_i.slot;
  assign lreq_in.dim   = ctx_i.dim;
  assign rctx_in.entry = ctx_i.entry;
  assign rctx_in.addr  = ctx_i.addr;
  assign rctx_in.bf16  = ctx_i.bf16;
  assign rctx_in.dim   = ctx_i.dim;
  assign rctx_in.scale = ctx_i.scale;
  assign rctx_in.rate  = ctx_i.rate;

  cur_update_queue #(
      .data_t(row_ctx_t),
      .Depth (CtxDepth)
  ) u_ctx_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_push),
      .in_ready_o (ctx_room),
      .in_data_i  (rctx_in),
      .out_valid_o(rctx_valid),
      .out_ready_i(rctx_pop),
      .out_data_o (rctx)
  );

  cur_update_queue #(
      .data_t(lreq_t),
      .Depth (CtxDepth)
  ) u_line_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_push),
      .in_ready_o (lreq_room),
      .in_data_i  (lreq_in),
      .out_valid_o(lreq_valid),
      .out_ready_i(lreq_pop),
      .out_data_o (lreq)
  );

  // Request the G lines of each row ahead of its beats
  logic [  RowLineW-1:0] line_index_q;
  logic [LineCountW-1:0] lreq_lines;
  logic [   CreditW-1:0] outstanding_q;
  logic                  line_fire;
  logic                  grad_pop;

  assign lreq_lines   = LineCountW'((DimW'(lreq.dim) + DimW'(Lanes - 1)) >> LanesW);
  assign line_valid_o = lreq_valid && (outstanding_q != CreditW'(GradCredits));
  assign line_o.slot  = lreq.slot;
  assign line_o.line  = line_index_q;
  assign line_fire    = line_valid_o && line_ready_i;
  assign lreq_pop     = line_fire && (LineCountW'(line_index_q) == lreq_lines - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_index_q  <= '0;
      outstanding_q <= '0;
    end else begin
      if (line_fire) begin
        line_index_q <= lreq_pop ? '0 : line_index_q + 1'b1;
      end
      outstanding_q <= outstanding_q + CreditW'(line_fire) - CreditW'(grad_pop);
    end
  end

  // Hold the returned G lines
  logic                 grad_valid;
  logic                 grad_room;
  logic [LineDataW-1:0] grad;

  cur_fifo #(
      .data_t(logic [LineDataW-1:0]),
      .Depth (GradCredits)
  ) u_grad_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (gline_valid_i),
      .in_ready_o (grad_room),
      .in_data_i  (gline_data_i),
      .out_valid_o(grad_valid),
      .out_ready_i(grad_pop),
      .out_data_o (grad),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Take the row beats
  in_entry_t beat_entry;
  in_entry_t head_entry;
  // Row beats use only their row flags, offset and status
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t     head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      head_valid;
  logic      head_pop;

  assign beat_entry.beat = beat_i;
  assign beat_entry.data = beat_data_i;

  cur_fifo #(
      .data_t(in_entry_t),
      .Depth (BeatDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid_i),
      .in_ready_o (beat_ready_o),
      .in_data_i  (beat_entry),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign head = head_entry.beat;

  // Start a row with its context and queue its write command
  logic                   cmd_room;
  logic                   can_start;
  logic                   align_in_valid;
  logic                   align_in_ready;
  logic                   row_start;
  logic                   head_err;
  logic  [  WrBytesW-1:0] rctx_bytes;
  // Only the parity of the vector count is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [LineCountW-1:0] rctx_vectors;
  /* verilator lint_on UNUSEDSIGNAL */
  wcmd_t                  cmd_in;

  assign head_err       = head.status == StatusReadError;
  assign rctx_bytes     = rctx.bf16 ? WrBytesW'({rctx.dim, 1'b0}) : WrBytesW'({rctx.dim, 2'b00});
  assign rctx_vectors   = LineCountW'((DimW'(rctx.dim) + DimW'(Lanes - 1)) >> LanesW);
  assign can_start      = rctx_valid && cmd_room;
  assign align_in_valid = head_valid && (!head.row_first || can_start);
  assign head_pop       = align_in_valid && align_in_ready;
  assign row_start      = head_pop && head.row_first;
  assign rctx_pop       = row_start;
  assign cmd_in.addr    = rctx.addr;
  assign cmd_in.bytes   = rctx_bytes;
  assign cmd_in.tag     = {WrTagRow, rctx.entry};

  // Row fields for the chunks of the row now leaving the realigner
  logic                row_bf16_q;
  logic                row_single_q;
  logic                row_err_q;
  logic                row_straddle_q;
  logic [         5:0] row_offset_q;
  logic [WrBytesW-1:0] row_bytes_q;
  logic [    HazW-1:0] row_entry_q;
  logic [     FpW-1:0] row_scale_q;
  logic [     FpW-1:0] row_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_bf16_q     <= 1'b0;
      row_single_q   <= 1'b0;
      row_err_q      <= 1'b0;
      row_straddle_q <= 1'b0;
      row_offset_q   <= '0;
      row_bytes_q    <= '0;
      row_entry_q    <= '0;
      row_scale_q    <= '0;
      row_rate_q     <= '0;
    end else if (head_pop) begin
      if (row_start) begin
        row_bf16_q     <= rctx.bf16;
        row_single_q   <= rctx_vectors[0];
        row_err_q      <= head_err;
        row_straddle_q <= rctx.bf16 ? head.offset[0] : (head.offset[1:0] != '0);
        row_offset_q   <= head.offset;
        row_bytes_q    <= rctx_bytes;
        row_entry_q    <= rctx.entry;
        row_scale_q    <= rctx.scale;
        row_rate_q     <= rctx.rate;
      end else if (head_err) begin
        row_err_q <= 1'b1;
      end
    end
  end

  // Realign the row into element chunks of 64 bytes
  logic                align_valid;
  logic                align_first;
  logic                align_last;
  logic [RowDataW-1:0] align_data;
  logic                chunk_ready;

  cur_update_align #(
      .Reverse(1'b0)
  ) u_align_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (align_in_valid),
      .in_ready_o (align_in_ready),
      .in_first_i (head.row_first),
      .in_last_i  (head.row_last),
      .in_offset_i(head.offset),
      .in_bytes_i (rctx_bytes),
      .in_data_i  (head_entry.data),
      .out_valid_o(align_valid),
      .out_ready_i(chunk_ready),
      .out_first_o(align_first),
      .out_last_o (align_last),
      .out_data_o (align_data)
  );

  // Chunk register
  logic                  chunk_valid_q;
  logic   [RowDataW-1:0] chunk_data_q;
  vmeta_t                chunk_meta_q;
  logic                  chunk_single_q;
  logic   [     FpW-1:0] chunk_scale_q;
  logic   [     FpW-1:0] chunk_rate_q;
  logic                  chunk_done;
  vmeta_t                chunk_meta;

  assign chunk_ready = !chunk_valid_q || chunk_done;

  // Write beat k holds the bytes of read beat k, so its poison bit covers the row's read beats up
  // to k. It also takes beat k + 1 when elements straddle beats, because the element across the
  // boundary is then computed partly from that beat.
  always_comb begin
    chunk_meta        = '0;
    chunk_meta.first  = align_first;
    chunk_meta.last   = align_last;
    chunk_meta.bf16   = row_bf16_q;
    chunk_meta.err    = row_err_q || (head_pop && !head.row_first && head_err);
    chunk_meta.poison = row_err_q || (row_straddle_q && head_pop && !head.row_first && head_err);
    chunk_meta.offset = row_offset_q;
    chunk_meta.bytes  = row_bytes_q;
    chunk_meta.entry  = row_entry_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
    end else if (chunk_ready) begin
      chunk_valid_q <= align_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_ready && align_valid) begin
      chunk_data_q   <= align_data;
      chunk_meta_q   <= chunk_meta;
      chunk_single_q <= row_single_q;
      chunk_scale_q  <= row_scale_q;
      chunk_rate_q   <= row_rate_q;
    end
  end

  // Issue one vector of 16 lanes a cycle: a whole FP32 chunk or half a BF16 chunk
  logic                   en;
  logic                   half_q;
  logic                   issue;
  logic                   chunk_whole;
  logic   [LineDataW-1:0] vector;
  vmeta_t                 vector_meta;

  assign chunk_whole = !chunk_meta_q.bf16 || half_q || (chunk_meta_q.last && chunk_single_q);
  assign issue       = en && chunk_valid_q && grad_valid;
  assign chunk_done  = issue && chunk_whole;
  assign grad_pop    = issue;

  always_comb begin
    logic [HalfBits-1:0] half;
    half = half_q ? chunk_data_q[RowDataW-1:HalfBits] : chunk_data_q[HalfBits-1:0];
    for (int lane = 0; lane < Lanes; lane++) begin
      vector[lane*FpW+:FpW] = chunk_meta_q.bf16 ? {half[lane*16+:16], 16'd0} :
          chunk_data_q[lane*FpW+:FpW];
    end
  end

  always_comb begin
    vector_meta       = chunk_meta_q;
    vector_meta.first = chunk_meta_q.first && !half_q;
    vector_meta.last  = chunk_meta_q.last && chunk_whole;
    vector_meta.high  = chunk_meta_q.bf16 && half_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
    end else if (issue) begin
      half_q <= !chunk_whole;
    end
  end

  // Carry the row fields beside the lanes, which take G times scale, times rate, then subtract
  // the step from v
  logic   [  LastStage:0] valid_q;
  vmeta_t [  LastStage:0] meta_q;
  logic   [LineDataW-1:0] updated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[LastStage-1:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      meta_q <= {meta_q[LastStage-1:0], vector_meta};
    end
  end

  assign lane_en_o    = en;
  assign lane_value_o = vector;
  assign lane_grad_o  = grad;
  assign lane_scale_o = chunk_scale_q;
  assign lane_rate_o  = chunk_rate_q;
  assign updated      = lane_updated_i;

  // Round BF16 results to nearest even into the low half
  // The adder returns every NaN as 0x7FC00000, which rounds to the BF16 canonical NaN as it is.
  function automatic logic [15:0] round_bf16(logic [FpW-1:0] value);
    logic round_up;
    round_up = value[15] && ((value[14:0] != '0) || value[16]);
    return value[31:16] + 16'(round_up);
  endfunction

  out_entry_t out_in;

  always_comb begin
    out_in.meta = meta_q[LastStage];
    out_in.data = updated;
    if (meta_q[LastStage].bf16) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        out_in.data[lane*16+:16] = round_bf16(updated[lane*FpW+:FpW]);
      end
    end
  end

  // Results wait here, and the pipeline stops while this buffer is full
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic                       out_push;
  logic                       out_room;
  logic                       out_valid;
  logic                       out_pop;
  out_entry_t                 out_head;
  logic       [OutCountW-1:0] out_count;

  assign out_push = en && valid_q[LastStage];
  assign en       = out_count != OutCountW'(OutDepth);

  cur_fifo #(
      .data_t(out_entry_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_room),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  // Pair BF16 halves into chunks
  logic                  pack_hold;
  logic                  pack_valid;
  logic                  pack_first;
  logic   [RowDataW-1:0] pack_data;
  logic                  pack_ready;
  logic   [HalfBits-1:0] low_q;
  logic                  low_first_q;
  vmeta_t                out_meta;

  assign out_meta   = out_head.meta;
  assign pack_hold  = out_meta.bf16 && !out_meta.high && !out_meta.last;
  assign pack_valid = out_valid && !pack_hold;
  assign pack_first = out_meta.high ? low_first_q : out_meta.first;
  assign out_pop    = out_valid && (pack_hold || pack_ready);

  always_comb begin
    if (!out_meta.bf16) begin
      pack_data = out_head.data;
    end else if (out_meta.high) begin
      pack_data = {out_head.data[HalfBits-1:0], low_q};
    end else begin
      pack_data = {{HalfBits{1'b0}}, out_head.data[HalfBits-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_first_q <= 1'b0;
    end else if (out_valid && pack_hold) begin
      low_first_q <= out_meta.first;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid && pack_hold) begin
      low_q <= out_head.data[HalfBits-1:0];
    end
  end

  // Realign the chunks back to memory layout
  logic                        write_room;
  logic                        write_valid;
  logic                        write_last;
  logic         [RowDataW-1:0] write_data;
  logic                        flush_q;
  logic         [    HazW-1:0] flush_entry_q;
  logic                        flush_err_q;
  logic                        pack_fire;
  write_entry_t                write_in;

  cur_update_align #(
      .Reverse(1'b1)
  ) u_align_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pack_valid),
      .in_ready_o (pack_ready),
      .in_first_i (pack_first),
      .in_last_i  (out_meta.last),
      .in_offset_i(out_meta.offset),
      .in_bytes_i (out_meta.bytes),
      .in_data_i  (pack_data),
      .out_valid_o(write_valid),
      .out_ready_i(write_room),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_first_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_last_o (write_last),
      .out_data_o (write_data)
  );

  // Keep the row's entry and error for a last beat that follows the last chunk
  assign pack_fire = pack_valid && pack_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q       <= 1'b0;
      flush_entry_q <= '0;
      flush_err_q   <= 1'b0;
    end else begin
      if (write_valid && write_room && write_last) begin
        flush_q <= 1'b0;
      end
      if (pack_fire && out_meta.last) begin
        flush_q       <= !write_last;
        flush_entry_q <= out_meta.entry;
        flush_err_q   <= out_meta.err;
      end
    end
  end

  assign write_in.data = write_data;
  assign write_in.last = write_last;
  assign write_in.entry = flush_q ? flush_entry_q : out_meta.entry;
  assign write_in.err = flush_q ? flush_err_q : out_meta.err;
  assign write_in.poison = flush_q ? flush_err_q : out_meta.poison;

  // Write commands and data, with no data before its command
  logic                     cmd_fire;
  logic                     write_head_valid;
  write_entry_t             write_head;
  logic                     wdata_fire;
  logic         [RowsW-1:0] cmds_open_q;

  cur_fifo #(
      .data_t(wcmd_t),
      .Depth (CmdDepth)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (row_start),
      .in_ready_o (cmd_room),
      .in_data_i  (cmd_in),
      .out_valid_o(wcmd_valid_o),
      .out_ready_i(wcmd_ready_i),
      .out_data_o (wcmd_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  cur_fifo #(
      .data_t(write_entry_t),
      .Depth (WriteDepth)
  ) u_write_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (write_valid),
      .in_ready_o (write_room),
      .in_data_i  (write_in),
      .out_valid_o(write_head_valid),
      .out_ready_i(wdata_fire),
      .out_data_o (write_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cmd_fire       = wcmd_valid_o && wcmd_ready_i;
  assign wdata_valid_o  = write_head_valid && (cmds_open_q != '0);
  assign wdata_fire     = wdata_valid_o && wdata_ready_i;
  assign wdata_o.data   = write_head.data;
  assign wdata_o.last   = write_head.last;
  assign wdata_o.poison = write_head.poison;

  // Report a row once its command and last beat are taken
  logic   done_valid_q;
  rdone_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmds_open_q  <= '0;
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      cmds_open_q  <= cmds_open_q + RowsW'(cmd_fire) - RowsW'(wdata_fire && write_head.last);
      done_valid_q <= wdata_fire && write_head.last;
      if (wdata_fire && write_head.last) begin
        done_q.entry <= write_head.entry;
        done_q.err   <= write_head.err;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;

`ifndef SYNTHESIS
  a_grad_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gline_valid_i |-> grad_room);

  a_credits_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= CreditW'(GradCredits));

  a_out_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_room);

  a_line_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_valid_o && !line_ready_i |=> line_valid_o && $stable(
      line_o
  ));

  a_wcmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wcmd_valid_o && !wcmd_ready_i |=> wcmd_valid_o && $stable(
      wcmd_o
  ));

  a_wdata_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdata_valid_o && !wdata_ready_i |=> wdata_valid_o && $stable(
      wdata_o
  ));

  a_cmds_open_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmds_open_q == '1 && cmd_fire));

  a_low_half_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid && out_meta.bf16 && out_meta.high |-> !out_meta.first);

  // Track the first failing read beat of each row in flight
  localparam int unsigned TrackW = 7;
  localparam int unsigned TrackRows = 2 ** TrackW;
  localparam int unsigned TrackBeatW = 7;

  logic [    TrackW-1:0]                 track_in_q;
  logic [    TrackW-1:0]                 track_out_q;
  logic [    TrackW-1:0]                 track_row;
  logic [ TrackRows-1:0]                 track_failed_q;
  logic [ TrackRows-1:0]                 track_straddle_q;
  logic [ TrackRows-1:0][TrackBeatW-1:0] track_beat_q;
  logic [TrackBeatW-1:0]                 in_beat_q;
  logic [TrackBeatW-1:0]                 in_beat;
  logic [TrackBeatW-1:0]                 out_beat_q;
  logic [  TrackBeatW:0]                 reach;
  logic                                  expect_poison;

  assign in_beat = head.row_first ? '0 : in_beat_q;
  assign track_row = head.row_first ? track_in_q : track_in_q - 1'b1;
  assign reach = {1'b0, out_beat_q} + (TrackBeatW + 1)'(track_straddle_q[track_out_q]);
  assign expect_poison = track_failed_q[track_out_q] && (reach >= {1'b0, track_beat_q[track_out_q]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_in_q       <= '0;
      track_out_q      <= '0;
      track_failed_q   <= '0;
      track_straddle_q <= '0;
      track_beat_q     <= '0;
      in_beat_q        <= '0;
      out_beat_q       <= '0;
    end else begin
      if (head_pop) begin
        in_beat_q <= in_beat + 1'b1;
        if (head.row_first) begin
          track_in_q                  <= track_in_q + 1'b1;
          track_failed_q[track_row]   <= head_err;
          track_straddle_q[track_row] <= rctx.bf16 ? head.offset[0] : (head.offset[1:0] != '0);
          track_beat_q[track_row]     <= '0;
        end else if (head_err && !track_failed_q[track_row]) begin
          track_failed_q[track_row] <= 1'b1;
          track_beat_q[track_row]   <= in_beat;
        end
      end
      if (wdata_fire) begin
        out_beat_q <= write_head.last ? '0 : out_beat_q + 1'b1;
        if (write_head.last) begin
          track_out_q <= track_out_q + 1'b1;
        end
      end
    end
  end

  // A write beat is poisoned exactly when it holds a byte computed from a failed read beat
  a_poison_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdata_valid_o |-> wdata_o.poison == expect_poison);

  a_flush_meta_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_q && pack_valid |-> !pack_ready);
`endif

endmodule
