// Post unit of the reduced build

module cur_unit_post (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  cur_pkg::job_t    [              cur_pkg::CfgReduced.jobs-1:0] job_table_i,
    input  logic                                                          pooled_valid_i,
    output logic                                                          pooled_ready_o,
    input  cur_pkg::pooled_t                                              pooled_i,
    input  logic             [cur_pkg::CfgReduced.lanes*cur_pkg::FpW-1:0] pooled_data_i,
    output logic                                                          obeat_valid_o,
    input  logic                                                          obeat_ready_i,
    output cur_pkg::obeat_t                                               obeat_o,
    output logic             [                     cur_pkg::RowDataW-1:0] obeat_data_o
);

  cur_post #(
      .Cfg(cur_pkg::CfgReduced)
  ) u_post (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_table_i   (job_table_i),
      .pooled_valid_i(pooled_valid_i),
      .pooled_ready_o(pooled_ready_o),
      .pooled_i      (pooled_i),
      .pooled_data_i (pooled_data_i),
      .obeat_valid_o (obeat_valid_o),
      .obeat_ready_i (obeat_ready_i),
      .obeat_o       (obeat_o),
      .obeat_data_o  (obeat_data_o)
  );

endmodule

