// Update reads in flight

module tb_update_flight #(
    parameter type row_req_t = cur_pkg::row_axi_req_t,
    parameter type row_rsp_t = cur_pkg::row_axi_rsp_t,
    parameter type wr_req_t  = cur_pkg::wr_axi_req_t,
    parameter type wr_rsp_t  = cur_pkg::wr_axi_rsp_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    input row_req_t row_req_i,
    input row_rsp_t row_rsp_i,
    input wr_req_t  wr_req_i,
    input wr_rsp_t  wr_rsp_i
);

  longint reads = 0;
  longint answered = 0;
  longint peak = 0;

  // Count reads issued on port 0 against write responses, so each update counts from its first read
  // to the response of its last write
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads    <= 0;
      answered <= 0;
    end else begin
      longint level;
      level = reads - answered;
      if (level > peak) peak = level;
      if (row_req_i.ar_valid && row_rsp_i.ar_ready) reads <= reads + 1;
      if (wr_rsp_i.b_valid && wr_req_i.b_ready) answered <= answered + 1;
    end
  end

  final $display("METRIC rmw_peak %0d", peak);

endmodule

// Bind into the training testbench
`ifdef CUR_TRAIN
bind tb_top tb_update_flight u_update_flight (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .row_req_i(row_req[0]),
    .row_rsp_i(row_rsp[0]),
    .wr_req_i (wr_req),
    .wr_rsp_i (wr_rsp)
);
`endif
