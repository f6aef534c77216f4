// Row path lanes

module cur_update_lanes #(
    parameter int unsigned Lanes = cur_pkg::UpdLanes
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          en_i,
    input  logic [Lanes*cur_pkg::FpW-1:0] value_i,
    input  logic [Lanes*cur_pkg::FpW-1:0] grad_i,
    input  logic [      cur_pkg::FpW-1:0] scale_i,
    input  logic [      cur_pkg::FpW-1:0] rate_i,
    output logic [Lanes*cur_pkg::FpW-1:0] updated_o
);

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam int unsigned Width = Lanes * FpW;
  localparam int unsigned RateStage = LaneMulStages;
  localparam int unsigned SubStage = RateStage + LaneMulStages;

  // Pipeline: G times scale, times rate, then subtracted from v
  logic [   SubStage:0][Width-1:0] value_q;
  logic [    Width-1:0]            grad_q;
  logic [RateStage-1:0][  FpW-1:0] rate_q;
  // Copies of the broadcast operands for every lane, kept apart in synthesis
  (* keep *)logic [    Lanes-1:0][  FpW-1:0] scale_copy_q;
  (* keep *)logic [    Lanes-1:0][  FpW-1:0] rate_copy_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      value_q <= {value_q[SubStage-1:0], value_i};
      grad_q  <= grad_i;
      rate_q  <= {rate_q[RateStage-2:0], rate_i};
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        scale_copy_q[lane] <= scale_i;
        rate_copy_q[lane]  <= rate_q[RateStage-1];
      end
    end
  end

  logic [Width-1:0] scaled;
  logic [Width-1:0] step;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [FpW-1:0] step_negated;

    cur_fp_mul u_scale (
        .clk_i(clk_i),
        .en_i (en_i),
        .a_i  (scale_copy_q[lane]),
        .b_i  (grad_q[lane*FpW+:FpW]),
        .y_o  (scaled[lane*FpW+:FpW])
    );

    cur_fp_mul u_rate (
        .clk_i(clk_i),
        .en_i (en_i),
        .a_i  (rate_copy_q[lane]),
        .b_i  (scaled[lane*FpW+:FpW]),
        .y_o  (step[lane*FpW+:FpW])
    );

    assign step_negated = {~step[lane*FpW+FpW-1], step[lane*FpW+:FpW-1]};

    cur_fp_add u_sub (
        .clk_i(clk_i),
        .en_i (en_i),
        .a_i  (value_q[SubStage][lane*FpW+:FpW]),
        .b_i  (step_negated),
        .y_o  (updated_o[lane*FpW+:FpW])
    );
  end

`ifndef SYNTHESIS
  a_en_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(en_i));
`endif

endmodule
