// Lane-wise FP32 add or maximum

module cur_fp_lanes #(
    parameter int unsigned Lanes = 16
) (
    input  logic                clk_i,
    input  logic                en_i,
    input  logic                max_i,
    input  logic [Lanes*32-1:0] a_i,
    input  logic [Lanes*32-1:0] b_i,
    output logic [Lanes*32-1:0] y_o
);

  localparam int unsigned Stages = 4;

  // Carry the operation with the data
  logic [Stages-1:0] max_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      max_q <= {max_q[Stages-2:0], max_i};
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [31:0] sum;
    logic [31:0] maximum;

    cur_fp_add u_add (
        .clk_i(clk_i),
        .en_i (en_i),
        .a_i  (a_i[lane*32+:32]),
        .b_i  (b_i[lane*32+:32]),
        .y_o  (sum)
    );

    cur_fp_max u_max (
        .clk_i(clk_i),
        .en_i (en_i),
        .a_i  (a_i[lane*32+:32]),
        .b_i  (b_i[lane*32+:32]),
        .y_o  (maximum)
    );

    assign y_o[lane*32+:32] = max_q[Stages-1] ? maximum : sum;
  end

endmodule
