// Unpack unit of the reduced build

module cur_unit_unpack (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  cur_pkg::job_t  [    cur_pkg::CfgReduced.jobs-1:0] job_table_i,
    input  logic                                              beat_valid_i,
    output logic                                              beat_ready_o,
    input  cur_pkg::beat_t                                    beat_i,
    input  logic           [           cur_pkg::RowDataW-1:0] beat_data_i,
    output logic                                              line_valid_o,
    input  logic                                              line_ready_i,
    output cur_pkg::line_t                                    line_o,
    output logic           [cur_pkg::CfgReduced.lanes*32-1:0] line_data_o
);

  cur_unpack #(
      .Cfg(cur_pkg::CfgReduced)
  ) u_unpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_table_i (job_table_i),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_i      (beat_i),
      .beat_data_i (beat_data_i),
      .line_valid_o(line_valid_o),
      .line_ready_i(line_ready_i),
      .line_o      (line_o),
      .line_data_o (line_data_o)
  );

endmodule

