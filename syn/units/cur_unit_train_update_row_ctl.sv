// Row path control of the update unit of the reduced training build

module cur_unit_train_update_row_ctl (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   ctx_valid_i,
    output logic                                                   ctx_ready_o,
    input  cur_update_pkg::rctx_t                                  ctx_i,
    input  logic                                                   beat_valid_i,
    output logic                                                   beat_ready_o,
    input  cur_pkg::beat_t                                         beat_i,
    input  logic                   [        cur_pkg::RowDataW-1:0] beat_data_i,
    output logic                                                   line_valid_o,
    input  logic                                                   line_ready_i,
    output cur_update_pkg::gline_t                                 line_o,
    input  logic                                                   gline_valid_i,
    input  logic                   [cur_update_pkg::LineDataW-1:0] gline_data_i,
    output logic                                                   wcmd_valid_o,
    input  logic                                                   wcmd_ready_i,
    output cur_pkg::wcmd_t                                         wcmd_o,
    output logic                                                   wdata_valid_o,
    input  logic                                                   wdata_ready_i,
    output cur_pkg::wdata_t                                        wdata_o,
    output logic                                                   done_valid_o,
    output cur_update_pkg::rdone_t                                 done_o,
    output logic                                                   lane_en_o,
    output logic                   [cur_update_pkg::LineDataW-1:0] lane_value_o,
    output logic                   [cur_update_pkg::LineDataW-1:0] lane_grad_o,
    output logic                   [             cur_pkg::FpW-1:0] lane_scale_o,
    output logic                   [             cur_pkg::FpW-1:0] lane_rate_o,
    input  logic                   [cur_update_pkg::LineDataW-1:0] lane_updated_i
);

  cur_update_row_ctl #(
      .Cfg(cur_pkg::CfgTrainingReduced)
  ) u_update_row_ctl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_valid_i   (ctx_valid_i),
      .ctx_ready_o   (ctx_ready_o),
      .ctx_i         (ctx_i),
      .beat_valid_i  (beat_valid_i),
      .beat_ready_o  (beat_ready_o),
      .beat_i        (beat_i),
      .beat_data_i   (beat_data_i),
      .line_valid_o  (line_valid_o),
      .line_ready_i  (line_ready_i),
      .line_o        (line_o),
      .gline_valid_i (gline_valid_i),
      .gline_data_i  (gline_data_i),
      .wcmd_valid_o  (wcmd_valid_o),
      .wcmd_ready_i  (wcmd_ready_i),
      .wcmd_o        (wcmd_o),
      .wdata_valid_o (wdata_valid_o),
      .wdata_ready_i (wdata_ready_i),
      .wdata_o       (wdata_o),
      .done_valid_o  (done_valid_o),
      .done_o        (done_o),
      .lane_en_o     (lane_en_o),
      .lane_value_o  (lane_value_o),
      .lane_grad_o   (lane_grad_o),
      .lane_scale_o  (lane_scale_o),
      .lane_rate_o   (lane_rate_o),
      .lane_updated_i(lane_updated_i)
  );

endmodule

