// Range build: two reducers

module cur_build_two_reducers
  import cur_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  apb_req_t                                apb_req_i,
    output apb_rsp_t                                apb_rsp_o,
    output idx_axi_req_t                            idx_axi_req_o,
    input  idx_axi_rsp_t                            idx_axi_rsp_i,
    output row_axi_req_t [CfgTwoReducers.ports-1:0] row_axi_req_o,
    input  row_axi_rsp_t [CfgTwoReducers.ports-1:0] row_axi_rsp_i,
    output axis_req_t                               axis_req_o,
    input  axis_rsp_t                               axis_rsp_i,
    output logic         [               Rings-1:0] irq_o
);

  cur_sls_infer #(
      .Cfg(cur_pkg::CfgTwoReducers)
  ) u_sls (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .idx_axi_req_o(idx_axi_req_o),
      .idx_axi_rsp_i(idx_axi_rsp_i),
      .row_axi_req_o(row_axi_req_o),
      .row_axi_rsp_i(row_axi_rsp_i),
      .axis_req_o   (axis_req_o),
      .axis_rsp_i   (axis_rsp_i),
      .irq_o        (irq_o)
  );

endmodule
