// Register block of the reduced training build

module cur_unit_train_regs (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  cur_pkg::apb_req_t                                            apb_req_i,
    output cur_pkg::apb_rsp_t                                            apb_rsp_o,
    output logic                                                         desc_rd_valid_o,
    input  logic                                                         desc_rd_ready_i,
    output cur_pkg::desc_rd_t                                            desc_rd_o,
    input  logic                                                         desc_beat_valid_i,
    output logic                                                         desc_beat_ready_o,
    input  cur_pkg::desc_beat_t                                          desc_beat_i,
    output logic                                                         cpl_wr_valid_o,
    input  logic                                                         cpl_wr_ready_i,
    output cur_pkg::cpl_wr_t                                             cpl_wr_o,
    input  logic                                                         cpl_resp_valid_i,
    input  logic                                                         cpl_resp_err_i,
    output cur_pkg::job_t        [ cur_pkg::CfgTrainingReduced.jobs-1:0] job_table_o,
    output logic                                                         job_start_valid_o,
    input  logic                                                         job_start_ready_i,
    output logic                 [                    cur_pkg::JobW-1:0] job_start_o,
    output logic                 [ cur_pkg::CfgTrainingReduced.jobs-1:0] abort_o,
    input  logic                                                         done_valid_i,
    output logic                                                         done_ready_o,
    input  cur_pkg::done_t                                               done_i,
    output logic                 [                   cur_pkg::Rings-1:0] irq_o,
    output cur_pkg::cache_ctrl_t                                         cache_ctrl_o,
    output cur_pkg::cache_cmd_t                                          cache_cmd_o,
    input  cur_pkg::cache_cnt_t  [cur_pkg::CfgTrainingReduced.ports-1:0] cache_cnt_i
);

  cur_regs #(
      .Cfg      (cur_pkg::CfgTrainingReduced),
      .apb_req_t(cur_pkg::apb_req_t),
      .apb_rsp_t(cur_pkg::apb_rsp_t)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp_o),
      .desc_rd_valid_o  (desc_rd_valid_o),
      .desc_rd_ready_i  (desc_rd_ready_i),
      .desc_rd_o        (desc_rd_o),
      .desc_beat_valid_i(desc_beat_valid_i),
      .desc_beat_ready_o(desc_beat_ready_o),
      .desc_beat_i      (desc_beat_i),
      .cpl_wr_valid_o   (cpl_wr_valid_o),
      .cpl_wr_ready_i   (cpl_wr_ready_i),
      .cpl_wr_o         (cpl_wr_o),
      .cpl_resp_valid_i (cpl_resp_valid_i),
      .cpl_resp_err_i   (cpl_resp_err_i),
      .job_table_o      (job_table_o),
      .job_start_valid_o(job_start_valid_o),
      .job_start_ready_i(job_start_ready_i),
      .job_start_o      (job_start_o),
      .abort_o          (abort_o),
      .done_valid_i     (done_valid_i),
      .done_ready_o     (done_ready_o),
      .done_i           (done_i),
      .irq_o            (irq_o),
      .cache_ctrl_o     (cache_ctrl_o),
      .cache_cmd_o      (cache_cmd_o),
      .cache_cnt_i      (cache_cnt_i)
  );

endmodule

