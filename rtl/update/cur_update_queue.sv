// Queue in a RAM with a look-ahead head

module cur_update_queue #(
    parameter type         data_t = logic,
    parameter int unsigned Depth  = 64
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  localparam int unsigned Width = $bits(data_t);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  // Head entries: a read can start every cycle while one is on its way
  localparam int unsigned HeadDepth = 4;
  localparam int unsigned HeadCountW = $clog2(HeadDepth + 1);

  logic [      PtrW-1:0] write_ptr_q;
  logic [      PtrW-1:0] read_ptr_q;
  logic [    CountW-1:0] stored_q;
  logic                  fetch;
  logic                  fetch_q;
  logic                  push;
  logic [     Width-1:0] rdata;
  logic [HeadCountW-1:0] head_count;

  assign in_ready_o = stored_q != CountW'(Depth);
  assign push = in_valid_i && in_ready_o;

  // Fetch while the head has room for the word in flight and one more
  assign fetch = (stored_q != '0) && ((HeadCountW'(fetch_q) + head_count) < HeadCountW'(HeadDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
      fetch_q     <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PtrW'(Depth - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (fetch) begin
        read_ptr_q <= (read_ptr_q == PtrW'(Depth - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CountW'(push) - CountW'(fetch);
      fetch_q  <= fetch;
    end
  end

  cur_ram_1r1w #(
      .Words(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (push),
      .write_addr_i(write_ptr_q),
      .wdata_i     (in_data_i),
      .read_i      (fetch),
      .read_addr_i (read_ptr_q),
      .rdata_o     (rdata)
  );

  // Head entries
  logic head_ready;

  cur_fifo #(
      .data_t(data_t),
      .Depth (HeadDepth)
  ) u_head (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fetch_q),
      .in_ready_o (head_ready),
      .in_data_i  (rdata),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (head_count)
  );

`ifndef SYNTHESIS
  initial assert (Depth >= 2);

  a_head_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_q |-> head_ready);

  a_stored_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored_q <= CountW'(Depth));
`endif

endmodule
