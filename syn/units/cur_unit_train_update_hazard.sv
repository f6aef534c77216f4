// Hazard table of the update unit of the reduced training build

module cur_unit_train_update_hazard (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         in_valid_i,
    output logic                                         in_ready_o,
    input  logic                   [cur_pkg::IndexW-1:0] in_index_i,
    input  cur_update_pkg::claim_t                       in_data_i,
    output logic                                         out_valid_o,
    input  logic                                         out_ready_i,
    output logic                   [  cur_pkg::HazW-1:0] out_entry_o,
    output cur_update_pkg::claim_t                       out_data_o,
    input  logic                                         release_valid_i,
    input  logic                   [  cur_pkg::HazW-1:0] release_entry_i,
    output logic                                         idle_o
);

  cur_update_hazard #(
      .Entries(cur_pkg::HazardEntries),
      .Places (cur_pkg::ParkedEntries),
      .IndexW (cur_pkg::IndexW),
      .data_t (cur_update_pkg::claim_t)
  ) u_update_hazard (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready_o),
      .in_index_i     (in_index_i),
      .in_data_i      (in_data_i),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_entry_o    (out_entry_o),
      .out_data_o     (out_data_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_woken_o    (),
      .parked_o       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .release_valid_i(release_valid_i),
      .release_entry_i(release_entry_i),
      .idle_o         (idle_o)
  );

endmodule
