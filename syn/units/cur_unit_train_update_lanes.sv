// Half of the row path lanes of the update unit of the reduced training build

module cur_unit_train_update_lanes (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        en_i,
    input  logic [cur_pkg::UpdLanes/2*cur_pkg::FpW-1:0] value_i,
    input  logic [cur_pkg::UpdLanes/2*cur_pkg::FpW-1:0] grad_i,
    input  logic [                    cur_pkg::FpW-1:0] scale_i,
    input  logic [                    cur_pkg::FpW-1:0] rate_i,
    output logic [cur_pkg::UpdLanes/2*cur_pkg::FpW-1:0] updated_o
);

  cur_update_lanes #(
      .Lanes(cur_pkg::UpdLanes / 2)
  ) u_update_lanes (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .value_i  (value_i),
      .grad_i   (grad_i),
      .scale_i  (scale_i),
      .rate_i   (rate_i),
      .updated_o(updated_o)
  );

endmodule
