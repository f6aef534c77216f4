// Index port arbiter and response router

module cur_idx_port #(
    parameter type axi_req_t = cur_pkg::idx_axi_req_t,
    parameter type axi_rsp_t = cur_pkg::idx_axi_rsp_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    output axi_req_t                  axi_req_o,
    input  axi_rsp_t                  axi_rsp_i,
    input  logic                      desc_rd_valid_i,
    output logic                      desc_rd_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  cur_pkg::desc_rd_t         desc_rd_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                      desc_beat_valid_o,
    input  logic                      desc_beat_ready_i,
    output cur_pkg::desc_beat_t       desc_beat_o,
    input  logic                      cpl_wr_valid_i,
    output logic                      cpl_wr_ready_o,
    input  cur_pkg::cpl_wr_t          cpl_wr_i,
    output logic                      cpl_resp_valid_o,
    output logic                      cpl_resp_err_o,
    input  logic                [2:0] ar_valid_i,
    output logic                [2:0] ar_ready_o,
    input  cur_pkg::idx_ax_t    [2:0] ar_i,
    output logic                [2:0] r_valid_o,
    output cur_pkg::idx_r_t           r_o
);

  import cur_pkg::*;

  localparam int unsigned Sources = 4;
  localparam int unsigned SourceW = 2;
  localparam logic [2:0] Size16 = 3'd4;

  // Issue one descriptor read
  logic       desc_busy_q;
  logic       desc_ar_valid_q;
  idx_ax_t    desc_ar_q;
  logic       desc_ar_ready;
  logic       desc_fifo_valid;
  logic       desc_fifo_ready;
  logic       desc_fifo_push;
  desc_beat_t desc_fifo_in;

  assign desc_rd_ready_o = !desc_busy_q;

  // Hold one descriptor read until its last beat has left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_busy_q     <= 1'b0;
      desc_ar_valid_q <= 1'b0;
    end else begin
      if (desc_rd_valid_i && desc_rd_ready_o) begin
        desc_busy_q     <= 1'b1;
        desc_ar_valid_q <= 1'b1;
      end else if (desc_ar_valid_q && desc_ar_ready) begin
        desc_ar_valid_q <= 1'b0;
      end
      if (desc_beat_valid_o && desc_beat_ready_i && desc_beat_o.last) begin
        desc_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_rd_valid_i && desc_rd_ready_o) begin
      desc_ar_q.id    <= IdxIdDesc;
      desc_ar_q.addr  <= desc_rd_i.addr;
      desc_ar_q.len   <= 8'(DescBeats - 1);
      desc_ar_q.size  <= Size16;
      desc_ar_q.burst <= AxiBurstIncr;
      desc_ar_q.cache <= 4'b0011;
      desc_ar_q.prot  <= 3'b000;
    end
  end

  // Arbitrate the read address channel
  logic    [Sources-1:0] req;
  logic    [Sources-1:0] pick;
  logic    [SourceW-1:0] pick_index;
  idx_ax_t [Sources-1:0] source_ar;
  logic                  ar_valid_q;
  idx_ax_t               ar_q;
  logic                  ar_load;

  assign req       = {ar_valid_i, desc_ar_valid_q};
  assign source_ar = {ar_i, desc_ar_q};
  assign ar_load   = (!ar_valid_q || axi_rsp_i.ar_ready) && (req != '0);

  cur_rr_arb #(
      .N(Sources)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .advance_i(ar_load),
      .grant_o  (pick),
      .index_o  (pick_index)
  );

  assign desc_ar_ready = ar_load && pick[0];
  assign ar_ready_o    = ar_load ? pick[Sources-1:1] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (axi_rsp_i.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_q <= source_ar[pick_index];
    end
  end

  // Write one completion beat
  logic    cpl_aw_pending_q;
  logic    cpl_w_pending_q;
  cpl_wr_t cpl_q;

  assign cpl_wr_ready_o = !cpl_aw_pending_q && !cpl_w_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_aw_pending_q <= 1'b0;
      cpl_w_pending_q  <= 1'b0;
    end else if (cpl_wr_valid_i && cpl_wr_ready_o) begin
      cpl_aw_pending_q <= 1'b1;
      cpl_w_pending_q  <= 1'b1;
    end else begin
      if (axi_rsp_i.aw_ready) cpl_aw_pending_q <= 1'b0;
      if (axi_rsp_i.w_ready) cpl_w_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_wr_valid_i && cpl_wr_ready_o) begin
      cpl_q <= cpl_wr_i;
    end
  end

  // Read data and write responses are always accepted outside reset
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Drive the port
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar_q;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.r_ready  = ready_q;
    axi_req_o.aw.id    = IdxIdCpl;
    axi_req_o.aw.addr  = cpl_q.addr;
    axi_req_o.aw.len   = 8'd0;
    axi_req_o.aw.size  = Size16;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.aw.cache = 4'b0011;
    axi_req_o.aw_valid = cpl_aw_pending_q;
    axi_req_o.w.data   = cpl_q.rec;
    axi_req_o.w.strb   = '1;
    axi_req_o.w.last   = 1'b1;
    axi_req_o.w_valid  = cpl_w_pending_q;
    axi_req_o.b_ready  = ready_q;
  end

  assign cpl_resp_valid_o = axi_rsp_i.b_valid && ready_q;
  assign cpl_resp_err_o   = axi_rsp_i.b.resp[1];

  // Register read beats and route them by ID
  logic   r_valid_q;
  idx_r_t r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= axi_rsp_i.r_valid && ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_rsp_i.r_valid && ready_q) begin
      r_q <= axi_rsp_i.r;
    end
  end

  assign r_o               = r_q;
  assign r_valid_o[0]      = r_valid_q && (r_q.id == IdxIdOffsets);
  assign r_valid_o[1]      = r_valid_q && (r_q.id == IdxIdIndices);
  assign r_valid_o[2]      = r_valid_q && (r_q.id == IdxIdWeights);

  // Buffer descriptor beats; space for the whole read is free when it is issued
  assign desc_fifo_push    = r_valid_q && (r_q.id == IdxIdDesc);
  assign desc_fifo_in.data = r_q.data;
  assign desc_fifo_in.last = r_q.last;
  assign desc_fifo_in.err  = r_q.resp[1];

  cur_fifo #(
      .data_t(desc_beat_t),
      .Depth (DescBeats)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (desc_fifo_push),
      .in_ready_o (desc_fifo_ready),
      .in_data_i  (desc_fifo_in),
      .out_valid_o(desc_fifo_valid),
      .out_ready_i(desc_beat_ready_i),
      .out_data_o (desc_beat_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign desc_beat_valid_o = desc_fifo_valid;

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_q && !axi_rsp_i.ar_ready |=> ar_valid_q && $stable(
      ar_q
  ));

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_aw_pending_q && !axi_rsp_i.aw_ready |=> cpl_aw_pending_q && $stable(
      cpl_q
  ));

  a_source_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_i[0] && !ar_ready_o[0] |=> ar_valid_i[0] && $stable(
      ar_i[0]
  ));

  a_desc_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_fifo_push |-> desc_fifo_ready);

  a_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_q |-> r_q.id inside {IdxIdDesc, IdxIdOffsets, IdxIdIndices, IdxIdWeights});

  a_one_beat_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_resp_valid_o |-> axi_rsp_i.b.id == IdxIdCpl);
`endif

endmodule
