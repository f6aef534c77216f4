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

  // Keep the line in a RAM of Depth - 1 words, written and read at one address every cycle.
  // The read returns the word written Depth - 1 cycles earlier, one cycle later.
  localparam int unsigned Words = Depth - 1;
  localparam int unsigned AddrW = $clog2(Words);

  logic [AddrW-1:0] addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
    end else begin
      addr_q <= (addr_q == AddrW'(Words - 1)) ? '0 : addr_q + 1'b1;
    end
  end

  cur_ram_1r1w #(
      .Words(Words),
      .Width(Width)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (1'b1),
      .write_addr_i(addr_q),
      .wdata_i     (in_i),
      .read_i      (1'b1),
      .read_addr_i (addr_q),
      .rdata_o     (out_o)
  );

`ifndef SYNTHESIS
  initial assert (Depth >= 3);

  a_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(addr_q) < Words);
`endif

endmodule
