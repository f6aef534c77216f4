// Merge block store

module cur_merge_store #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgDefault,
    localparam int unsigned LineBits = Cfg.lanes * cur_pkg::FpW,
    localparam int unsigned Blocks = cur_pkg::merge_blocks(Cfg),
    localparam int unsigned BlkW = $clog2(Blocks)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    dw_valid_i,
    output logic                                    dw_ready_o,
    input  logic [ cur_pkg::RedW-1:0]               dw_reducer_i,
    input  logic [cur_pkg::LineW-1:0]               dw_line_i,
    input  logic                                    dw_empty_i,
    input  logic [      LineBits-1:0]               dw_data_i,
    output logic [          BlkW-1:0]               dw_head_o,
    output logic [          BlkW-1:0]               dw_tail_o,
    input  logic [               3:0]               bank_req_i,
    input  logic [               3:0]               bank_write_i,
    input  logic [               3:0][    BlkW-1:0] bank_addr_i,
    input  logic [      LineBits-1:0]               bank_wdata_i,
    output logic [               3:0][LineBits-1:0] bank_rdata_o,
    input  logic                                    walk_req_i,
    input  logic [          BlkW-1:0]               walk_addr_i,
    output logic [          BlkW-1:0]               walk_next_o,
    input  logic                                    splice_i,
    input  logic [          BlkW-1:0]               splice_head_i,
    input  logic [          BlkW-1:0]               splice_tail_i,
    input  logic [            BlkW:0]               splice_blocks_i
);

  import cur_pkg::*;

  localparam int unsigned R = Cfg.reducers;
  localparam int unsigned Banks = MergeBlockLines;
  localparam int unsigned CountW = BlkW + 1;
  localparam int unsigned RedIdxW = (R > 1) ? $clog2(R) : 1;

  // Free list: never-used blocks first, then a linked list of freed partials
  logic               spare_valid_q;
  logic [   BlkW-1:0] spare_q;
  logic [ CountW-1:0] fresh_q;
  logic [   BlkW-1:0] free_head_q;
  logic [   BlkW-1:0] free_tail_q;
  logic [ CountW-1:0] free_count_q;
  logic               pending_q;
  logic               refill_fresh;
  logic               refill_list;
  logic               alloc;
  logic [ CountW-1:0] spliced;

  // Per reducer partial being drained
  logic [   BlkW-1:0] head_q         [R];
  logic [   BlkW-1:0] current_q      [R];

  // Next-block links
  logic               link_write;
  logic [   BlkW-1:0] link_addr;
  logic [   BlkW-1:0] link_data;
  logic               link_read;
  logic [   BlkW-1:0] link_read_addr;
  logic [   BlkW-1:0] link_rdata;

  // Drain line placement
  logic [RedIdxW-1:0] dw_index;
  logic [        1:0] dw_bank;
  logic               dw_new_block;
  logic               dw_fire;
  logic [   BlkW-1:0] dw_block;

  assign dw_bank = dw_line_i[1:0];
  assign dw_index = dw_reducer_i[RedIdxW-1:0];
  assign dw_new_block = (dw_bank == 2'd0);

  // Processor accesses win the bank, and a splice wins the link write port
  always_comb begin
    dw_ready_o = 1'b1;
    if (!dw_empty_i) begin
      dw_ready_o = !bank_req_i[dw_bank];
      if (dw_new_block) begin
        dw_ready_o = dw_ready_o && spare_valid_q && ((dw_line_i == '0) || !splice_i);
      end
    end
  end

  assign dw_fire = dw_valid_i && dw_ready_o;
  assign alloc = dw_fire && !dw_empty_i && dw_new_block;
  assign dw_block = dw_new_block ? spare_q : current_q[dw_index];
  assign dw_head_o = (dw_line_i == '0) ? spare_q : head_q[dw_index];
  assign dw_tail_o = dw_block;

  always_ff @(posedge clk_i) begin
    if (dw_fire && !dw_empty_i) begin
      current_q[dw_index] <= dw_block;
      if (dw_line_i == '0) begin
        head_q[dw_index] <= spare_q;
      end
    end
  end

  // Refill the spare block. A list refill waits while a splice links the last free block,
  // because the link RAM would return the old link in that cycle.
  assign refill_fresh = !spare_valid_q && (fresh_q != CountW'(Blocks));
  assign refill_list = !spare_valid_q && !refill_fresh && (free_count_q != '0) && !pending_q &&
      !walk_req_i && !(splice_i && (free_count_q == CountW'(1)));

  assign spliced = splice_i ? splice_blocks_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_valid_q <= 1'b0;
      spare_q       <= '0;
      fresh_q       <= '0;
      free_head_q   <= '0;
      free_tail_q   <= '0;
      free_count_q  <= '0;
      pending_q     <= 1'b0;
    end else begin
      if (alloc) begin
        spare_valid_q <= 1'b0;
      end else if (refill_fresh) begin
        spare_valid_q <= 1'b1;
        spare_q       <= fresh_q[BlkW-1:0];
        fresh_q       <= fresh_q + 1'b1;
      end else if (refill_list) begin
        spare_valid_q <= 1'b1;
        spare_q       <= free_head_q;
      end
      pending_q <= refill_list;

      // Follow the link of the block just taken
      if (pending_q) begin
        free_head_q <= link_rdata;
      end

      // Append a freed partial behind the tail
      if (splice_i) begin
        free_tail_q <= splice_tail_i;
        if (free_count_q == '0) begin
          free_head_q <= splice_head_i;
        end
      end
      free_count_q <= free_count_q + spliced - CountW'(refill_list);
    end
  end

  // Links: a splice joins the free tail, a drain joins its previous block
  assign link_write = (splice_i && (free_count_q != '0)) || (alloc && (dw_line_i != '0));
  assign link_addr = splice_i ? free_tail_q : current_q[dw_index];
  assign link_data = splice_i ? splice_head_i : spare_q;
  assign link_read = walk_req_i || refill_list;
  assign link_read_addr = walk_req_i ? walk_addr_i : free_head_q;
  assign walk_next_o = link_rdata;

  cur_ram_1r1w #(
      .Words(Blocks),
      .Width(BlkW)
  ) u_link_ram (
      .clk_i       (clk_i),
      .write_i     (link_write),
      .write_addr_i(link_addr),
      .wdata_i     (link_data),
      .read_i      (link_read),
      .read_addr_i (link_read_addr),
      .rdata_o     (link_rdata)
  );

  // Line banks by line within the block
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic drain_write;

    assign drain_write = dw_fire && !dw_empty_i && (dw_bank == 2'(b));

    cur_ram_1p #(
        .Words(Blocks),
        .Width(LineBits)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_req_i[b] || drain_write),
        .write_i(bank_req_i[b] ? bank_write_i[b] : 1'b1),
        .addr_i (bank_req_i[b] ? bank_addr_i[b] : dw_block),
        .wdata_i(bank_req_i[b] ? bank_wdata_i : dw_data_i),
        .rdata_o(bank_rdata_o[b])
    );
  end

`ifndef SYNTHESIS
  a_dw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dw_valid_i && !dw_ready_o |=> dw_valid_i && $stable(
      dw_line_i
  ) && $stable(
      dw_reducer_i
  ));
  a_alloc_spare :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> spare_valid_q);
  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_count_q + CountW'(spare_valid_q) <= fresh_q);
  a_walk_refill_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(walk_req_i && refill_list));
`endif

endmodule
