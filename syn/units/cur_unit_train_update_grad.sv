// Gradient loader of the reduced training build

module cur_unit_train_update_grad (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  cur_pkg::job_t           [cur_pkg::CfgTrainingReduced.jobs-1:0] job_table_i,
    input  logic                                                           load_valid_i,
    output logic                                                           load_ready_o,
    input  cur_update_pkg::gload_t                                         load_i,
    output logic                                                           ready_valid_o,
    input  logic                                                           ready_ready_i,
    output cur_update_pkg::gready_t                                        ready_o,
    input  logic                                                           free_valid_i,
    input  logic                    [       cur_update_pkg::GradSlotW-1:0] free_slot_i,
    output logic                                                           rd_valid_o,
    input  logic                                                           rd_ready_i,
    output cur_pkg::rd_t                                                   rd_o,
    input  logic                                                           beat_valid_i,
    output logic                                                           beat_ready_o,
    input  cur_pkg::beat_t                                                 beat_i,
    input  logic                    [               cur_pkg::RowDataW-1:0] beat_data_i,
    input  logic                                                           row_line_valid_i,
    output logic                                                           row_line_ready_o,
    input  cur_update_pkg::gline_t                                         row_line_i,
    output logic                                                           row_gline_valid_o,
    output logic                    [       cur_update_pkg::LineDataW-1:0] row_gline_data_o,
    input  logic                                                           sum_line_valid_i,
    output logic                                                           sum_line_ready_o,
    input  cur_update_pkg::gline_t                                         sum_line_i,
    output logic                                                           sum_gline_valid_o,
    output logic                    [       cur_update_pkg::LineDataW-1:0] sum_gline_data_o
);

  cur_update_grad #(
      .Cfg(cur_pkg::CfgTrainingReduced)
  ) u_update_grad (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_table_i      (job_table_i),
      .load_valid_i     (load_valid_i),
      .load_ready_o     (load_ready_o),
      .load_i           (load_i),
      .ready_valid_o    (ready_valid_o),
      .ready_ready_i    (ready_ready_i),
      .ready_o          (ready_o),
      .free_valid_i     (free_valid_i),
      .free_slot_i      (free_slot_i),
      .rd_valid_o       (rd_valid_o),
      .rd_ready_i       (rd_ready_i),
      .rd_o             (rd_o),
      .beat_valid_i     (beat_valid_i),
      .beat_ready_o     (beat_ready_o),
      .beat_i           (beat_i),
      .beat_data_i      (beat_data_i),
      .row_line_valid_i (row_line_valid_i),
      .row_line_ready_o (row_line_ready_o),
      .row_line_i       (row_line_i),
      .row_gline_valid_o(row_gline_valid_o),
      .row_gline_data_o (row_gline_data_o),
      .sum_line_valid_i (sum_line_valid_i),
      .sum_line_ready_o (sum_line_ready_o),
      .sum_line_i       (sum_line_i),
      .sum_gline_valid_o(sum_gline_valid_o),
      .sum_gline_data_o (sum_gline_data_o)
  );

endmodule

