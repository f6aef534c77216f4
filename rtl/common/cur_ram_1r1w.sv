// One-read one-write RAM wrapper

module cur_ram_1r1w #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     write_i,
    input  logic [$clog2(Words)-1:0] write_addr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     read_i,
    input  logic [$clog2(Words)-1:0] read_addr_i,
    output logic [        Width-1:0] rdata_o
);

  // Behavioural model of a register-file macro: read data one cycle after the request.
  // A read of the address written in the same cycle returns the old data.
  logic [Width-1:0] mem_q[Words];

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      mem_q[write_addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      rdata_o <= mem_q[read_addr_i];
    end
  end

endmodule
