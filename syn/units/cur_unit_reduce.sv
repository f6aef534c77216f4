// Reducer of the reduced build

module cur_unit_reduce (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  cur_pkg::job_t       [    cur_pkg::CfgReduced.jobs-1:0] job_table_i,
    input  logic                                                   line_valid_i,
    output logic                                                   line_ready_o,
    input  cur_pkg::line_t                                         line_i,
    input  logic                [cur_pkg::CfgReduced.lanes*32-1:0] line_data_i,
    output logic                                                   drain_valid_o,
    input  logic                                                   drain_ready_i,
    output cur_pkg::drain_t                                        drain_o,
    output logic                [cur_pkg::CfgReduced.lanes*32-1:0] drain_data_o,
    output logic                                                   slot_free_valid_o,
    output cur_pkg::slot_free_t                                    slot_free_o,
    output logic                                                   line_done_o
);

  cur_reduce #(
      .Cfg(cur_pkg::CfgReduced)
  ) u_reduce (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_table_i      (job_table_i),
      .line_valid_i     (line_valid_i),
      .line_ready_o     (line_ready_o),
      .line_i           (line_i),
      .line_data_i      (line_data_i),
      .drain_valid_o    (drain_valid_o),
      .drain_ready_i    (drain_ready_i),
      .drain_o          (drain_o),
      .drain_data_o     (drain_data_o),
      .slot_free_valid_o(slot_free_valid_o),
      .slot_free_o      (slot_free_o),
      .line_done_o      (line_done_o)
  );

endmodule

