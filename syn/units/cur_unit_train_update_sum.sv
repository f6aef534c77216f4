// Sum of squares of the reduced training build

module cur_unit_train_update_sum
  import cur_pkg::*;
  import cur_update_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  job_t   [cur_pkg::CfgTrainingReduced.jobs-1:0] job_table_i,
    input  logic                                          req_valid_i,
    output logic                                          req_ready_o,
    input  sreq_t                                         req_i,
    output logic                                          res_valid_o,
    input  logic                                          res_ready_i,
    output sres_t                                         res_o,
    output logic                                          line_valid_o,
    input  logic                                          line_ready_i,
    output gline_t                                        line_o,
    input  logic                                          gline_valid_i,
    input  logic   [                       LineDataW-1:0] gline_data_i
);

  cur_update_sum #(
      .Cfg(cur_pkg::CfgTrainingReduced)
  ) u_update_sum (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_table_i  (job_table_i),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req_i),
      .res_valid_o  (res_valid_o),
      .res_ready_i  (res_ready_i),
      .res_o        (res_o),
      .line_valid_o (line_valid_o),
      .line_ready_i (line_ready_i),
      .line_o       (line_o),
      .gline_valid_i(gline_valid_i),
      .gline_data_i (gline_data_i)
  );

endmodule

