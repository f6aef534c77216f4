// Hot-row cache of one port of the default build

module cur_unit_cache_default (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  cur_pkg::row_axi_req_t rob_req_i,
    input  cur_pkg::cache_ar_t    rob_ar_side_i,
    output cur_pkg::row_axi_rsp_t rob_rsp_o,
    output cur_pkg::row_axi_req_t mem_req_o,
    input  cur_pkg::row_axi_rsp_t mem_rsp_i,
    input  cur_pkg::cache_ctrl_t  ctrl_i,
    input  cur_pkg::cache_cmd_t   cmd_i,
    output cur_pkg::cache_cnt_t   cnt_o,
    input  logic                  snoop_valid_i,
    output logic                  snoop_ready_o,
    input  cur_pkg::snoop_t       snoop_i
);

  cur_cache #(
      .Cfg      (cur_pkg::CfgDefault),
      .Port     (0),
      .axi_req_t(cur_pkg::row_axi_req_t),
      .axi_rsp_t(cur_pkg::row_axi_rsp_t)
  ) u_cache (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rob_req_i    (rob_req_i),
      .rob_ar_side_i(rob_ar_side_i),
      .rob_rsp_o    (rob_rsp_o),
      .mem_req_o    (mem_req_o),
      .mem_rsp_i    (mem_rsp_i),
      .ctrl_i       (ctrl_i),
      .cmd_i        (cmd_i),
      .cnt_o        (cnt_o),
      .snoop_valid_i(snoop_valid_i),
      .snoop_ready_o(snoop_ready_o),
      .snoop_i      (snoop_i)
  );

endmodule

