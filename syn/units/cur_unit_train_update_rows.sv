// Row read queue of the update unit of the reduced training build

module cur_unit_train_update_rows (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  cur_update_pkg::row_item_t in_data_i,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output cur_update_pkg::row_item_t out_data_o
);

  cur_update_queue #(
      .data_t(cur_update_pkg::row_item_t),
      .Depth (128)
  ) u_update_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o)
  );

endmodule
