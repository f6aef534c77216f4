// Stream port of the reduced build

module cur_unit_out_stream (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  cur_pkg::job_t      [cur_pkg::CfgReduced.jobs-1:0] job_table_i,
    input  logic                                              obeat_valid_i,
    output logic                                              obeat_ready_o,
    input  cur_pkg::obeat_t                                   obeat_i,
    input  logic               [       cur_pkg::RowDataW-1:0] obeat_data_i,
    output cur_pkg::axis_req_t                                axis_req_o,
    input  cur_pkg::axis_rsp_t                                axis_rsp_i,
    output logic                                              done_valid_o,
    input  logic                                              done_ready_i,
    output cur_pkg::done_t                                    done_o
);

  cur_out_stream #(
      .Cfg       (cur_pkg::CfgReduced),
      .axis_req_t(cur_pkg::axis_req_t),
      .axis_rsp_t(cur_pkg::axis_rsp_t)
  ) u_out_stream (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_table_i  (job_table_i),
      .obeat_valid_i(obeat_valid_i),
      .obeat_ready_o(obeat_ready_o),
      .obeat_i      (obeat_i),
      .obeat_data_i (obeat_data_i),
      .axis_req_o   (axis_req_o),
      .axis_rsp_i   (axis_rsp_i),
      .done_valid_o (done_valid_o),
      .done_ready_i (done_ready_i),
      .done_o       (done_o)
  );

endmodule

