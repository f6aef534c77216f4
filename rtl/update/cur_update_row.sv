// Row update path

module cur_update_row #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgTraining
) (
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
    output cur_update_pkg::rdone_t                                 done_o
);

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam int unsigned HalfLanes = UpdLanes / 2;
  localparam int unsigned HalfW = HalfLanes * FpW;

  // Contexts, G lines, realignment, chunks and write-back
  logic                 lane_en;
  logic [LineDataW-1:0] lane_value;
  logic [LineDataW-1:0] lane_grad;
  logic [      FpW-1:0] lane_scale;
  logic [      FpW-1:0] lane_rate;
  logic [LineDataW-1:0] lane_updated;

  cur_update_row_ctl #(
      .Cfg(Cfg)
  ) u_ctl (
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
      .lane_en_o     (lane_en),
      .lane_value_o  (lane_value),
      .lane_grad_o   (lane_grad),
      .lane_scale_o  (lane_scale),
      .lane_rate_o   (lane_rate),
      .lane_updated_i(lane_updated)
  );

  // Split the lanes into two halves, each laid out as a unit of its own
  for (genvar half = 0; half < 2; half++) begin : g_lanes
    cur_update_lanes #(
        .Lanes(HalfLanes)
    ) u_lanes (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (lane_en),
        .value_i  (lane_value[half*HalfW+:HalfW]),
        .grad_i   (lane_grad[half*HalfW+:HalfW]),
        .scale_i  (lane_scale),
        .rate_i   (lane_rate),
        .updated_o(lane_updated[half*HalfW+:HalfW])
    );
  end

endmodule
