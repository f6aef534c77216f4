// Test plan cover points of the inference top

module tb_cover
  import cur_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input apb_req_t                     apb_req_i,
    input idx_axi_req_t                 idx_axi_req_o,
    input idx_axi_rsp_t                 idx_axi_rsp_i,
    input row_axi_req_t [Cfg.ports-1:0] row_axi_req_o,
    input row_axi_rsp_t [Cfg.ports-1:0] row_axi_rsp_i,
    input axis_req_t                    axis_req_o,
    input axis_rsp_t                    axis_rsp_i,
    input job_t         [ Cfg.jobs-1:0] job_table,
    input logic                         job_start_valid,
    input logic                         job_start_ready,
    input logic         [     JobW-1:0] job_start,
    input logic                         bag_valid,
    input logic                         bag_ready,
    input bag_t                         bag,
    input logic         [Cfg.ports-1:0] quad_valid,
    input logic         [Cfg.ports-1:0] quad_ready,
    input quad_t        [Cfg.ports-1:0] quad,
    input logic         [Cfg.ports-1:0] rd_valid,
    input logic         [Cfg.ports-1:0] rd_ready,
    input rd_t          [Cfg.ports-1:0] rd,
    input logic                         cpl_wr_valid,
    input logic                         cpl_wr_ready,
    input cpl_wr_t                      cpl_wr
);

  localparam int unsigned P = Cfg.ports;
  localparam int unsigned SlotsTotal = Cfg.reducers * Cfg.slots;

  // Bag length classes against the job's chunk size
  localparam int unsigned LenEmpty = 0;
  localparam int unsigned LenOne = 1;
  localparam int unsigned LenBelowChunk = 2;
  localparam int unsigned LenChunk = 3;
  localparam int unsigned LenChunkPlusOne = 4;
  localparam int unsigned LenFewChunks = 5;
  localparam int unsigned LenManyChunks = 6;
  localparam int unsigned LenOverSlots = 7;

  function automatic int unsigned len_class(logic [LenW-1:0] len,
                                            logic [Log2ChunkW-1:0] log2_chunk);
    longint unsigned chunk;
    longint unsigned chunks;
    chunk  = 64'd1 << log2_chunk;
    chunks = (longint'(len) + chunk - 1) >> log2_chunk;
    if (len == 0) return LenEmpty;
    if (len == 1) return LenOne;
    if (len < chunk) return LenBelowChunk;
    if (len == chunk) return LenChunk;
    if (len == chunk + 1) return LenChunkPlusOne;
    if (chunks <= 8) return LenFewChunks;
    if (chunks <= SlotsTotal) return LenManyChunks;
    return LenOverSlots;
  endfunction

  // Job fields at job start
  covergroup cg_job with function sample (desc_t desc);
    cp_log2_chunk: coverpoint desc.log2_chunk {
      bins c16 = {4};
      bins c32 = {5};
      bins c64 = {6};
      bins c128 = {7};
      bins c256 = {8};
      bins c512 = {9};
      bins c1024 = {10};
      bins c2048 = {11};
      bins c4096 = {12};
    }
    cp_dim: coverpoint desc.dim {
      bins one = {1};
      bins short = {[2 : 16]};
      bins middle = {[17 : 1022]};
      bins d1023 = {1023};
      bins d1024 = {1024};
    }
    cp_dim_odd: coverpoint desc.dim[0] {bins odd = {1};}
    cp_row_fmt: coverpoint desc.row_fmt {
      bins fp32 = {0};
      bins fp16 = {1};
      bins bf16 = {2};
      bins int8 = {3};
      bins int4 = {4};
      bins e4m3 = {5};
      bins e5m2 = {6};
    }
    cp_pool: coverpoint desc.pool {
      bins sum = {0}; bins weighted = {1}; bins mean = {2}; bins max = {3};
    }
    cp_out_fmt: coverpoint desc.out_fmt {bins fp32 = {0}; bins bf16 = {1}; bins fp16 = {2};}
    cp_table_odd: coverpoint desc.table_base[0] {bins odd_base = {1};}
    cp_stride_odd: coverpoint desc.row_stride[0] {bins odd_stride = {1};}
    cp_offset64: coverpoint desc.offset64 {bins off32 = {0}; bins off64 = {1};}
    cp_index64: coverpoint desc.index64 {bins idx32 = {0}; bins idx64 = {1};}
    cp_weights: coverpoint desc.weights_en {bins with_weights = {1};}
    cp_padding: coverpoint desc.pad_en {bins pad_enabled = {1};}
    cp_bounds: coverpoint desc.bounds_abort {bins zero_policy = {0}; bins abort_policy = {1};}
    cp_irq: coverpoint desc.irq_en {bins irq_enabled = {1};}
  endgroup

  // Bag stream entries, lengths against C
  covergroup cg_bag with function sample (int unsigned len_cls);
    cp_len: coverpoint len_cls {
      bins empty = {LenEmpty};
      bins one = {LenOne};
      bins below_c = {LenBelowChunk};
      bins exact_c = {LenChunk};
      bins c_plus_one = {LenChunkPlusOne};
      bins multi_chunk = {LenFewChunks};
      bins many_chunks = {LenManyChunks};
      bins over_all_slots = {LenOverSlots};
    }
  endgroup

  // End of a job's bag stream
  covergroup cg_end with function sample (logic [7:0] status);
    cp_end_status: coverpoint status {
      bins ok = {8'h00};
      bins offset_order = {8'h02};
      bins bag_too_long = {8'h03};
      bins read_error = {8'h05};
      bins aborted = {8'h06};
    }
  endgroup

  // Completion records as written
  covergroup cg_cpl with function sample (cpl_rec_t rec);
    cp_status: coverpoint rec.status {
      bins ok = {8'h00};
      bins desc_error = {8'h01};
      bins offset_order = {8'h02};
      bins bag_too_long = {8'h03};
      bins out_of_range = {8'h04};
      bins read_error = {8'h05};
      bins aborted = {8'h06};
    }
    cp_zeroed: coverpoint rec.zeroed {bins zeroed = {1};}
  endgroup

  // Read errors on the index port, by stream
  covergroup cg_idx_err with function sample (logic [IdxIdW-1:0] id);
    cp_id: coverpoint id {
      bins descriptor = {0}; bins offsets = {1}; bins indices = {2}; bins weights = {3};
    }
  endgroup

  cg_job     job_cov = new;
  cg_bag     bag_cov = new;
  cg_end     end_cov = new;
  cg_cpl     cpl_cov = new;
  cg_idx_err idx_err_cov = new;

  // Sample on handshakes
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (job_start_valid && job_start_ready) job_cov.sample(job_table[job_start].desc);
      if (bag_valid && bag_ready) begin
        if (bag.last) end_cov.sample(bag.status);
        else bag_cov.sample(len_class(bag.len, job_table[bag.job].desc.log2_chunk));
      end
      if (cpl_wr_valid && cpl_wr_ready) cpl_cov.sample(cpl_wr.rec);
      if (idx_axi_rsp_i.r_valid && idx_axi_req_o.r_ready && idx_axi_rsp_i.r.resp[1])
        idx_err_cov.sample(idx_axi_rsp_i.r.id);
    end
  end

  // Padding entries delivered to a gather
  logic [P-1:0] pad_seen;
  always_comb begin
    for (int p = 0; p < P; p++) begin
      pad_seen[p] = 1'b0;
      for (int k = 0; k < QuadEntries; k++) begin
        if (k < quad[p].count && job_table[quad[p].job].desc.pad_en &&
            quad[p].index[k] == job_table[quad[p].job].desc.pad_index)
          pad_seen[p] = 1'b1;
      end
    end
  end

  // Outstanding row reads per port, cleared on the clock so that the cycle which first sees reset
  // still holds the traffic from before it
  int unsigned row_outstanding   [P];
  logic        reads_outstanding;
  always @(posedge clk_i) begin
    for (int p = 0; p < P; p++) begin
      if (!rst_ni) row_outstanding[p] <= 0;
      else
        row_outstanding[p] <= row_outstanding[p] +
            ((row_axi_req_o[p].ar_valid && row_axi_rsp_i[p].ar_ready) ? 1 : 0) -
            ((row_axi_rsp_i[p].r_valid && row_axi_req_o[p].r_ready && row_axi_rsp_i[p].r.last) ? 1 : 0);
    end
  end
  always_comb begin
    reads_outstanding = 1'b0;
    for (int p = 0; p < P; p++) if (row_outstanding[p] != 0) reads_outstanding = 1'b1;
  end

  // Traffic one cycle back, because the outputs drop as soon as reset is asserted
  logic rst_seen;
  logic rst_prev;
  logic stream_prev;
  logic index_prev;
  initial rst_seen = 1'b0;
  always @(posedge clk_i) begin
    rst_prev    <= rst_ni;
    stream_prev <= axis_req_o.tvalid;
    index_prev  <= idx_axi_req_o.ar_valid || idx_axi_req_o.aw_valid;
    if (!rst_ni) rst_seen <= 1'b1;
  end

  // Per-port events, one sample for each event seen on a port in a cycle
  localparam int unsigned EvArStall = 0;
  localparam int unsigned EvSlverr = 1;
  localparam int unsigned EvSplit4k = 2;
  localparam int unsigned EvZeroed = 3;
  localparam int unsigned EvEndPadding = 4;
  localparam int unsigned EvOutOfRangeAbort = 5;
  localparam int unsigned EvRobStall = 6;
  localparam int unsigned EvPadding = 7;

  covergroup cg_port with function sample (int unsigned event_kind, int unsigned port);
    cp_event: coverpoint event_kind {
      bins ar_backpressure = {EvArStall};
      bins slverr = {EvSlverr};
      bins split_4k = {EvSplit4k};
      bins zeroed_row = {EvZeroed};
      bins chunk_end_padding = {EvEndPadding};
      bins out_of_range_abort = {EvOutOfRangeAbort};
      bins rob_backpressure = {EvRobStall};
      bins padding_entry = {EvPadding};
    }
    cp_port: coverpoint port {bins p0 = {0}; bins p1 = {1}; bins p2 = {2}; bins p3 = {3};}
    event_x_port: cross cp_event, cp_port;
  endgroup

  cg_port port_cov = new;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < P; p++) begin
        if (row_axi_req_o[p].ar_valid && !row_axi_rsp_i[p].ar_ready) port_cov.sample(EvArStall, p);
        if (row_axi_rsp_i[p].r_valid && row_axi_req_o[p].r_ready &&
            row_axi_rsp_i[p].r.resp == AxiRespSlverr)
          port_cov.sample(EvSlverr, p);
        if (rd_valid[p] && rd_ready[p]) begin
          if (rd[p].kind == RdRow && rd[p].row_first && !rd[p].row_last)
            port_cov.sample(EvSplit4k, p);
          if (rd[p].kind == RdZero) port_cov.sample(EvZeroed, p);
          if (rd[p].kind == RdEnd) port_cov.sample(EvEndPadding, p);
          if (rd[p].kind == RdErr && rd[p].status == StatusOutOfRange)
            port_cov.sample(EvOutOfRangeAbort, p);
        end
        if (rd_valid[p] && !rd_ready[p]) port_cov.sample(EvRobStall, p);
        if (quad_valid[p] && quad_ready[p] && pad_seen[p]) port_cov.sample(EvPadding, p);
      end
    end
  end

  // Index port
  c_idx_ar_backpressure :
  cover property (@(posedge clk_i) rst_ni && idx_axi_req_o.ar_valid && !idx_axi_rsp_i.ar_ready);
  c_idx_aw_backpressure :
  cover property (@(posedge clk_i) rst_ni && idx_axi_req_o.aw_valid && !idx_axi_rsp_i.aw_ready);
  c_idx_w_backpressure :
  cover property (@(posedge clk_i) rst_ni && idx_axi_req_o.w_valid && !idx_axi_rsp_i.w_ready);
  c_idx_b_slverr :
  cover property (@(posedge clk_i) rst_ni && idx_axi_rsp_i.b_valid && idx_axi_req_o.b_ready &&
                  idx_axi_rsp_i.b.resp == AxiRespSlverr);

  // Output stream
  c_stream_backpressure :
  cover property (@(posedge clk_i) rst_ni && axis_req_o.tvalid && !axis_rsp_i.tready);
  c_stream_zeroed_bag :
  cover property (@(posedge clk_i) rst_ni && axis_req_o.tvalid && axis_rsp_i.tready && axis_req_o.tuser.zeroed);
  c_stream_partial_keep :
  cover property (@(posedge clk_i) rst_ni && axis_req_o.tvalid && axis_rsp_i.tready && axis_req_o.tlast &&
                  !(&axis_req_o.tkeep));
  c_stream_ring_change :
  cover property (@(posedge clk_i) rst_ni && axis_req_o.tvalid && axis_rsp_i.tready &&
                  axis_req_o.tuser.ring != 0);

  // Resets
  c_reset_with_reads_outstanding :
  cover property (@(posedge clk_i) rst_prev && !rst_ni && reads_outstanding);
  c_reset_with_stream_valid :
  cover property (@(posedge clk_i) rst_prev && !rst_ni && stream_prev);
  c_reset_with_index_requests :
  cover property (@(posedge clk_i) rst_prev && !rst_ni && index_prev);
  c_apb_first_cycle_after_reset :
  cover property (@(posedge clk_i) rst_seen && !rst_prev && rst_ni && apb_req_i.psel);

endmodule

// The internal streams live in the shared core below the top
bind cur_sls_infer tb_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .apb_req_i      (apb_req_i),
    .idx_axi_req_o  (idx_axi_req_o),
    .idx_axi_rsp_i  (idx_axi_rsp_i),
    .row_axi_req_o  (row_axi_req_o),
    .row_axi_rsp_i  (row_axi_rsp_i),
    .axis_req_o     (axis_req_o),
    .axis_rsp_i     (axis_rsp_i),
    .job_table      (job_table),
    .job_start_valid(u_core.job_start_valid),
    .job_start_ready(u_core.job_start_ready),
    .job_start      (u_core.job_start),
    .bag_valid      (u_core.bag_valid),
    .bag_ready      (u_core.bag_ready),
    .bag            (u_core.bag),
    .quad_valid     (u_core.quad_valid),
    .quad_ready     (u_core.quad_ready),
    .quad           (u_core.quad),
    .rd_valid       (u_core.rd_valid),
    .rd_ready       (u_core.rd_ready),
    .rd             (u_core.rd),
    .cpl_wr_valid   (u_core.cpl_wr_valid),
    .cpl_wr_ready   (u_core.cpl_wr_ready),
    .cpl_wr         (u_core.cpl_wr)
);

// FP8 codes and values of the unpack units

module tb_cover_unpack
  import cur_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input job_t  [ Cfg.jobs-1:0]       job_table,
    input logic                        emit,
    input logic                        row,
    input logic  [          2:0]       fmt,
    input logic  [    LineW-1:0]       line_index,
    input logic  [     DimW-1:0]       dim,
    input logic  [Cfg.lanes-1:0][ 7:0] codes,
    input logic                        line_valid,
    input logic                        line_ready,
    input line_t                       line,
    input logic  [Cfg.lanes-1:0][31:0] values
);

  localparam int unsigned L = Cfg.lanes;
  localparam int unsigned LanesW = $clog2(L);

  // Code and value classes
  localparam int unsigned ClassZero = 0;
  localparam int unsigned ClassSubnormal = 1;
  localparam int unsigned ClassNormal = 2;
  localparam int unsigned ClassLargest = 3;
  localparam int unsigned ClassInfinity = 4;
  localparam int unsigned ClassNaN = 5;
  localparam int unsigned ClassOtherNaN = 6;

  function automatic int unsigned e4m3_class(logic [7:0] code);
    if (code[6:0] == 7'h7F) return ClassNaN;
    if (code[6:0] == 7'h7E) return ClassLargest;
    if (code[6:3] != 4'd0) return ClassNormal;
    return (code[2:0] == 3'd0) ? ClassZero : ClassSubnormal;
  endfunction

  function automatic int unsigned e5m2_class(logic [7:0] code);
    if (code[6:2] == 5'h1F) return (code[1:0] == 2'd0) ? ClassInfinity : ClassNaN;
    if (code[6:0] == 7'h7B) return ClassLargest;
    if (code[6:2] != 5'd0) return ClassNormal;
    return (code[1:0] == 2'd0) ? ClassZero : ClassSubnormal;
  endfunction

  function automatic int unsigned single_class(logic [31:0] value);
    if (value[30:23] == 8'hFF) begin
      if (value[22:0] == '0) return ClassInfinity;
      return (value == 32'h7FC0_0000) ? ClassNaN : ClassOtherNaN;
    end
    if (value[30:23] != 8'd0) return ClassNormal;
    return (value[22:0] == '0) ? ClassZero : ClassSubnormal;
  endfunction

  // Codes of an FP8 row as they are widened
  covergroup cg_e4m3_code with function sample (int unsigned code_class);
    cp_class: coverpoint code_class {
      bins zero = {ClassZero};
      bins subnormal = {ClassSubnormal};
      bins normal = {ClassNormal};
      bins largest = {ClassLargest};
      bins nan = {ClassNaN};
    }
  endgroup

  covergroup cg_e5m2_code with function sample (int unsigned code_class);
    cp_class: coverpoint code_class {
      bins zero = {ClassZero};
      bins subnormal = {ClassSubnormal};
      bins normal = {ClassNormal};
      bins largest = {ClassLargest};
      bins infinity = {ClassInfinity};
      bins nan = {ClassNaN};
    }
  endgroup

  // Values of an FP8 row at the unpack output
  covergroup cg_fp8_value with function sample (int unsigned value_class);
    cp_class: coverpoint value_class {
      bins zero = {ClassZero};
      bins subnormal = {ClassSubnormal};
      bins normal = {ClassNormal};
      bins infinity = {ClassInfinity};
      bins canonical_nan = {ClassNaN};
    }
  endgroup

  cg_e4m3_code e4m3_code_cov = new;
  cg_e5m2_code e5m2_code_cov = new;
  cg_fp8_value fp8_value_cov = new;

  // Sample the lanes inside the row
  logic [JobW-1:0] line_job;
  logic [2:0] line_fmt;
  logic [DimW-1:0] line_dim;

  assign line_job = line.job;
  assign line_fmt = job_table[line_job].desc.row_fmt;
  assign line_dim = job_table[line_job].desc.dim;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (emit && row && fmt_fp8(fmt)) begin
        for (int lane = 0; lane < L; lane++) begin
          if (((DimW'(line_index) << LanesW) + DimW'(lane)) < dim) begin
            if (fmt == RowE4m3) e4m3_code_cov.sample(e4m3_class(codes[lane]));
            else e5m2_code_cov.sample(e5m2_class(codes[lane]));
          end
        end
      end
      if (line_valid && line_ready && line.kind == RdRow && fmt_fp8(line_fmt)) begin
        for (int lane = 0; lane < L; lane++) begin
          if (((DimW'(line.line) << LanesW) + DimW'(lane)) < line_dim)
            fp8_value_cov.sample(single_class(values[lane]));
        end
      end
    end
  end

endmodule

bind cur_unpack tb_cover_unpack #(
    .Cfg(Cfg)
) u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .job_table (job_table_i),
    .emit      (emit),
    .row       (fp_row_q),
    .fmt       (fmt_q),
    .line_index(line_index_q),
    .dim       (dim_q),
    .codes     (buffer_q[Cfg.lanes*8-1:0]),
    .line_valid(line_valid_o),
    .line_ready(line_ready_i),
    .line      (line_o),
    .values    (line_data_o)
);
