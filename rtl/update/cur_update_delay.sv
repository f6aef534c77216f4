// Fixed delay line

module cur_update_delay #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] in_i,
    output logic [Width-1:0] out_o
);

  // Write every cycle and read the word written Depth - 1 cycles earlier, which the RAM
  // returns one cycle later. When the RAM holds exactly Depth - 1 words, both addresses are
  // the same, and the RAM then returns the old word.
  localparam int unsigned AddrW = $clog2(Depth - 1);
  localparam int unsigned Words = 1 << AddrW;

  logic [AddrW-1:0] write_addr_q;
  logic [AddrW-1:0] read_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
    end else begin
      write_addr_q <= write_addr_q + 1'b1;
    end
  end

  assign read_addr = write_addr_q - AddrW'(Depth - 1);

  cur_ram_1r1w #(
      .Words(Words),
      .Width(Width)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (1'b1),
      .write_addr_i(write_addr_q),
      .wdata_i     (in_i),
      .read_i      (1'b1),
      .read_addr_i (read_addr),
      .rdata_o     (out_o)
  );

`ifndef SYNTHESIS
  initial assert (Depth >= 3);
`endif

endmodule
