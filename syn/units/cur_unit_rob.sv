// Reorder buffer of the reduced build

module cur_unit_rob (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  cur_pkg::job_t         [    cur_pkg::CfgReduced.jobs-1:0] job_table_i,
    input  logic                                                     rd_valid_i,
    output logic                                                     rd_ready_o,
    input  cur_pkg::rd_t                                             rd_i,
    output cur_pkg::row_axi_req_t                                    axi_req_o,
    output cur_pkg::cache_ar_t                                       ar_side_o,
    input  cur_pkg::row_axi_rsp_t                                    axi_rsp_i,
    output logic                  [cur_pkg::CfgReduced.reducers-1:0] beat_valid_o,
    input  logic                  [cur_pkg::CfgReduced.reducers-1:0] beat_ready_i,
    output cur_pkg::beat_t                                           beat_o,
    output logic                  [           cur_pkg::RowDataW-1:0] beat_data_o,
    output logic                                                     upd_beat_valid_o,
    input  logic                                                     upd_beat_ready_i
);

  cur_rob #(
      .Cfg      (cur_pkg::CfgReduced),
      .Port     (0),
      .axi_req_t(cur_pkg::row_axi_req_t),
      .axi_rsp_t(cur_pkg::row_axi_rsp_t)
  ) u_rob (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_table_i     (job_table_i),
      .rd_valid_i      (rd_valid_i),
      .rd_ready_o      (rd_ready_o),
      .rd_i            (rd_i),
      .axi_req_o       (axi_req_o),
      .ar_side_o       (ar_side_o),
      .axi_rsp_i       (axi_rsp_i),
      .beat_valid_o    (beat_valid_o),
      .beat_ready_i    (beat_ready_i),
      .beat_o          (beat_o),
      .beat_data_o     (beat_data_o),
      .upd_beat_valid_o(upd_beat_valid_o),
      .upd_beat_ready_i(upd_beat_ready_i)
  );

endmodule

