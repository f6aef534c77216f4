// Update unit of the reduced training build

module cur_unit_train_update (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  cur_pkg::job_t   [cur_pkg::CfgTrainingReduced.jobs-1:0] job_table_i,
    input  logic            [cur_pkg::CfgTrainingReduced.jobs-1:0] abort_i,
    input  logic                                                   bwd_valid_i,
    output logic                                                   bwd_ready_o,
    input  cur_pkg::bwd_t                                          bwd_i,
    output logic                                                   rd_valid_o,
    input  logic                                                   rd_ready_i,
    output cur_pkg::rd_t                                           rd_o,
    input  logic                                                   beat_valid_i,
    output logic                                                   beat_ready_o,
    input  cur_pkg::beat_t                                         beat_i,
    input  logic            [               cur_pkg::RowDataW-1:0] beat_data_i,
    input  logic                                                   port_r_valid_i,
    input  logic                                                   port_r_ready_i,
    input  logic                                                   port_r_error_i,
    output logic                                                   wcmd_valid_o,
    input  logic                                                   wcmd_ready_i,
    output cur_pkg::wcmd_t                                         wcmd_o,
    output logic                                                   wdata_valid_o,
    input  logic                                                   wdata_ready_i,
    output cur_pkg::wdata_t                                        wdata_o,
    input  logic                                                   wresp_valid_i,
    input  cur_pkg::wresp_t                                        wresp_i,
    output logic                                                   done_valid_o,
    input  logic                                                   done_ready_i,
    output cur_pkg::done_t                                         done_o
);

  cur_update #(
      .Cfg(cur_pkg::CfgTrainingReduced)
  ) u_update (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_table_i   (job_table_i),
      .abort_i       (abort_i),
      .bwd_valid_i   (bwd_valid_i),
      .bwd_ready_o   (bwd_ready_o),
      .bwd_i         (bwd_i),
      .rd_valid_o    (rd_valid_o),
      .rd_ready_i    (rd_ready_i),
      .rd_o          (rd_o),
      .beat_valid_i  (beat_valid_i),
      .beat_ready_o  (beat_ready_o),
      .beat_i        (beat_i),
      .beat_data_i   (beat_data_i),
      .port_r_valid_i(port_r_valid_i),
      .port_r_ready_i(port_r_ready_i),
      .port_r_error_i(port_r_error_i),
      .wcmd_valid_o  (wcmd_valid_o),
      .wcmd_ready_i  (wcmd_ready_i),
      .wcmd_o        (wcmd_o),
      .wdata_valid_o (wdata_valid_o),
      .wdata_ready_i (wdata_ready_i),
      .wdata_o       (wdata_o),
      .wresp_valid_i (wresp_valid_i),
      .wresp_i       (wresp_i),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i),
      .done_o        (done_o)
  );

endmodule

