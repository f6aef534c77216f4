// Unknown control outputs after reset

module tb_x_check #(
    parameter int unsigned Ports    = 1,
    parameter bit          Training = 1'b0
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input cur_pkg::apb_req_t                          apb_req_i,
    input cur_pkg::apb_rsp_t                          apb_rsp_i,
    input cur_pkg::idx_axi_req_t                      idx_req_i,
    input cur_pkg::row_axi_req_t [Ports-1:0]          row_req_i,
    input cur_pkg::axis_req_t                         axis_req_i,
    input cur_pkg::wr_axi_req_t                       wr_req_i,
    input logic                  [cur_pkg::Rings-1:0] irq_i
);
  import tb_mem_pkg::*;

  bit     reset_seen = 1'b0;
  longint checked = 0;
  longint unknown = 0;

  // Report an unknown control output, zero-extended to 32 bits by the caller
  function automatic void check(string name, logic [31:0] value);
    if ($isunknown(value)) begin
      unknown++;
      fail($sformatf("%s is %b after reset", name, value));
    end
  endfunction

  always @(negedge clk_i) begin
    if (!rst_ni) reset_seen = 1'b1;

    // Sample half a cycle after the edge, from the first cycle after reset ends
    if (rst_ni === 1'b1 && reset_seen) begin
      checked++;
      check("irq_o", 32'(irq_i));

      // PSLVERR is only defined while PREADY ends a transfer
      check("apb pready", 32'(apb_rsp_i.pready));
      if (apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready === 1'b1)
        check("apb pslverr", 32'(apb_rsp_i.pslverr));

      check("index ar_valid", 32'(idx_req_i.ar_valid));
      check("index r_ready", 32'(idx_req_i.r_ready));
      check("index aw_valid", 32'(idx_req_i.aw_valid));
      check("index w_valid", 32'(idx_req_i.w_valid));
      check("index w_last", 32'(idx_req_i.w.last));
      check("index b_ready", 32'(idx_req_i.b_ready));

      for (int p = 0; p < Ports; p++) begin
        check($sformatf("row port %0d ar_valid", p), 32'(row_req_i[p].ar_valid));
        check($sformatf("row port %0d r_ready", p), 32'(row_req_i[p].r_ready));
      end

      if (Training) begin
        check("write aw_valid", 32'(wr_req_i.aw_valid));
        check("write w_valid", 32'(wr_req_i.w_valid));
        check("write w_last", 32'(wr_req_i.w.last));
        check("write b_ready", 32'(wr_req_i.b_ready));
      end else begin
        check("stream tvalid", 32'(axis_req_i.tvalid));
        check("stream tlast", 32'(axis_req_i.tlast));
      end
    end
  end

  final begin
    $display("METRIC x_check_cycles %0d", checked);
    $display("TB: control outputs checked for X on %0d cycles, %0d unknown", checked, unknown);
  end

endmodule

// Bind into the gate-level testbench
`ifdef CUR_TRAIN
bind tb_top tb_x_check #(
    .Ports   (Ports),
    .Training(1'b1)
) u_x_check (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .apb_req_i (apb_req),
    .apb_rsp_i (apb_rsp),
    .idx_req_i (idx_req),
    .row_req_i (row_req),
    .axis_req_i(axis_req),
    .wr_req_i  (wr_req),
    .irq_i     (irq)
);
`else
bind tb_top tb_x_check #(
    .Ports   (Ports),
    .Training(1'b0)
) u_x_check (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .apb_req_i (apb_req),
    .apb_rsp_i (apb_rsp),
    .idx_req_i (idx_req),
    .row_req_i (row_req),
    .axis_req_i(axis_req),
    .wr_req_i  ('0),
    .irq_i     (irq)
);
`endif
