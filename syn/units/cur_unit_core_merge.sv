// Read and completion merges of the core of the reduced builds

module cur_unit_core_merge (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           rd_valid_i,
    output logic           rd_ready_o,
    input  cur_pkg::rd_t   rd_i,
    input  logic           upd_rd_valid_i,
    output logic           upd_rd_ready_o,
    input  cur_pkg::rd_t   upd_rd_i,
    output logic           rd_valid_o,
    input  logic           rd_ready_i,
    output cur_pkg::rd_t   rd_o,
    input  logic           done_valid_i,
    output logic           done_ready_o,
    input  cur_pkg::done_t done_i,
    input  logic           upd_done_valid_i,
    output logic           upd_done_ready_o,
    input  cur_pkg::done_t upd_done_i,
    output logic           done_valid_o,
    input  logic           done_ready_i,
    output cur_pkg::done_t done_o
);

  cur_stream_merge #(
      .data_t(cur_pkg::rd_t)
  ) u_rd_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_valid_i (rd_valid_i),
      .first_ready_o (rd_ready_o),
      .first_i       (rd_i),
      .second_valid_i(upd_rd_valid_i),
      .second_ready_o(upd_rd_ready_o),
      .second_i      (upd_rd_i),
      .out_valid_o   (rd_valid_o),
      .out_ready_i   (rd_ready_i),
      .out_o         (rd_o)
  );

  cur_stream_merge #(
      .data_t(cur_pkg::done_t)
  ) u_done_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_valid_i (done_valid_i),
      .first_ready_o (done_ready_o),
      .first_i       (done_i),
      .second_valid_i(upd_done_valid_i),
      .second_ready_o(upd_done_ready_o),
      .second_i      (upd_done_i),
      .out_valid_o   (done_valid_o),
      .out_ready_i   (done_ready_i),
      .out_o         (done_o)
  );

endmodule
