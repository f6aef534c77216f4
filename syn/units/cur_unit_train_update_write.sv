// Write control of the update unit of the reduced training build

module cur_unit_train_update_write (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 halt_i,
    input  logic                                 row_cmd_valid_i,
    output logic                                 row_cmd_ready_o,
    input  cur_pkg::wcmd_t                       row_cmd_i,
    input  logic                                 row_data_valid_i,
    output logic                                 row_data_ready_o,
    input  cur_pkg::wdata_t                      row_data_i,
    input  logic                                 state_valid_i,
    output logic                                 state_pop_o,
    input  logic            [ cur_pkg::HazW-1:0] state_entry_i,
    input  logic            [cur_pkg::AddrW-1:0] state_addr_i,
    input  logic            [  cur_pkg::FpW-1:0] state_value_i,
    output logic                                 swallow_ready_o,
    input  logic                                 swallow_i,
    output logic                                 drop_ready_o,
    input  logic                                 drop_i,
    output logic                                 wcmd_valid_o,
    input  logic                                 wcmd_ready_i,
    output cur_pkg::wcmd_t                       wcmd_o,
    output logic                                 wdata_valid_o,
    input  logic                                 wdata_ready_i,
    output cur_pkg::wdata_t                      wdata_o,
    output logic                                 busy_o
);

  cur_update_ctl_write u_update_ctl_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .halt_i          (halt_i),
      .row_cmd_valid_i (row_cmd_valid_i),
      .row_cmd_ready_o (row_cmd_ready_o),
      .row_cmd_i       (row_cmd_i),
      .row_data_valid_i(row_data_valid_i),
      .row_data_ready_o(row_data_ready_o),
      .row_data_i      (row_data_i),
      .state_valid_i   (state_valid_i),
      .state_pop_o     (state_pop_o),
      .state_entry_i   (state_entry_i),
      .state_addr_i    (state_addr_i),
      .state_value_i   (state_value_i),
      .swallow_ready_o (swallow_ready_o),
      .swallow_i       (swallow_i),
      .drop_ready_o    (drop_ready_o),
      .drop_i          (drop_i),
      .wcmd_valid_o    (wcmd_valid_o),
      .wcmd_ready_i    (wcmd_ready_i),
      .wcmd_o          (wcmd_o),
      .wdata_valid_o   (wdata_valid_o),
      .wdata_ready_i   (wdata_ready_i),
      .wdata_o         (wdata_o),
      .busy_o          (busy_o)
  );

endmodule

