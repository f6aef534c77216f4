// Curassow-SLS inference top

module cur_sls_infer #(
    parameter cur_pkg::cfg_t Cfg        = cur_pkg::CfgDefault,
    parameter type           apb_req_t  = cur_pkg::apb_req_t,
    parameter type           apb_rsp_t  = cur_pkg::apb_rsp_t,
    parameter type           idx_req_t  = cur_pkg::idx_axi_req_t,
    parameter type           idx_rsp_t  = cur_pkg::idx_axi_rsp_t,
    parameter type           row_req_t  = cur_pkg::row_axi_req_t,
    parameter type           row_rsp_t  = cur_pkg::row_axi_rsp_t,
    parameter type           axis_req_t = cur_pkg::axis_req_t,
    parameter type           axis_rsp_t = cur_pkg::axis_rsp_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  apb_req_t                       apb_req_i,
    output apb_rsp_t                       apb_rsp_o,
    output idx_req_t                       idx_axi_req_o,
    input  idx_rsp_t                       idx_axi_rsp_i,
    output row_req_t  [     Cfg.ports-1:0] row_axi_req_o,
    input  row_rsp_t  [     Cfg.ports-1:0] row_axi_rsp_i,
    output axis_req_t                      axis_req_o,
    input  axis_rsp_t                      axis_rsp_i,
    output logic      [cur_pkg::Rings-1:0] irq_o
);

  import cur_pkg::*;

  // Reset release on the clock
  logic rst_n;

  cur_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Shared units
  job_t   [Cfg.jobs-1:0] job_table;
  logic                  obeat_valid;
  logic                  obeat_ready;
  obeat_t                obeat;
  logic   [RowDataW-1:0] obeat_data;
  logic                  done_valid;
  logic                  done_ready;
  done_t                 done;

  cur_sls_core #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .idx_req_t(idx_req_t),
      .idx_rsp_t(idx_rsp_t),
      .row_req_t(row_req_t),
      .row_rsp_t(row_rsp_t)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .idx_axi_req_o   (idx_axi_req_o),
      .idx_axi_rsp_i   (idx_axi_rsp_i),
      .row_axi_req_o   (row_axi_req_o),
      .row_axi_rsp_i   (row_axi_rsp_i),
      .irq_o           (irq_o),
      .job_table_o     (job_table),
      /* verilator lint_off PINCONNECTEMPTY */
      // Leave the training ports open: the inference core ties them off
      .abort_o         (),
      .obeat_valid_o   (obeat_valid),
      .obeat_ready_i   (obeat_ready),
      .obeat_o         (obeat),
      .obeat_data_o    (obeat_data),
      .done_valid_i    (done_valid),
      .done_ready_o    (done_ready),
      .done_i          (done),
      .bwd_valid_o     (),
      .bwd_ready_i     (1'b0),
      .bwd_o           (),
      .upd_rd_valid_i  (1'b0),
      .upd_rd_ready_o  (),
      .upd_rd_i        ('0),
      .upd_beat_valid_o(),
      .upd_beat_ready_i(1'b0),
      .upd_beat_o      (),
      .upd_beat_data_o (),
      .upd_done_valid_i(1'b0),
      .upd_done_ready_o(),
      .upd_done_i      ('0),
      .snoop_valid_i   ('0),
      .snoop_ready_o   (),
      .snoop_i         ('0)
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Output stream
  cur_out_stream #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .job_table_i  (job_table),
      .obeat_valid_i(obeat_valid),
      .obeat_ready_o(obeat_ready),
      .obeat_i      (obeat),
      .obeat_data_i (obeat_data),
      .axis_req_o   (axis_req_o),
      .axis_rsp_i   (axis_rsp_i),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready),
      .done_o       (done)
  );

`ifndef SYNTHESIS
  initial begin
    if (!cfg_legal(Cfg)) $fatal(1, "illegal build configuration");
    if (Cfg.training) $fatal(1, "training configuration on the inference top");
  end

  // Start no transfer in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_n |-> !apb_rsp_o.pready && !idx_axi_req_o.ar_valid
      && !idx_axi_req_o.aw_valid && !idx_axi_req_o.w_valid && !axis_req_o.tvalid);
  for (genvar p = 0; p < Cfg.ports; p++) begin : g_port_checks
    a_row_quiet_in_reset :
    assert property (@(posedge clk_i) !rst_n |-> !row_axi_req_o[p].ar_valid
        && !row_axi_req_o[p].r_ready);
  end
`endif

endmodule
