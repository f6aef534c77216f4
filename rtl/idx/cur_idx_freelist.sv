// Index buffer block free list

module cur_idx_freelist #(
    parameter  int unsigned Blocks = 256,
    localparam int unsigned BlockW = $clog2(Blocks),
    localparam int unsigned CountW = $clog2(Blocks + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output logic                          avail_o,
    input  logic                          pop_i,
    output logic [BlockW-1:0]             block_o,
    input  logic [       1:0]             push_i,
    input  logic [       1:0][BlockW-1:0] push_block_i,
    output logic [CountW-1:0]             count_o
);

  // Blocks never handed out come from a counter, so no fill after reset is needed
  logic [CountW-1:0] fresh_q;
  logic [CountW-1:0] free_q;
  logic [BlockW-1:0] read_ptr_q;
  logic [BlockW-1:0] write_ptr_q;
  logic [BlockW-1:0] store_q     [Blocks];
  logic              use_fresh;
  logic [BlockW-1:0] second_ptr;

  assign use_fresh  = fresh_q != CountW'(Blocks);
  assign avail_o    = free_q != '0;
  assign block_o    = use_fresh ? BlockW'(fresh_q) : store_q[read_ptr_q];
  assign count_o    = free_q;
  assign second_ptr = push_i[0] ? write_ptr_q + 1'b1 : write_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q     <= '0;
      free_q      <= CountW'(Blocks);
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
    end else begin
      if (pop_i && use_fresh) fresh_q <= fresh_q + 1'b1;
      if (pop_i && !use_fresh) read_ptr_q <= read_ptr_q + 1'b1;
      write_ptr_q <= write_ptr_q + BlockW'(push_i[0]) + BlockW'(push_i[1]);
      free_q <= free_q + CountW'(push_i[0]) + CountW'(push_i[1]) - CountW'(pop_i);
    end
  end

  // Store returned blocks
  always_ff @(posedge clk_i) begin
    if (push_i[0]) store_q[write_ptr_q] <= push_block_i[0];
    if (push_i[1]) store_q[second_ptr] <= push_block_i[1];
  end

`ifndef SYNTHESIS
  logic [Blocks-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (pop_i) held_q[block_o] <= 1'b1;
      for (int i = 0; i < 2; i++) begin
        if (push_i[i]) held_q[push_block_i[i]] <= 1'b0;
      end
    end
  end

  initial assert ((Blocks & (Blocks - 1)) == 0);

  a_pop_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> avail_o);

  a_never_twice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !held_q[block_o]);

  a_free_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i[0] |-> held_q[push_block_i[0]] && !(pop_i && block_o == push_block_i[0]));

  a_free_held_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i[1] |-> held_q[push_block_i[1]]
      && !(push_i[0] && push_block_i[0] == push_block_i[1]));

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q <= CountW'(Blocks));
`endif

endmodule
