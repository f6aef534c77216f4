// Pooled row post-processing and packing

module cur_post #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgDefault
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  cur_pkg::job_t    [              Cfg.jobs-1:0] job_table_i,
    input  logic                                          pooled_valid_i,
    output logic                                          pooled_ready_o,
    input  cur_pkg::pooled_t                              pooled_i,
    input  logic             [Cfg.lanes*cur_pkg::FpW-1:0] pooled_data_i,
    output logic                                          obeat_valid_o,
    input  logic                                          obeat_ready_i,
    output cur_pkg::obeat_t                               obeat_o,
    output logic             [     cur_pkg::RowDataW-1:0] obeat_data_o
);

  import cur_pkg::*;

  localparam int unsigned JobIdxW = (Cfg.jobs > 1) ? $clog2(Cfg.jobs) : 1;
  localparam int unsigned L = Cfg.lanes;
  localparam int unsigned LineBits = L * FpW;
  localparam int unsigned BeatBytes = RowDataW / 8;
  localparam int unsigned ByteW = $clog2(BeatBytes);
  localparam bit WideLine = (LineBits > RowDataW);
  localparam int unsigned WideW = $clog2(2 * RowDataW);

  // FP32 to BF16, round to nearest even
  function automatic logic [15:0] to_bf16(logic [31:0] x);
    logic round_up;
    if (x[30:23] == 8'hFF && x[22:0] != '0) return Bf16QNaN;
    round_up = x[15] && ((x[14:0] != '0) || x[16]);
    return x[31:16] + 16'(round_up);
  endfunction

  // FP32 to FP16, round to nearest even, overflow to infinity
  function automatic logic [15:0] to_fp16(logic [31:0] x);
    logic        sign;
    logic [ 7:0] exponent;
    logic [23:0] significand;
    logic [ 4:0] shift;
    logic [14:0] kept;
    logic [23:0] rest;
    logic [23:0] half;
    logic        round_up;
    logic [14:0] magnitude;
    sign = x[31];
    exponent = x[30:23];
    significand = {1'b1, x[22:0]};
    if (exponent == 8'hFF) return (x[22:0] != '0) ? Fp16QNaN : {sign, 15'h7C00};
    if (exponent > 8'd142) return {sign, 15'h7C00};
    if (exponent >= 8'd113) begin
      // Normal range: keep ten fraction bits
      round_up  = x[12] && ((x[11:0] != '0) || x[13]);
      magnitude = {5'(exponent - 8'd112), x[22:13]} + 15'(round_up);
      return {sign, magnitude};
    end
    if (exponent < 8'd102) return {sign, 15'h0000};
    // Subnormal range: the significand moves 14 to 24 places right
    shift = 5'(8'd126 - exponent);
    kept = 15'(significand >> shift);
    rest = significand & ((24'd1 << shift) - 1'b1);
    half = 24'd1 << (shift - 1'b1);
    round_up = ((rest & half) != '0) && ((rest & (half - 1'b1)) != '0 || kept[0]);
    magnitude = kept + 15'(round_up);
    return {sign, magnitude};
  endfunction

  // Line fields kept past the converter
  typedef struct packed {
    logic             job_end;
    logic [JobW-1:0]  job;
    logic [BagW-1:0]  bag;
    logic [LineW-1:0] line;
    logic             last;
    logic             zeroed;
    status_e          status;
    logic [BagW-1:0]  error_bag;
    logic [31:0]      error_pos;
    logic [BagW-1:0]  bags;
  } stage_t;

  localparam int unsigned MetaW = $bits(stage_t);
  localparam int unsigned CountW = LenW;
  localparam int unsigned SigW = 25;
  localparam int unsigned FracBits = 25;
  localparam int unsigned RecipLat = FracBits + 2;
  localparam int unsigned CopyLat = 1;
  localparam int unsigned LineLat = RecipLat + CopyLat;
  localparam int unsigned MulLat = 3;
  localparam int unsigned MeanLat = LineLat + MulLat;
  localparam int unsigned DelayWords = 32;
  localparam int unsigned DelayW = $clog2(DelayWords);
  // Reciprocal copies, each for a group of lanes
  localparam int unsigned GroupLanes = 4;
  localparam int unsigned Groups = (L + GroupLanes - 1) / GroupLanes;
  // Delay line slices of five 46-bit register-file columns, each with its own pointers
  localparam int unsigned DelayBits = LineBits + MetaW;
  localparam int unsigned SliceBits = 5 * 46;
  localparam int unsigned Slices = (DelayBits + SliceBits - 1) / SliceBits;
  localparam logic [31:0] FpOne = 32'h3F80_0000;

  // Mean: lines of mean jobs are scaled by fl(1/count). Other lines skip the pipeline
  // while it is empty, so they keep their order and avoid the reciprocal latency.
  logic                 advance;
  logic                 take;
  logic                 mean_job;
  logic                 bypass;
  logic   [MeanLat-1:0] mean_valid_q;
  stage_t               input_meta;
  logic                 use_mean;
  logic   [ CountW-1:0] count;
  logic   [        4:0] lead;
  logic   [   SigW-1:0] normalized;

  assign advance = !mean_valid_q[MeanLat-1] || take;
  assign mean_job = (job_table_i[JobIdxW'(pooled_i.job)].desc.pool == PoolMean) && !pooled_i.job_end;
  assign bypass = (mean_valid_q == '0) && !mean_job;
  assign pooled_ready_o = bypass ? take : advance;
  assign count = pooled_i.count;
  assign use_mean = (job_table_i[JobIdxW'(pooled_i.job)].desc.pool == PoolMean) && (count != '0);
  assign input_meta = '{
          job_end: pooled_i.job_end,
          job: pooled_i.job,
          bag: pooled_i.bag,
          line: pooled_i.line,
          last: pooled_i.last,
          zeroed: pooled_i.zeroed,
          status: pooled_i.status,
          error_bag: pooled_i.error_bag,
          error_pos: pooled_i.error_pos,
          bags: pooled_i.bags
      };

  // Find the leading one of the count
  always_comb begin
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < CountW; bit_index++) begin
      if (count[bit_index]) lead = 5'(bit_index);
    end
  end

  assign normalized = SigW'(count << (5'd24 - lead));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_valid_q <= '0;
    end else if (advance) begin
      mean_valid_q <= {mean_valid_q[MeanLat-2:0], pooled_valid_i && !bypass};
    end
  end

  // Reciprocal by restoring division of 2^25 by the normalized count, one bit a stage
  logic [    SigW:0] rem_q    [FracBits+1];
  logic [FracBits:0] quot_q   [FracBits+1];
  logic [  SigW-1:0] divisor_q[FracBits+1];
  logic [       4:0] lead_q   [FracBits+1];
  logic              exact_q  [FracBits+1];
  logic              unit_q   [FracBits+1];
  logic [      31:0] recip_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      rem_q[0]     <= (SigW + 1)'(1 << SigW) - (SigW + 1)'(normalized);
      quot_q[0]    <= (FracBits + 1)'(1);
      divisor_q[0] <= normalized;
      lead_q[0]    <= lead;
      exact_q[0]   <= (normalized == SigW'(1 << (SigW - 1)));
      unit_q[0]    <= !use_mean;
      for (int unsigned stage = 1; stage <= FracBits; stage++) begin
        logic [SigW:0] doubled;
        doubled = {rem_q[stage-1][SigW-1:0], 1'b0};
        if (doubled >= (SigW + 1)'(divisor_q[stage-1])) begin
          rem_q[stage]  <= doubled - (SigW + 1)'(divisor_q[stage-1]);
          quot_q[stage] <= {quot_q[stage-1][FracBits-1:0], 1'b1};
        end else begin
          rem_q[stage]  <= doubled;
          quot_q[stage] <= {quot_q[stage-1][FracBits-1:0], 1'b0};
        end
        divisor_q[stage] <= divisor_q[stage-1];
        lead_q[stage]    <= lead_q[stage-1];
        exact_q[stage]   <= exact_q[stage-1];
        unit_q[stage]    <= unit_q[stage-1];
      end
    end
  end

  // Round the quotient to 24 bits, nearest even
  logic [FracBits:0] quotient;
  logic [      24:0] rounded;
  logic              round_up;

  assign quotient = quot_q[FracBits];
  assign round_up = quotient[1] && (quotient[0] || (rem_q[FracBits] != '0) || quotient[2]);
  assign rounded  = {1'b0, quotient[FracBits:2]} + 25'(round_up);

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (unit_q[FracBits]) begin
        recip_q <= FpOne;
      end else if (exact_q[FracBits]) begin
        recip_q <= {1'b0, 8'(8'd127 - 8'(lead_q[FracBits])), 23'd0};
      end else if (rounded[24]) begin
        recip_q <= {1'b0, 8'(8'd127 - 8'(lead_q[FracBits])), 23'd0};
      end else begin
        recip_q <= {1'b0, 8'(8'd126 - 8'(lead_q[FracBits])), rounded[22:0]};
      end
    end
  end

  // Copy the reciprocal once per group of lanes, so that no register drives every multiplier.
  // The copies are kept apart in synthesis, since equal registers would otherwise be joined.
  (* keep *) logic [Groups-1:0][31:0] recip_copy_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int unsigned group = 0; group < Groups; group++) recip_copy_q[group] <= recip_q;
    end
  end

  // Hold the lines in a RAM until the reciprocal copies are ready. Every slice of the RAM has
  // its own write and read pointers, kept apart in synthesis, so that no pointer drives the
  // address pins of every macro, and the read pointer needs no subtraction. The register files'
  // read data arrives late in the cycle, so it is registered before the multipliers, and the
  // read runs one word ahead to keep the line's latency.
  localparam int unsigned ReadLead = LineLat - 2;

  logic   [DelayBits-1:0]             delay_wdata;
  logic   [DelayBits-1:0]             delayed;
  logic   [DelayBits-1:0]             delayed_q;
  stage_t                             delayed_meta;
  stage_t                             meta_q       [MulLat];
  logic   [ LineBits-1:0]             scaled;

  (* keep *)logic   [   Slices-1:0][DelayW-1:0] write_ptr_q;
  (* keep *)logic   [   Slices-1:0][DelayW-1:0] read_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= {Slices{DelayW'(DelayWords - ReadLead)}};
    end else if (advance) begin
      for (int unsigned slice = 0; slice < Slices; slice++) begin
        write_ptr_q[slice] <= write_ptr_q[slice] + 1'b1;
        read_ptr_q[slice]  <= read_ptr_q[slice] + 1'b1;
      end
    end
  end

  assign delay_wdata = {input_meta, pooled_data_i};

  for (genvar slice = 0; slice < Slices; slice++) begin : g_delay
    localparam int unsigned Low = slice * SliceBits;
    localparam int unsigned Width = (DelayBits - Low < SliceBits) ? DelayBits - Low : SliceBits;

    cur_ram_1r1w #(
        .Words(DelayWords),
        .Width(Width)
    ) u_delay (
        .clk_i       (clk_i),
        .write_i     (advance),
        .write_addr_i(write_ptr_q[slice]),
        .wdata_i     (delay_wdata[Low+:Width]),
        .read_i      (advance),
        .read_addr_i (read_ptr_q[slice]),
        .rdata_o     (delayed[Low+:Width])
    );
  end

  always_ff @(posedge clk_i) begin
    if (advance) delayed_q <= delayed;
  end

  assign delayed_meta = delayed_q[LineBits+:MetaW];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      meta_q[0] <= delayed_meta;
      for (int unsigned stage = 1; stage < MulLat; stage++) meta_q[stage] <= meta_q[stage-1];
    end
  end

  for (genvar lane = 0; lane < L; lane++) begin : g_scale
    cur_fp_mul u_mul (
        .clk_i(clk_i),
        .en_i (advance),
        .a_i  (delayed_q[lane*32+:32]),
        .b_i  (recip_copy_q[lane/GroupLanes]),
        .y_o  (scaled[lane*32+:32])
    );
  end

  // Stage 1: convert
  logic                      convert_valid_q;
  logic                      convert_ready;
  stage_t                    convert_q;
  logic     [2*RowDataW-1:0] line_wide;
  logic     [  LineBits-1:0] convert_data_q;
  logic                      convert_half_q;
  logic     [      DimW-1:0] convert_dim_q;
  logic     [  LineBits-1:0] converted;
  out_fmt_e                  format;
  logic                      mean_valid;
  stage_t                    mean_meta;
  logic                      stage_valid;
  stage_t                    stage_meta;
  logic     [  LineBits-1:0] stage_data;

  assign mean_valid = mean_valid_q[MeanLat-1];
  assign mean_meta = meta_q[MulLat-1];
  assign stage_valid = mean_valid || (pooled_valid_i && bypass);
  assign stage_meta = mean_valid ? mean_meta : input_meta;
  assign stage_data = mean_valid ? scaled : pooled_data_i;
  assign format = out_fmt_e'(job_table_i[JobIdxW'(stage_meta.job)].desc.out_fmt);
  assign take = !convert_valid_q || convert_ready;

  always_comb begin
    converted = stage_data;
    if (format != OutFp32) begin
      converted = '0;
      for (int lane = 0; lane < L; lane++) begin
        converted[lane*16+:16] = (format == OutBf16) ? to_bf16(stage_data[lane*32+:32]) :
            to_fp16(stage_data[lane*32+:32]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      convert_valid_q <= 1'b0;
    end else if (take) begin
      convert_valid_q <= stage_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid && take) begin
      convert_q      <= stage_meta;
      convert_data_q <= converted;
      convert_half_q <= (format != OutFp32);
      convert_dim_q  <= job_table_i[JobIdxW'(stage_meta.job)].desc.dim;
    end
  end

  // Stage 2: pack lines into beats, every bag from byte 0
  logic                   beat_valid_q;
  obeat_t                 beat_q;
  logic   [ RowDataW-1:0] beat_data_q;
  logic   [ RowDataW-1:0] assembly_q;
  logic   [    ByteW-1:0] fill_q;
  logic                   upper_q;
  logic                   out_free;
  logic   [         31:0] line_bytes;
  logic   [         31:0] bag_bytes;
  logic   [    ByteW-1:0] tail_bytes;
  logic   [BeatBytes-1:0] tail_keep;
  logic                   line_done;
  logic                   emit;
  logic                   emit_last;
  logic   [ RowDataW-1:0] merged;

  assign out_free   = !beat_valid_q || obeat_ready_i;
  assign line_bytes = convert_half_q ? 32'(L * 2) : 32'(L * 4);
  assign bag_bytes  = convert_half_q ? 32'(convert_dim_q) * 2 : 32'(convert_dim_q) * 4;
  assign tail_bytes = ByteW'(bag_bytes);
  assign tail_keep  = (tail_bytes == '0) ? '1 : BeatBytes'((65'(1) << tail_bytes) - 1'b1);

  // Place the converted line at the fill position. The byte offset is cut to ByteW bits, which
  // is exact because a piece never starts past the end of the beat, and keeps the part-select
  // inside line_wide.
  assign line_wide  = (2 * RowDataW)'(convert_data_q);

  always_comb begin
    merged = (fill_q == '0) ? '0 : assembly_q;
    if (convert_half_q || !WideLine) begin
      for (int unsigned piece = 0; piece < BeatBytes / 16; piece++) begin
        if ((piece * 16 >= 32'(fill_q)) && (piece * 16 < 32'(fill_q) + line_bytes)) begin
          merged[piece*128+:128] = line_wide[WideW'({ByteW'(piece*16-32'(fill_q)), 3'b000})+:128];
        end
      end
    end else begin
      merged = upper_q ? line_wide[2*RowDataW-1:RowDataW] : line_wide[RowDataW-1:0];
    end
  end

  // A wide FP32 line gives two beats, the second only when the bag reaches it
  always_comb begin
    line_done = 1'b1;
    emit      = 1'b0;
    emit_last = 1'b0;
    if (convert_valid_q && !convert_q.job_end) begin
      if (!convert_half_q && WideLine) begin
        emit = 1'b1;
        line_done = upper_q || (convert_q.last &&
            (32'(convert_q.line) * line_bytes + BeatBytes >= bag_bytes));
        emit_last = convert_q.last && line_done;
      end else begin
        emit      = convert_q.last || (32'(fill_q) + line_bytes == BeatBytes);
        emit_last = convert_q.last;
      end
    end
  end

  assign convert_ready = out_free && (line_done || convert_q.job_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      fill_q       <= '0;
      upper_q      <= 1'b0;
    end else begin
      if (obeat_ready_i) begin
        beat_valid_q <= 1'b0;
      end
      if (convert_valid_q && out_free) begin
        if (convert_q.job_end) begin
          beat_valid_q <= 1'b1;
        end else begin
          beat_valid_q <= emit;
          if (emit) begin
            fill_q <= '0;
          end else begin
            fill_q <= ByteW'(32'(fill_q) + line_bytes);
          end
          upper_q <= !line_done;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (convert_valid_q && out_free) begin
      assembly_q <= emit ? '0 : merged;
      if (convert_q.job_end || emit) begin
        beat_q.job_end   <= convert_q.job_end;
        beat_q.job       <= convert_q.job;
        beat_q.bag       <= convert_q.bag;
        beat_q.last      <= emit_last;
        beat_q.zeroed    <= convert_q.zeroed;
        beat_q.keep      <= (emit_last && !convert_q.job_end) ? tail_keep : '1;
        beat_q.status    <= convert_q.status;
        beat_q.error_bag <= convert_q.error_bag;
        beat_q.error_pos <= convert_q.error_pos;
        beat_q.bags      <= convert_q.bags;
        beat_data_q      <= convert_q.job_end ? '0 : merged;
      end
    end
  end

  assign obeat_valid_o = beat_valid_q;
  assign obeat_o       = beat_q;
  assign obeat_data_o  = beat_data_q;

`ifndef SYNTHESIS
  a_recip_normal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && mean_valid_q[FracBits] && !unit_q[FracBits] && !exact_q[FracBits]
      |-> rounded[24] || rounded[23]);
  a_delay_distance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_ptr_q[0] - read_ptr_q[0] == DelayW'(ReadLead));
  for (genvar slice = 1; slice < Slices; slice++) begin : g_slice_checks
    a_slice_pointers :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_ptr_q[slice] == write_ptr_q[0] && read_ptr_q[slice] == read_ptr_q[0]);
  end
  a_bypass_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pooled_valid_i && bypass |-> !mean_valid);
  a_pooled_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pooled_valid_i && !pooled_ready_o |=> pooled_valid_i && $stable(
      pooled_i
  ));
  a_obeat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      obeat_valid_o && !obeat_ready_i |=> obeat_valid_o && $stable(
      obeat_o
  ) && $stable(
      obeat_data_o
  ));
  a_token_at_beat_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      convert_valid_q && convert_q.job_end |-> fill_q == '0 && !upper_q);
  a_line_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      convert_valid_q && !convert_q.job_end && (convert_half_q || !WideLine)
      |-> 32'(fill_q) + line_bytes <= BeatBytes);
`endif

endmodule
