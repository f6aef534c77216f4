// Synchronous FIFO

module cur_fifo #(
    parameter type         data_t = logic,
    parameter int unsigned Depth  = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    output logic in_ready_o,
    input data_t in_data_i,
    output logic out_valid_o,
    input logic out_ready_i,
    output data_t out_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  data_t              store_q     [Depth];
  logic  [  PtrW-1:0] write_ptr_q;
  logic  [  PtrW-1:0] read_ptr_q;
  logic  [CountW-1:0] count_q;
  logic               push;
  logic               pop;

  assign in_ready_o  = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // Select the head by comparison where the depth is not a power of two, because the pointer
  // could otherwise index past the store
  if ((Depth > 1) && ((Depth & (Depth - 1)) == 0)) begin : g_index
    assign out_data_o = store_q[read_ptr_q];
  end else begin : g_compare
    always_comb begin
      out_data_o = store_q[0];
      for (int unsigned i = 1; i < Depth; i++) begin
        if (read_ptr_q == PtrW'(i)) begin
          out_data_o = store_q[i];
        end
      end
    end
  end

  // Advance pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PtrW'(Depth - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PtrW'(Depth - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // Store data
  always_ff @(posedge clk_i) begin
    if (push) begin
      store_q[write_ptr_q] <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  initial assert (Depth >= 1);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));

  a_pointers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(read_ptr_q) < Depth && 32'(write_ptr_q) < Depth);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
