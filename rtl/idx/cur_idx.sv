// Offset and index fetch

module cur_idx #(
    parameter cur_pkg::cfg_t Cfg       = cur_pkg::CfgDefault,
    parameter type           axi_req_t = cur_pkg::idx_axi_req_t,
    parameter type           axi_rsp_t = cur_pkg::idx_axi_rsp_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    output axi_req_t                                axi_req_o,
    input  axi_rsp_t                                axi_rsp_i,
    input  logic                                    desc_rd_valid_i,
    output logic                                    desc_rd_ready_o,
    input  cur_pkg::desc_rd_t                       desc_rd_i,
    output logic                                    desc_beat_valid_o,
    input  logic                                    desc_beat_ready_i,
    output cur_pkg::desc_beat_t                     desc_beat_o,
    input  logic                                    cpl_wr_valid_i,
    output logic                                    cpl_wr_ready_o,
    input  cur_pkg::cpl_wr_t                        cpl_wr_i,
    output logic                                    cpl_resp_valid_o,
    output logic                                    cpl_resp_err_o,
    input  cur_pkg::job_t       [     Cfg.jobs-1:0] job_table_i,
    input  logic                                    job_start_valid_i,
    output logic                                    job_start_ready_o,
    input  logic                [cur_pkg::JobW-1:0] job_start_i,
    input  logic                [     Cfg.jobs-1:0] abort_i,
    output logic                                    bag_valid_o,
    input  logic                                    bag_ready_i,
    output cur_pkg::bag_t                           bag_o,
    input  logic                                    fetch_valid_i,
    output logic                                    fetch_ready_o,
    input  cur_pkg::fetch_t                         fetch_i,
    output logic                                    ready_valid_o,
    input  logic                                    ready_ready_i,
    output logic                [cur_pkg::WinW-1:0] ready_win_o,
    input  logic                                    grant_valid_i,
    output logic                                    grant_ready_o,
    input  cur_pkg::grant_t                         grant_i,
    output logic                [    Cfg.ports-1:0] quad_valid_o,
    input  logic                [    Cfg.ports-1:0] quad_ready_i,
    output cur_pkg::quad_t      [    Cfg.ports-1:0] quad_o,
    output logic                                    bwd_valid_o,
    input  logic                                    bwd_ready_i,
    output cur_pkg::bwd_t                           bwd_o
);

  import cur_pkg::*;
  import cur_idx_pkg::*;

  localparam int unsigned Banks = 4;
  localparam int unsigned Rows = Cfg.idx_blocks * Banks;
  localparam int unsigned RowW = $clog2(Rows);

  // Arbitrate the port and route responses
  logic    [2:0] ar_valid;
  logic    [2:0] ar_ready;
  idx_ax_t [2:0] ar;
  logic    [2:0] r_valid;
  idx_r_t        r;

  cur_idx_port #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i),
      .desc_rd_valid_i  (desc_rd_valid_i),
      .desc_rd_ready_o  (desc_rd_ready_o),
      .desc_rd_i        (desc_rd_i),
      .desc_beat_valid_o(desc_beat_valid_o),
      .desc_beat_ready_i(desc_beat_ready_i),
      .desc_beat_o      (desc_beat_o),
      .cpl_wr_valid_i   (cpl_wr_valid_i),
      .cpl_wr_ready_o   (cpl_wr_ready_o),
      .cpl_wr_i         (cpl_wr_i),
      .cpl_resp_valid_o (cpl_resp_valid_o),
      .cpl_resp_err_o   (cpl_resp_err_o),
      .ar_valid_i       (ar_valid),
      .ar_ready_o       (ar_ready),
      .ar_i             (ar),
      .r_valid_o        (r_valid),
      .r_o              (r)
  );

  // Share the index and weight streams between the forward fetch and the backward walk
  logic    [1:0] fetch_ar_valid;
  logic    [1:0] fetch_ar_ready;
  idx_ax_t [1:0] fetch_ar;
  logic    [1:0] fetch_r_valid;
  logic    [1:0] bwd_ar_valid;
  idx_ax_t [1:0] bwd_ar;
  logic    [1:0] bwd_busy;
  // Read by the backward walk of the training variant only
  // verilator lint_off UNUSEDSIGNAL
  logic    [1:0] bwd_ar_ready;
  logic    [1:0] bwd_r_valid;
  logic          bwd_bag_valid;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar s = 0; s < 2; s++) begin : g_share
    assign ar_valid[s+1]     = fetch_ar_valid[s] || bwd_ar_valid[s];
    assign ar[s+1]           = bwd_ar_valid[s] ? bwd_ar[s] : fetch_ar[s];
    assign fetch_ar_ready[s] = ar_ready[s+1] && !bwd_ar_valid[s];
    assign bwd_ar_ready[s]   = ar_ready[s+1];
    assign fetch_r_valid[s]  = r_valid[s+1] && !bwd_busy[s];
    assign bwd_r_valid[s]    = r_valid[s+1] && bwd_busy[s];
  end

  // Turn offsets into bag lengths
  logic offs_bag_valid;
  logic offs_bag_ready;
  bag_t offs_bag;
  logic bwd_bag_ready;

  cur_idx_offs #(
      .Cfg(Cfg)
  ) u_offs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_table_i      (job_table_i),
      .job_start_valid_i(job_start_valid_i),
      .job_start_ready_o(job_start_ready_o),
      .job_start_i      (job_start_i),
      .abort_i          (abort_i),
      .ar_valid_o       (ar_valid[0]),
      .ar_ready_i       (ar_ready[0]),
      .ar_o             (ar[0]),
      .r_valid_i        (r_valid[0]),
      .r_i              (r),
      .bag_valid_o      (offs_bag_valid),
      .bag_ready_i      (offs_bag_ready),
      .bag_o            (offs_bag)
  );

  // Send the bags of backward jobs to the backward walk, never to split
  logic offs_backward;

  always_comb begin
    offs_backward = 1'b0;
    for (int j = 0; j < Cfg.jobs; j++) begin
      if (offs_bag.job == JobW'(j)) offs_backward = job_table_i[j].desc.op == OpBackward;
    end
  end

  assign bag_valid_o    = offs_bag_valid && !offs_backward;
  assign bag_o          = offs_bag;
  assign bwd_bag_valid  = offs_bag_valid && offs_backward;
  assign offs_bag_ready = offs_backward ? bwd_bag_ready : bag_ready_i;

  if (Cfg.training) begin : g_bwd
    cur_idx_bwd #(
        .Cfg(Cfg)
    ) u_bwd (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .job_table_i(job_table_i),
        .bag_valid_i(bwd_bag_valid),
        .bag_ready_o(bwd_bag_ready),
        .bag_i      (offs_bag),
        .ar_valid_o (bwd_ar_valid),
        .ar_ready_i (bwd_ar_ready),
        .ar_o       (bwd_ar),
        .busy_o     (bwd_busy),
        .r_valid_i  (bwd_r_valid),
        .r_i        (r),
        .bwd_valid_o(bwd_valid_o),
        .bwd_ready_i(bwd_ready_i),
        .bwd_o      (bwd_o)
    );
  end else begin : g_no_bwd
    assign bwd_bag_ready = 1'b1;
    assign bwd_ar_valid  = '0;
    assign bwd_ar        = '0;
    assign bwd_busy      = '0;
    assign bwd_valid_o   = 1'b0;
    assign bwd_o         = '0;
  end

  // Track chunks, allocate blocks, deliver quads
  logic    [      1:0]           cmd_valid;
  logic    [      1:0]           cmd_ready;
  cmd_t                          cmd;
  logic    [      1:0]           arrive_valid;
  arrive_t [      1:0]           arrive;
  logic                          read;
  logic    [ RowW-1:0]           read_addr;
  logic    [Banks-1:0][IndexW:0] read_index;
  logic    [Banks-1:0][   FpW:0] read_weight;
  logic    [Banks-1:0]           index_write;
  logic    [Banks-1:0][RowW-1:0] index_write_addr;
  logic    [Banks-1:0][IndexW:0] index_write_data;
  logic    [Banks-1:0]           weight_write;
  logic    [Banks-1:0][RowW-1:0] weight_write_addr;
  logic    [Banks-1:0][   FpW:0] weight_write_data;

  cur_idx_chunks #(
      .Cfg(Cfg)
  ) u_chunks (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_table_i   (job_table_i),
      .fetch_valid_i (fetch_valid_i),
      .fetch_ready_o (fetch_ready_o),
      .fetch_i       (fetch_i),
      .ready_valid_o (ready_valid_o),
      .ready_ready_i (ready_ready_i),
      .ready_win_o   (ready_win_o),
      .grant_valid_i (grant_valid_i),
      .grant_ready_o (grant_ready_o),
      .grant_i       (grant_i),
      .cmd_valid_o   (cmd_valid),
      .cmd_ready_i   (cmd_ready),
      .cmd_o         (cmd),
      .arrive_valid_i(arrive_valid),
      .arrive_i      (arrive),
      .read_o        (read),
      .read_addr_o   (read_addr),
      .read_index_i  (read_index),
      .read_weight_i (read_weight),
      .quad_valid_o  (quad_valid_o),
      .quad_ready_i  (quad_ready_i),
      .quad_o        (quad_o)
  );

  // Fetch index and weight blocks
  logic   [1:0] burst_valid;
  logic   [1:0] burst_pop;
  burst_t [1:0] burst;

  cur_idx_burst #(
      .Cfg    (Cfg),
      .Weights(1'b0)
  ) u_index_burst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_table_i  (job_table_i),
      .cmd_valid_i  (cmd_valid[0]),
      .cmd_ready_o  (cmd_ready[0]),
      .cmd_i        (cmd),
      .ar_valid_o   (fetch_ar_valid[0]),
      .ar_ready_i   (fetch_ar_ready[0]),
      .ar_o         (fetch_ar[0]),
      .burst_valid_o(burst_valid[0]),
      .burst_pop_i  (burst_pop[0]),
      .burst_o      (burst[0])
  );

  cur_idx_burst #(
      .Cfg    (Cfg),
      .Weights(1'b1)
  ) u_weight_burst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_table_i  (job_table_i),
      .cmd_valid_i  (cmd_valid[1]),
      .cmd_ready_o  (cmd_ready[1]),
      .cmd_i        (cmd),
      .ar_valid_o   (fetch_ar_valid[1]),
      .ar_ready_i   (fetch_ar_ready[1]),
      .ar_o         (fetch_ar[1]),
      .burst_valid_o(burst_valid[1]),
      .burst_pop_i  (burst_pop[1]),
      .burst_o      (burst[1])
  );

  cur_idx_write #(
      .RowW (RowW),
      .Width(IndexW)
  ) u_index_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .r_valid_i     (fetch_r_valid[0]),
      .r_i           (r),
      .burst_valid_i (burst_valid[0]),
      .burst_pop_o   (burst_pop[0]),
      .burst_i       (burst[0]),
      .write_o       (index_write),
      .write_addr_o  (index_write_addr),
      .write_data_o  (index_write_data),
      .arrive_valid_o(arrive_valid[0]),
      .arrive_o      (arrive[0])
  );

  cur_idx_write #(
      .RowW (RowW),
      .Width(FpW)
  ) u_weight_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .r_valid_i     (fetch_r_valid[1]),
      .r_i           (r),
      .burst_valid_i (burst_valid[1]),
      .burst_pop_o   (burst_pop[1]),
      .burst_i       (burst[1]),
      .write_o       (weight_write),
      .write_addr_o  (weight_write_addr),
      .write_data_o  (weight_write_data),
      .arrive_valid_o(arrive_valid[1]),
      .arrive_o      (arrive[1])
  );

  // Index buffer, one bank per entry of a quad; the top bit marks a failed read
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    cur_ram_1r1w #(
        .Words(Rows),
        .Width(IndexW + 1)
    ) u_index_ram (
        .clk_i       (clk_i),
        .write_i     (index_write[b]),
        .write_addr_i(index_write_addr[b]),
        .wdata_i     (index_write_data[b]),
        .read_i      (read),
        .read_addr_i (read_addr),
        .rdata_o     (read_index[b])
    );

    cur_ram_1r1w #(
        .Words(Rows),
        .Width(FpW + 1)
    ) u_weight_ram (
        .clk_i       (clk_i),
        .write_i     (weight_write[b]),
        .write_addr_i(weight_write_addr[b]),
        .wdata_i     (weight_write_data[b]),
        .read_i      (read),
        .read_addr_i (read_addr),
        .rdata_o     (read_weight[b])
    );
  end

`ifndef SYNTHESIS
  a_quad_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quad_valid_o[0] && !quad_ready_i[0] |=> quad_valid_o[0] && $stable(
      quad_o[0]
  ));

  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_valid_i && !fetch_ready_o |=> fetch_valid_i && $stable(
      fetch_i
  ));

  // Keep the forward fetch and the backward walk apart on the shared streams
  a_streams_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(fetch_ar_valid[0] && (bwd_ar_valid[0] || bwd_busy[0]))
      && !(fetch_ar_valid[1] && (bwd_ar_valid[1] || bwd_busy[1]))
      && !(bwd_ar_valid[0] && burst_valid[0]) && !(bwd_ar_valid[1] && burst_valid[1]));

  a_bwd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bwd_valid_o && !bwd_ready_i |=> bwd_valid_o && $stable(
      bwd_o
  ));

  a_grant_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_i && !grant_ready_o |=> grant_valid_i && $stable(
      grant_i
  ));
`endif

endmodule
