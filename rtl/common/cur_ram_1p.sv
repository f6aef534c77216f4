// One-port RAM wrapper

module cur_ram_1p #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 256
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     write_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  // Behavioural model of a one-port macro: read data one cycle after the request
  logic [Width-1:0] mem_q[Words];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (write_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

endmodule
