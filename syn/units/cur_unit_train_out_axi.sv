// Write port of the reduced training build

module cur_unit_train_out_axi (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  cur_pkg::job_t        [ cur_pkg::CfgTrainingReduced.jobs-1:0] job_table_i,
    input  logic                                                         obeat_valid_i,
    output logic                                                         obeat_ready_o,
    input  cur_pkg::obeat_t                                              obeat_i,
    input  logic                 [                cur_pkg::RowDataW-1:0] obeat_data_i,
    input  logic                                                         upd_wcmd_valid_i,
    output logic                                                         upd_wcmd_ready_o,
    input  cur_pkg::wcmd_t                                               upd_wcmd_i,
    input  logic                                                         upd_wdata_valid_i,
    output logic                                                         upd_wdata_ready_o,
    input  cur_pkg::wdata_t                                              upd_wdata_i,
    output logic                                                         upd_wresp_valid_o,
    output cur_pkg::wresp_t                                              upd_wresp_o,
    output cur_pkg::wr_axi_req_t                                         wr_axi_req_o,
    input  cur_pkg::wr_axi_rsp_t                                         wr_axi_rsp_i,
    output logic                                                         done_valid_o,
    input  logic                                                         done_ready_i,
    output cur_pkg::done_t                                               done_o,
    output logic                 [cur_pkg::CfgTrainingReduced.ports-1:0] snoop_valid_o,
    input  logic                 [cur_pkg::CfgTrainingReduced.ports-1:0] snoop_ready_i,
    output cur_pkg::snoop_t                                              snoop_o
);

  cur_out_axi #(
      .Cfg     (cur_pkg::CfgTrainingReduced),
      .wr_req_t(cur_pkg::wr_axi_req_t),
      .wr_rsp_t(cur_pkg::wr_axi_rsp_t)
  ) u_out_axi (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_table_i      (job_table_i),
      .obeat_valid_i    (obeat_valid_i),
      .obeat_ready_o    (obeat_ready_o),
      .obeat_i          (obeat_i),
      .obeat_data_i     (obeat_data_i),
      .upd_wcmd_valid_i (upd_wcmd_valid_i),
      .upd_wcmd_ready_o (upd_wcmd_ready_o),
      .upd_wcmd_i       (upd_wcmd_i),
      .upd_wdata_valid_i(upd_wdata_valid_i),
      .upd_wdata_ready_o(upd_wdata_ready_o),
      .upd_wdata_i      (upd_wdata_i),
      .upd_wresp_valid_o(upd_wresp_valid_o),
      .upd_wresp_o      (upd_wresp_o),
      .wr_axi_req_o     (wr_axi_req_o),
      .wr_axi_rsp_i     (wr_axi_rsp_i),
      .done_valid_o     (done_valid_o),
      .done_ready_i     (done_ready_i),
      .done_o           (done_o),
      .snoop_valid_o    (snoop_valid_o),
      .snoop_ready_i    (snoop_ready_i),
      .snoop_o          (snoop_o)
  );

endmodule

