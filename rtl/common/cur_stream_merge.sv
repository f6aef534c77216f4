// Two streams into one, first stream first

module cur_stream_merge #(
    parameter type data_t = logic
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  first_valid_i,
    output logic  first_ready_o,
    input  data_t first_i,
    input  logic  second_valid_i,
    output logic  second_ready_o,
    input  data_t second_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_o
);

  assign out_valid_o    = first_valid_i || second_valid_i;
  assign out_o          = first_valid_i ? first_i : second_i;
  assign first_ready_o  = out_ready_i;
  assign second_ready_o = out_ready_i && !first_valid_i;

`ifndef SYNTHESIS
  // Each stream holds its word until it is taken
  a_first_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_valid_i && !first_ready_o |=> first_valid_i && $stable(
      first_i
  ));

  a_second_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      second_valid_i && !second_ready_o |=> second_valid_i && $stable(
      second_i
  ));
`endif

endmodule
