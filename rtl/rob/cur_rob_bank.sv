// Reorder data bank with write holding

module cur_rob_bank #(
    parameter int unsigned Words     = 256,
    parameter int unsigned Width     = 512,
    parameter int unsigned HoldDepth = 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     read_i,
    input  logic [$clog2(Words)-1:0] read_addr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     write_valid_i,
    input  logic [$clog2(Words)-1:0] write_addr_i,
    input  logic [        Width-1:0] write_data_i,
    input  logic                     write_err_i,
    output logic                     full_o,
    output logic                     stored_valid_o,
    output logic [$clog2(Words)-1:0] stored_addr_o,
    output logic                     stored_err_o
);

  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned PtrW = (HoldDepth > 1) ? $clog2(HoldDepth) : 1;
  localparam int unsigned CountW = $clog2(HoldDepth + 1);

  // Holding buffer
  logic [ AddrW-1:0] hold_addr_q  [HoldDepth];
  logic [ Width-1:0] hold_data_q  [HoldDepth];
  logic              hold_err_q   [HoldDepth];
  logic [  PtrW-1:0] hold_write_q;
  logic [  PtrW-1:0] hold_read_q;
  logic [CountW-1:0] hold_count_q;
  logic              hold_empty;
  logic              hold_push;
  logic              hold_pop;
  logic              write_direct;

  assign hold_empty   = (hold_count_q == '0);
  assign full_o       = (hold_count_q == CountW'(HoldDepth));

  // Give the bank to the read, else to the oldest held write
  assign hold_pop     = !read_i && !hold_empty;
  assign write_direct = !read_i && hold_empty && write_valid_i;
  assign hold_push    = write_valid_i && !write_direct;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_write_q <= '0;
      hold_read_q  <= '0;
      hold_count_q <= '0;
    end else begin
      if (hold_push) begin
        hold_write_q <= (hold_write_q == PtrW'(HoldDepth - 1)) ? '0 : hold_write_q + 1'b1;
      end
      if (hold_pop) begin
        hold_read_q <= (hold_read_q == PtrW'(HoldDepth - 1)) ? '0 : hold_read_q + 1'b1;
      end
      hold_count_q <= hold_count_q + CountW'(hold_push) - CountW'(hold_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_push) begin
      hold_addr_q[hold_write_q] <= write_addr_i;
      hold_data_q[hold_write_q] <= write_data_i;
      hold_err_q[hold_write_q]  <= write_err_i;
    end
  end

  // Data RAM
  logic             ram_req;
  logic [AddrW-1:0] ram_addr;
  logic [Width-1:0] ram_wdata;

  assign ram_req   = read_i || hold_pop || write_direct;
  assign ram_addr  = read_i ? read_addr_i : (hold_empty ? write_addr_i : hold_addr_q[hold_read_q]);
  assign ram_wdata = hold_empty ? write_data_i : hold_data_q[hold_read_q];

  cur_ram_1p #(
      .Words(Words),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .write_i(!read_i),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(rdata_o)
  );

  // Report the beat written to the RAM
  assign stored_valid_o = hold_pop || write_direct;
  assign stored_addr_o  = hold_empty ? write_addr_i : hold_addr_q[hold_read_q];
  assign stored_err_o   = hold_empty ? write_err_i : hold_err_q[hold_read_q];

`ifndef SYNTHESIS
  a_hold_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_count_q <= CountW'(HoldDepth));

  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_push |-> !full_o || hold_pop);

  a_no_read_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o |-> !read_i);

  a_full_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o |-> hold_pop);
`endif

endmodule
