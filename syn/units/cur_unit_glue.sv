// Reset synchronizer and row arbiters of the reduced build

module cur_unit_glue
  import cur_pkg::*;
#(
    parameter cfg_t        Cfg   = CfgReduced,
    localparam int unsigned R     = Cfg.reducers,
    localparam int unsigned Feeds = (R >= Cfg.ports) ? 1 : Cfg.ports / R
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    output logic                                   rst_no,
    input  logic  [R-1:0][Feeds-1:0]               in_valid_i,
    output logic  [R-1:0][Feeds-1:0]               in_ready_o,
    input  beat_t [R-1:0][Feeds-1:0]               in_beat_i,
    input  logic  [R-1:0][Feeds-1:0][RowDataW-1:0] in_data_i,
    output logic  [R-1:0]                          out_valid_o,
    input  logic  [R-1:0]                          out_ready_i,
    output beat_t [R-1:0]                          out_beat_o,
    output logic  [R-1:0][RowDataW-1:0]            out_data_o
);

  cur_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  for (genvar r = 0; r < R; r++) begin : g_reducer
    cur_row_arb #(
        .Inputs(Feeds)
    ) u_row_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_no),
        .in_valid_i (in_valid_i[r]),
        .in_ready_o (in_ready_o[r]),
        .in_beat_i  (in_beat_i[r]),
        .in_data_i  (in_data_i[r]),
        .out_valid_o(out_valid_o[r]),
        .out_ready_i(out_ready_i[r]),
        .out_beat_o (out_beat_o[r]),
        .out_data_o (out_data_o[r])
    );
  end

endmodule
