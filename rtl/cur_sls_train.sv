// Curassow-SLS training top

module cur_sls_train #(
    parameter cur_pkg::cfg_t Cfg       = cur_pkg::CfgTraining,
    parameter type           apb_req_t = cur_pkg::apb_req_t,
    parameter type           apb_rsp_t = cur_pkg::apb_rsp_t,
    parameter type           idx_req_t = cur_pkg::idx_axi_req_t,
    parameter type           idx_rsp_t = cur_pkg::idx_axi_rsp_t,
    parameter type           row_req_t = cur_pkg::row_axi_req_t,
    parameter type           row_rsp_t = cur_pkg::row_axi_rsp_t,
    parameter type           wr_req_t  = cur_pkg::wr_axi_req_t,
    parameter type           wr_rsp_t  = cur_pkg::wr_axi_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  apb_req_t                      apb_req_i,
    output apb_rsp_t                      apb_rsp_o,
    output idx_req_t                      idx_axi_req_o,
    input  idx_rsp_t                      idx_axi_rsp_i,
    output row_req_t [     Cfg.ports-1:0] row_axi_req_o,
    input  row_rsp_t [     Cfg.ports-1:0] row_axi_rsp_i,
    output wr_req_t                       wr_axi_req_o,
    input  wr_rsp_t                       wr_axi_rsp_i,
    output logic     [cur_pkg::Rings-1:0] irq_o
);

  import cur_pkg::*;

  // Reset release on the clock
  logic rst_n;

  cur_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Shared units
  job_t   [ Cfg.jobs-1:0] job_table;
  logic   [ Cfg.jobs-1:0] abort;
  logic                   obeat_valid;
  logic                   obeat_ready;
  obeat_t                 obeat;
  logic   [ RowDataW-1:0] obeat_data;
  logic                   done_valid;
  logic                   done_ready;
  done_t                  done;
  logic                   bwd_valid;
  logic                   bwd_ready;
  bwd_t                   bwd;
  logic                   upd_rd_valid;
  logic                   upd_rd_ready;
  rd_t                    upd_rd;
  logic                   upd_beat_valid;
  logic                   upd_beat_ready;
  beat_t                  upd_beat;
  logic   [ RowDataW-1:0] upd_beat_data;
  logic                   upd_done_valid;
  logic                   upd_done_ready;
  done_t                  upd_done;
  logic   [Cfg.ports-1:0] snoop_valid;
  logic   [Cfg.ports-1:0] snoop_ready;
  snoop_t                 snoop;

  cur_sls_core #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .idx_req_t(idx_req_t),
      .idx_rsp_t(idx_rsp_t),
      .row_req_t(row_req_t),
      .row_rsp_t(row_rsp_t)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .idx_axi_req_o   (idx_axi_req_o),
      .idx_axi_rsp_i   (idx_axi_rsp_i),
      .row_axi_req_o   (row_axi_req_o),
      .row_axi_rsp_i   (row_axi_rsp_i),
      .irq_o           (irq_o),
      .job_table_o     (job_table),
      .abort_o         (abort),
      .obeat_valid_o   (obeat_valid),
      .obeat_ready_i   (obeat_ready),
      .obeat_o         (obeat),
      .obeat_data_o    (obeat_data),
      .done_valid_i    (done_valid),
      .done_ready_o    (done_ready),
      .done_i          (done),
      .bwd_valid_o     (bwd_valid),
      .bwd_ready_i     (bwd_ready),
      .bwd_o           (bwd),
      .upd_rd_valid_i  (upd_rd_valid),
      .upd_rd_ready_o  (upd_rd_ready),
      .upd_rd_i        (upd_rd),
      .upd_beat_valid_o(upd_beat_valid),
      .upd_beat_ready_i(upd_beat_ready),
      .upd_beat_o      (upd_beat),
      .upd_beat_data_o (upd_beat_data),
      .upd_done_valid_i(upd_done_valid),
      .upd_done_ready_o(upd_done_ready),
      .upd_done_i      (upd_done),
      .snoop_valid_i   (snoop_valid),
      .snoop_ready_o   (snoop_ready),
      .snoop_i         (snoop)
  );

  // Write port for pooled rows and updates
  logic   wcmd_valid;
  logic   wcmd_ready;
  wcmd_t  wcmd;
  logic   wdata_valid;
  logic   wdata_ready;
  wdata_t wdata;
  logic   wresp_valid;
  wresp_t wresp;

  cur_out_axi #(
      .Cfg     (Cfg),
      .wr_req_t(wr_req_t),
      .wr_rsp_t(wr_rsp_t)
  ) u_out (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .job_table_i      (job_table),
      .obeat_valid_i    (obeat_valid),
      .obeat_ready_o    (obeat_ready),
      .obeat_i          (obeat),
      .obeat_data_i     (obeat_data),
      .upd_wcmd_valid_i (wcmd_valid),
      .upd_wcmd_ready_o (wcmd_ready),
      .upd_wcmd_i       (wcmd),
      .upd_wdata_valid_i(wdata_valid),
      .upd_wdata_ready_o(wdata_ready),
      .upd_wdata_i      (wdata),
      .upd_wresp_valid_o(wresp_valid),
      .upd_wresp_o      (wresp),
      .wr_axi_req_o     (wr_axi_req_o),
      .wr_axi_rsp_i     (wr_axi_rsp_i),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_o           (done),
      .snoop_valid_o    (snoop_valid),
      .snoop_ready_i    (snoop_ready),
      .snoop_o          (snoop)
  );

  // Backward pass
  cur_update #(
      .Cfg(Cfg)
  ) u_update (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .job_table_i   (job_table),
      .abort_i       (abort),
      .bwd_valid_i   (bwd_valid),
      .bwd_ready_o   (bwd_ready),
      .bwd_i         (bwd),
      .rd_valid_o    (upd_rd_valid),
      .rd_ready_i    (upd_rd_ready),
      .rd_o          (upd_rd),
      .beat_valid_i  (upd_beat_valid),
      .beat_ready_o  (upd_beat_ready),
      .beat_i        (upd_beat),
      .beat_data_i   (upd_beat_data),
      .port_r_valid_i(row_axi_rsp_i[0].r_valid),
      .port_r_ready_i(row_axi_req_o[0].r_ready),
      .port_r_error_i(row_axi_rsp_i[0].r.resp[1]),
      .wcmd_valid_o  (wcmd_valid),
      .wcmd_ready_i  (wcmd_ready),
      .wcmd_o        (wcmd),
      .wdata_valid_o (wdata_valid),
      .wdata_ready_i (wdata_ready),
      .wdata_o       (wdata),
      .wresp_valid_i (wresp_valid),
      .wresp_i       (wresp),
      .done_valid_o  (upd_done_valid),
      .done_ready_i  (upd_done_ready),
      .done_o        (upd_done)
  );

`ifndef SYNTHESIS
  initial begin
    if (!cfg_legal(Cfg)) $fatal(1, "illegal build configuration");
    if (!Cfg.training) $fatal(1, "inference configuration on the training top");
  end

  // Start no transfer in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_n |-> !apb_rsp_o.pready && !idx_axi_req_o.ar_valid
      && !idx_axi_req_o.aw_valid && !idx_axi_req_o.w_valid && !wr_axi_req_o.aw_valid
      && !wr_axi_req_o.w_valid && !wr_axi_req_o.b_ready && snoop_valid == '0);
  for (genvar p = 0; p < Cfg.ports; p++) begin : g_port_checks
    a_row_quiet_in_reset :
    assert property (@(posedge clk_i) !rst_n |-> !row_axi_req_o[p].ar_valid
        && !row_axi_req_o[p].r_ready);
  end
`endif

endmodule
