// Gather unit of the reduced build

module cur_unit_gather (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  cur_pkg::job_t  [cur_pkg::CfgReduced.jobs-1:0] job_table_i,
    input  logic                                          quad_valid_i,
    output logic                                          quad_ready_o,
    input  cur_pkg::quad_t                                quad_i,
    output logic                                          rd_valid_o,
    input  logic                                          rd_ready_i,
    output cur_pkg::rd_t                                  rd_o,
    output logic                                          stop_valid_o,
    output cur_pkg::stop_t                                stop_o,
    output logic                                          issued_valid_o,
    output logic           [           cur_pkg::RedW-1:0] issued_reducer_o,
    output logic           [          cur_pkg::SlotW-1:0] issued_slot_o
);

  cur_gather #(
      .Cfg (cur_pkg::CfgReduced),
      .Port(0)
  ) u_gather (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_table_i     (job_table_i),
      .quad_valid_i    (quad_valid_i),
      .quad_ready_o    (quad_ready_o),
      .quad_i          (quad_i),
      .rd_valid_o      (rd_valid_o),
      .rd_ready_i      (rd_ready_i),
      .rd_o            (rd_o),
      .stop_valid_o    (stop_valid_o),
      .stop_o          (stop_o),
      .issued_valid_o  (issued_valid_o),
      .issued_reducer_o(issued_reducer_o),
      .issued_slot_o   (issued_slot_o)
  );

endmodule

