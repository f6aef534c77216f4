// Row unpacker

module cur_unpack #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgDefault
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  cur_pkg::job_t  [         Cfg.jobs-1:0] job_table_i,
    input  logic                                   beat_valid_i,
    output logic                                   beat_ready_o,
    input  cur_pkg::beat_t                         beat_i,
    input  logic           [cur_pkg::RowDataW-1:0] beat_data_i,
    output logic                                   line_valid_o,
    input  logic                                   line_ready_i,
    output cur_pkg::line_t                         line_o,
    output logic           [     Cfg.lanes*32-1:0] line_data_o
);

  import cur_pkg::*;

  localparam int unsigned L = Cfg.lanes;
  localparam int unsigned LineBits = L * FpW;
  localparam int unsigned LanesW = $clog2(L);
  localparam int unsigned JobIdxW = (Cfg.jobs > 1) ? $clog2(Cfg.jobs) : 1;
  localparam int unsigned BeatBytes = RowBeatBytes;
  localparam int unsigned WideLineBytes = L * 4;
  localparam int unsigned NarrowLineBytes = L * 2;
  // Room for one line of FP32 plus one incoming beat
  localparam int unsigned Cap = WideLineBytes + BeatBytes;
  localparam int unsigned CountW = $clog2(Cap + 1);
  localparam int unsigned RowBytesW = DimW + 3;
  localparam int unsigned LineCountW = LineW + 1;
  localparam int unsigned InDepth = 4;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned IntLineBytes = L;
  localparam int unsigned NibbleLineBytes = L / 2;
  localparam int unsigned MulStages = 3;
  localparam int unsigned AddStages = 4;
  localparam int unsigned LongStages = MulStages + AddStages + MulStages;
  localparam int unsigned SideStages = MulStages + AddStages;
  // Bytes of a second tail beat that can still hold part of the scale and bias
  localparam int unsigned SpillBytes = 3;
  localparam int unsigned PairW = 32;
  localparam int unsigned GroupLanes = 2;
  localparam int unsigned Groups = (L + GroupLanes - 1) / GroupLanes;
  localparam logic [FpW-1:0] One = 32'h3F80_0000;

  typedef struct packed {
    beat_t               beat;
    logic [RowDataW-1:0] data;
  } in_entry_t;

  typedef struct packed {
    line_t               info;
    logic [LineBits-1:0] data;
  } out_entry_t;

  typedef struct packed {
    logic  valid;
    logic  dequant;
    line_t info;
  } meta_t;

  typedef struct packed {
    logic [FpW-1:0] bias;
    logic [FpW-1:0] weight;
  } side_t;

  // Input FIFO
  localparam int unsigned InCountW = $clog2(InDepth + 1);

  in_entry_t                in_entry;
  logic      [InCountW-1:0] in_count;
  in_entry_t                head_entry;
  beat_t                    head;
  logic                     head_valid;
  logic                     head_ready;

  assign in_entry.beat = beat_i;
  assign in_entry.data = beat_data_i;

  cur_fifo #(
      .data_t(in_entry_t),
      .Depth (InDepth)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid_i),
      .in_ready_o (beat_ready_o),
      .in_data_i  (in_entry),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .out_data_o (head_entry),
      .count_o    (in_count)
  );

  assign head = head_entry.beat;

  // Job fields of a starting row
  logic  [     DimW-1:0] head_dim;
  logic  [          2:0] head_fmt;
  pool_e                 head_pool;
  logic                  head_fp;
  logic  [RowBytesW-1:0] head_row_bytes;
  logic                  head_quant;
  logic                  head_qrow;
  logic  [RowBytesW-1:0] head_data_bytes;
  logic  [          5:0] head_tail_pos;
  logic                  head_tail_two;
  logic                  head_single;
  logic  [RowBytesW-1:0] head_first_bytes;

  assign head_dim = job_table_i[JobIdxW'(head.job)].desc.dim;
  assign head_fmt = job_table_i[JobIdxW'(head.job)].desc.row_fmt;
  assign head_pool = pool_e'(job_table_i[JobIdxW'(head.job)].desc.pool);
  // Take an FP8 row from its first beat, since it has no scale and bias
  assign head_fp = (head.kind == RdRow) &&
      (head_fmt inside {RowFp32, RowFp16, RowBf16, RowE4m3, RowE5m2});
  assign head_row_bytes = RowBytesW'(row_bytes(head_fmt, head_dim));

  // Find the trailing scale and bias of an INT8 or INT4 row
  // The reorder buffer delivers the beat or two beats holding them first, then the row from its
  // first beat on. The data bytes of the first tail beat are appended after the last beat, unless
  // the whole data fits in that beat.
  assign head_quant = head_fmt inside {RowInt8, RowInt4};
  assign head_qrow = (head.kind == RdRow) && head_quant;
  assign head_data_bytes = (head_fmt == RowInt8) ? RowBytesW'(head_dim) :
      ((RowBytesW'(head_dim) + 1'b1) >> 1);
  assign head_tail_pos = head.offset + head_data_bytes[5:0];
  assign head_tail_two = head_tail_pos > 6'd60;
  assign head_single = (RowBytesW'(head.offset) + head_data_bytes) < RowBytesW'(BeatBytes);
  assign head_first_bytes = head_fp ? head_row_bytes : (head_qrow ? head_data_bytes : '0);

  // Row state
  logic                      row_active_q;
  rd_kind_e                  kind_q;
  logic     [           2:0] fmt_q;
  logic                      fp_row_q;
  logic                      quant_q;
  logic                      qrow_q;
  logic                      stream_done_q;
  logic                      tail_left_q;
  logic                      tail_append_q;
  logic                      offset_pending_q;
  logic     [           5:0] offset_q;
  logic     [           5:0] tail_pos_q;
  logic     [  RowDataW-1:0] tail_q;
  logic     [     PairW-1:0] pair_q;
  logic     [      DimW-1:0] dim_q;
  logic     [LineCountW-1:0] lines_q;
  logic     [     LineW-1:0] line_index_q;
  logic                      lines_done_q;
  logic                      recv_done_q;
  logic     [ RowBytesW-1:0] recv_left_q;
  logic                      chunk_last_q;
  status_e                   status_q;
  logic     [     SlotW-1:0] slot_q;
  logic     [      WinW-1:0] win_q;
  logic     [      JobW-1:0] job_q;
  logic     [      BagW-1:0] bag_q;
  logic     [  InChunkW-1:0] pos_q;
  logic     [       FpW-1:0] scale_q;
  logic     [     Cap*8-1:0] buffer_q;
  logic     [    CountW-1:0] count_q;
  logic     [    CountW-1:0] line_bytes_q;

  // Emit lines
  logic                      en;
  (* keep *)logic                      line_en_q;
  logic                      data_row;
  logic                      long_ahead;
  logic                      data_present;
  logic                      emit;
  logic                      emit_last;
  logic                      row_end;
  logic                      line_full;
  logic     [    CountW-1:0] head_line_bytes;
  logic     [    CountW-1:0] rest_count;
  logic     [     Cap*8-1:0] shifted;
  logic     [    CountW-1:0] base_count;

  // Size a line of the starting row
  always_comb begin
    unique case (head_fmt)
      RowFp32: head_line_bytes = CountW'(WideLineBytes);
      RowFp16, RowBf16: head_line_bytes = CountW'(NarrowLineBytes);
      RowInt8, RowE4m3, RowE5m2: head_line_bytes = CountW'(IntLineBytes);
      default: head_line_bytes = CountW'(NibbleLineBytes);
    endcase
  end

  // Wait for the second tail beat, which completes the scale and bias. Hold a line of a non-INT
  // job while a dequantized line could still leave after it.
  assign data_row = fp_row_q || qrow_q;
  assign emit = line_en_q && row_active_q && !lines_done_q && data_present && !tail_left_q &&
      (quant_q || !long_ahead);

  assign line_full = count_q >= line_bytes_q;
  assign rest_count = count_q - line_bytes_q;
  assign data_present = !data_row || line_full || recv_done_q;
  assign emit_last = emit && (LineCountW'(line_index_q) == lines_q - 1'b1);
  assign row_end = row_active_q && (lines_done_q || emit_last) && recv_done_q;

  // Count what stays after a line leaves
  // The line size is registered and the count is compared with it and reduced by it ahead of the
  // emit decision, because the shift count of the appended beat fans out over the whole buffer.
  always_comb begin
    base_count = count_q;
    if (emit) base_count = line_full ? rest_count : '0;
  end

  // Drop a line from the bottom of the buffer
  always_comb begin
    unique case (fmt_q)
      RowFp32: shifted = buffer_q >> (WideLineBytes * 8);
      RowFp16, RowBf16: shifted = buffer_q >> (NarrowLineBytes * 8);
      RowInt8, RowE4m3, RowE5m2: shifted = buffer_q >> (IntLineBytes * 8);
      default: shifted = buffer_q >> (NibbleLineBytes * 8);
    endcase
  end

  // Accept beats
  logic                 room;
  logic                 accept_first;
  logic                 accept_next;
  logic                 append_tail;
  logic                 append;
  logic [ RowDataW-1:0] append_data;
  logic [RowBytesW-1:0] available;
  logic [RowBytesW-1:0] wanted;
  logic [RowBytesW-1:0] take;
  logic [          5:0] offset;

  assign room = 32'(base_count) + BeatBytes <= Cap;
  assign accept_first = head_valid && head.row_first && (!row_active_q || row_end);
  assign accept_next  = head_valid && !head.row_first && row_active_q && !stream_done_q &&
      (!data_row || tail_left_q || room);
  assign head_ready = accept_first || accept_next;

  // Append the data of the first tail beat once the rest of the row is in
  assign append_tail = row_active_q && qrow_q && stream_done_q && tail_append_q && room;
  assign append = (accept_first && (head_fp || (head_qrow && head_single))) ||
      (accept_next && data_row && !tail_left_q) || append_tail;
  assign append_data = append_tail ? tail_q : head_entry.data;

  always_comb begin
    offset = 6'd0;
    if (accept_first) offset = head.offset;
    else if (offset_pending_q) offset = offset_q;
  end

  always_comb begin
    wanted = '0;
    if (append) wanted = accept_first ? head_first_bytes : recv_left_q;
  end

  assign available = RowBytesW'(BeatBytes) - RowBytesW'(offset);
  assign take = (wanted < available) ? wanted : available;

  // Align the beat to the row start, trim it and append it above the held bytes
  logic [RowDataW-1:0] aligned;
  logic [RowDataW-1:0] keep_mask;
  logic [   Cap*8-1:0] base;
  logic [   Cap*8-1:0] placed;
  logic [   Cap*8-1:0] held_mask;
  logic [   Cap*8-1:0] buffer_d;

  assign base      = emit ? shifted : buffer_q;
  assign aligned   = append_data >> {offset, 3'b000};
  assign keep_mask = ~({RowDataW{1'b1}} << {take, 3'b000});
  assign placed    = (Cap * 8)'(aligned & keep_mask) << {base_count, 3'b000};
  // Bytes above the count are never trusted, because the buffer has no reset
  assign held_mask = ~({(Cap * 8) {1'b1}} << {base_count, 3'b000});
  assign buffer_d  = append ? ((base & held_mask) | placed) : base;

  // Keep the first tail beat and pick the scale and bias out of the tail beats
  // A pair that straddles two beats starts in the kept beat and ends in the second one.
  logic                             pair_load;
  logic [                      5:0] pair_pos;
  logic [RowDataW+SpillBytes*8-1:0] pair_window;

  assign pair_load = (accept_first && head_qrow && !head_tail_two) || (accept_next && tail_left_q);
  assign pair_pos = accept_first ? head_tail_pos : tail_pos_q;
  assign pair_window = {head_entry.data[SpillBytes*8-1:0], accept_first ? head_entry.data : tail_q};

  always_ff @(posedge clk_i) begin
    buffer_q <= buffer_d;
    if (accept_first && head_qrow) begin
      tail_q <= head_entry.data;
    end
    if (pair_load) begin
      pair_q <= PairW'(pair_window >> {pair_pos, 3'b000});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_active_q     <= 1'b0;
      kind_q           <= RdRow;
      fmt_q            <= '0;
      fp_row_q         <= 1'b0;
      quant_q          <= 1'b0;
      qrow_q           <= 1'b0;
      stream_done_q    <= 1'b0;
      tail_left_q      <= 1'b0;
      tail_append_q    <= 1'b0;
      offset_pending_q <= 1'b0;
      offset_q         <= '0;
      tail_pos_q       <= '0;
      dim_q            <= '0;
      lines_q          <= '0;
      line_index_q     <= '0;
      lines_done_q     <= 1'b0;
      recv_done_q      <= 1'b0;
      recv_left_q      <= '0;
      chunk_last_q     <= 1'b0;
      status_q         <= StatusOk;
      slot_q           <= '0;
      win_q            <= '0;
      job_q            <= '0;
      bag_q            <= '0;
      pos_q            <= '0;
      scale_q          <= One;
      count_q          <= '0;
      line_bytes_q     <= CountW'(WideLineBytes);
    end else begin
      count_q <= base_count;
      if (emit) begin
        line_index_q <= line_index_q + 1'b1;
        if (emit_last) lines_done_q <= 1'b1;
      end
      if (row_end) begin
        row_active_q <= 1'b0;
      end
      if (accept_first) begin
        row_active_q <= 1'b1;
        kind_q <= head.kind;
        fmt_q <= head_fmt;
        line_bytes_q <= head_line_bytes;
        fp_row_q <= head_fp;
        quant_q <= head_quant;
        qrow_q <= head_qrow;
        stream_done_q <= head.row_last;
        tail_left_q <= head_qrow && head_tail_two;
        tail_append_q <= head_qrow && !head_single && (head_tail_pos != '0);
        offset_pending_q <= head_qrow && !head_single;
        offset_q <= head.offset;
        tail_pos_q <= head_tail_pos;
        dim_q <= head_dim;
        lines_q      <= (head.kind == RdRow || head.kind == RdZero) ?
            LineCountW'((head_dim + DimW'(L - 1)) >> LanesW) : LineCountW'(1);
        line_index_q <= '0;
        lines_done_q <= 1'b0;
        recv_done_q <= head.row_last;
        recv_left_q <= head_first_bytes - take;
        chunk_last_q <= head.chunk_last;
        status_q <= head.status;
        slot_q <= head.slot;
        win_q <= head.win;
        job_q <= head.job;
        bag_q <= head.bag;
        pos_q <= head.pos;
        scale_q <= (head_pool == PoolWeighted && head.kind == RdRow) ? head.weight : One;
        count_q <= base_count + CountW'(take);
      end else if (accept_next) begin
        stream_done_q <= head.row_last;
        recv_done_q   <= head.row_last && !tail_append_q;
        recv_left_q   <= recv_left_q - take;
        tail_left_q   <= 1'b0;
        if (append) offset_pending_q <= 1'b0;
        chunk_last_q <= chunk_last_q || head.chunk_last;
        if (status_q == StatusOk) status_q <= head.status;
        count_q <= base_count + CountW'(take);
      end else if (append_tail) begin
        recv_done_q <= 1'b1;
        recv_left_q <= recv_left_q - take;
        tail_append_q <= 1'b0;
        offset_pending_q <= 1'b0;
        count_q <= base_count + CountW'(take);
      end
    end
  end

  // Widen the elements of the line and mask lanes past the row
  function automatic logic [FpW-1:0] widen_half(logic [15:0] half);
    logic [4:0] lead;
    logic [9:0] fraction;
    if (half[14:10] == 5'd0) begin
      if (half[9:0] == '0) return {half[15], 31'd0};
      // Normalize a subnormal half
      lead = '0;
      for (int i = 0; i < 10; i++) begin
        if (half[i]) lead = 5'(i);
      end
      fraction = half[9:0] << (5'd10 - lead);
      return {half[15], 8'(lead) + 8'd103, fraction, 13'd0};
    end
    if (half[14:10] == 5'h1F) return {half[15], 8'hFF, half[9:0], 13'd0};
    return {half[15], 8'(half[14:10]) + 8'd112, half[9:0], 13'd0};
  endfunction

  function automatic logic [FpW-1:0] code_to_single(logic [7:0] code);
    logic [2:0] lead;
    logic [6:0] fraction;
    if (code == '0) return '0;
    lead = '0;
    for (int i = 0; i < 8; i++) begin
      if (code[i]) lead = 3'(i);
    end
    fraction = 7'(code << (3'd7 - lead));
    return {1'b0, 8'(lead) + 8'd127, fraction, 16'd0};
  endfunction

  // Widen an E4M3 code
  // E4M3 has no infinity, so S.1111.000 to S.1111.110 are finite and only S.1111.111 is NaN.
  function automatic logic [FpW-1:0] widen_e4m3(logic [7:0] code);
    if (code[6:0] == 7'h7F) return Fp32QNaN;
    if (code[6:3] == 4'd0) begin
      if (code[2]) return {code[7], 8'd120, code[1:0], 21'd0};
      if (code[1]) return {code[7], 8'd119, code[0], 22'd0};
      if (code[0]) return {code[7], 8'd118, 23'd0};
      return {code[7], 31'd0};
    end
    return {code[7], 8'(code[6:3]) + 8'd120, code[2:0], 20'd0};
  endfunction

  // Widen an E5M2 code
  function automatic logic [FpW-1:0] widen_e5m2(logic [7:0] code);
    if (code[6:2] == 5'h1F) return (code[1:0] == 2'd0) ? {code[7], 8'hFF, 23'd0} : Fp32QNaN;
    if (code[6:2] == 5'd0) begin
      if (code[1]) return {code[7], 8'd112, code[0], 22'd0};
      if (code[0]) return {code[7], 8'd111, 23'd0};
      return {code[7], 31'd0};
    end
    return {code[7], 8'(code[6:2]) + 8'd112, code[1:0], 21'd0};
  endfunction

  logic  [LineBits-1:0] widened;
  logic  [LineBits-1:0] factor;
  logic  [     FpW-1:0] pair_scale;
  side_t                emit_side;
  line_t                emit_info;

  assign pair_scale       = widen_half(pair_q[15:0]);
  assign emit_side.bias   = widen_half(pair_q[31:16]);
  assign emit_side.weight = scale_q;

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      logic [15:0] half;
      logic [FpW-1:0] value;
      logic in_row;
      half = buffer_q[lane*16+:16];
      unique case (fmt_q)
        RowFp32: value = buffer_q[lane*32+:32];
        RowFp16: value = widen_half(half);
        RowBf16: value = {half, 16'd0};
        RowInt8: value = code_to_single(buffer_q[lane*8+:8]);
        RowE4m3: value = widen_e4m3(buffer_q[lane*8+:8]);
        RowE5m2: value = widen_e5m2(buffer_q[lane*8+:8]);
        default: value = code_to_single({4'd0, buffer_q[lane*4+:4]});
      endcase
      in_row = data_row && (((DimW'(line_index_q) << LanesW) + DimW'(lane)) < dim_q);
      widened[lane*32+:32] = in_row ? value : '0;
      if (quant_q) factor[lane*32+:32] = pair_scale;
      else factor[lane*32+:32] = in_row ? scale_q : One;
    end
  end

  always_comb begin
    emit_info            = '0;
    emit_info.kind       = kind_q;
    emit_info.line       = line_index_q;
    emit_info.row_last   = LineCountW'(line_index_q) == lines_q - 1'b1;
    emit_info.chunk_last = chunk_last_q;
    emit_info.status     = status_q;
    emit_info.slot       = slot_q;
    emit_info.win        = win_q;
    emit_info.job        = job_q;
    emit_info.bag        = bag_q;
    emit_info.pos        = pos_q;
  end

  // Multiply by the weight, or by the scale in an INT job
  // Every lane passes through a multiplier (by 1.0 when unweighted), which makes every NaN
  // canonical.
  meta_t [  LongStages:0] meta_q;
  side_t [SideStages-1:0] side_q;
  logic  [  LineBits-1:0] operand_q;
  logic  [  LineBits-1:0] factor_q;
  logic  [  LineBits-1:0] product;
  logic  [  LineBits-1:0] sum;
  logic  [  LineBits-1:0] result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else if (en) begin
      meta_q <= {meta_q[LongStages-1:0], {emit, quant_q, emit_info}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      operand_q <= widened;
      factor_q  <= factor;
      side_q    <= {side_q[SideStages-2:0], emit_side};
    end
  end

  // Keep a line of an FP job from overtaking a dequantized line
  always_comb begin
    long_ahead = 1'b0;
    for (int stage = 0; stage < LongStages - MulStages; stage++) begin
      long_ahead |= meta_q[stage].valid && meta_q[stage].dequant;
    end
  end

  // Hold the last weight stage once per group of lanes, so that no register drives every
  // multiplier. The copies are kept apart in synthesis, since equal registers would otherwise be
  // joined.
  (* keep *) logic [Groups-1:0][FpW-1:0] weight_copy_q;

  always_ff @(posedge clk_i) begin
    if (en) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        weight_copy_q[group] <= side_q[SideStages-1].weight;
      end
    end
  end

  // Add the bias, then multiply by the weight
  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    cur_fp_mul u_mul (
        .clk_i(clk_i),
        .en_i (en),
        .a_i  (operand_q[lane*32+:32]),
        .b_i  (factor_q[lane*32+:32]),
        .y_o  (product[lane*32+:32])
    );

    cur_fp_add u_bias (
        .clk_i(clk_i),
        .en_i (en),
        .a_i  (product[lane*32+:32]),
        .b_i  (side_q[MulStages].bias),
        .y_o  (sum[lane*32+:32])
    );

    cur_fp_mul u_weight (
        .clk_i(clk_i),
        .en_i (en),
        .a_i  (sum[lane*32+:32]),
        .b_i  (weight_copy_q[lane/GroupLanes]),
        .y_o  (result[lane*32+:32])
    );
  end

  // Clear lanes past the row of a dequantized line
  line_t                long_info;
  logic  [    DimW-1:0] long_dim;
  logic  [LineBits-1:0] long_data;

  assign long_info = meta_q[LongStages].info;
  assign long_dim  = job_table_i[JobIdxW'(long_info.job)].desc.dim;

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      logic in_row;
      in_row = (long_info.kind == RdRow) &&
          (((DimW'(long_info.line) << LanesW) + DimW'(lane)) < long_dim);
      long_data[lane*32+:32] = in_row ? result[lane*32+:32] : '0;
    end
  end

  // Output buffer
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  out_entry_t                 push_entry;
  out_entry_t                 pop_entry;
  logic                       push;
  logic                       push_ready;
  logic       [OutCountW-1:0] out_count;

  logic                       short_push;
  logic                       long_push;

  assign short_push      = meta_q[MulStages].valid && !meta_q[MulStages].dequant;
  assign long_push       = meta_q[LongStages].valid && meta_q[LongStages].dequant;
  assign push            = en && (short_push || long_push);
  assign push_entry.info = long_push ? long_info : meta_q[MulStages].info;
  assign push_entry.data = long_push ? long_data : product;

  // Register the enable from the output buffer's next count, in two copies. The line buffer's
  // emit, shift and append form the unit's longest path, so they take a copy of their own rather
  // than a branch of the enable tree that stalls every pipeline stage.
  logic                 out_pop;
  logic [OutCountW-1:0] out_count_next;
  (* keep *)logic                 en_q;

  assign out_pop        = line_valid_o && line_ready_i;
  assign out_count_next = out_count + OutCountW'(push) - OutCountW'(out_pop);
  assign en             = en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q      <= 1'b1;
      line_en_q <= 1'b1;
    end else begin
      en_q      <= out_count_next != OutCountW'(OutDepth);
      line_en_q <= out_count_next != OutCountW'(OutDepth);
    end
  end

  cur_fifo #(
      .data_t(out_entry_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_entry),
      .out_valid_o(line_valid_o),
      .out_ready_i(line_ready_i),
      .out_data_o (pop_entry),
      .count_o    (out_count)
  );

  assign line_o      = pop_entry.info;
  assign line_data_o = pop_entry.data;

`ifndef SYNTHESIS
  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
      beat_i
  ) && $stable(
      beat_data_i
  ));

  a_line_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_valid_o && !line_ready_i |=> line_valid_o && $stable(
      line_o
  ) && $stable(
      line_data_o
  ));

  for (genvar lane = 0; lane < L; lane++) begin : g_canonical
    a_line_nan_canonical :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        line_valid_o && (line_data_o[lane*32+23+:8] == 8'hFF) && (line_data_o[lane*32+:23] != '0)
        |-> line_data_o[lane*32+:32] == 32'h7FC0_0000);
  end

  a_continuation_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid && !head.row_first |-> row_active_q);

  a_enable_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      en_q == (out_count != OutCountW'(OutDepth)) && line_en_q == en_q);

  a_in_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_count <= InCountW'(InDepth));

  a_push_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(short_push && long_push));

  a_pair_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && qrow_q |-> !tail_left_q);

  a_row_starts_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_first |-> base_count == '0);

  a_tail_append_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) append_tail |-> recv_left_q == take);

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready);

  a_line_bytes_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_bytes_q == ((fmt_q == RowFp32) ? CountW'(WideLineBytes) :
      (fmt_q inside {RowFp16, RowBf16}) ? CountW'(NarrowLineBytes) :
      (fmt_q inside {RowInt8, RowE4m3, RowE5m2}) ? CountW'(IntLineBytes) :
      CountW'(NibbleLineBytes)));

  a_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Cap));

  // Check that an FP8 row has no scale and bias beat and takes the short path
  logic head_fp8;
  logic fp8_q;

  assign head_fp8 = fmt_fp8(head_fmt);
  assign fp8_q = fmt_fp8(fmt_q);

  a_fp8_no_scale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_first && head.kind == RdRow && head_fp8 |->
      head_fp && !head_qrow && head_first_bytes == head_row_bytes);

  a_fp8_short_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_active_q && fp8_q |-> !quant_q && !qrow_q && !tail_left_q && !tail_append_q);

  // Check that FP8 widening gives only the canonical NaN
  for (genvar lane = 0; lane < L; lane++) begin : g_fp8_canonical
    a_fp8_widened_canonical :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        emit && fp8_q && (widened[lane*32+23+:8] == 8'hFF) && (widened[lane*32+:23] != '0)
        |-> widened[lane*32+:32] == Fp32QNaN);
  end

  a_row_bytes_arrive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_active_q && recv_done_q |-> recv_left_q == '0);
`endif

endmodule
