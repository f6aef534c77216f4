// Block fetch burst generator

module cur_idx_burst #(
    parameter cur_pkg::cfg_t Cfg     = cur_pkg::CfgDefault,
    parameter bit            Weights = 1'b0,
    parameter int unsigned   Bursts  = 64
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  cur_pkg::job_t       [Cfg.jobs-1:0] job_table_i,
    input  logic                               cmd_valid_i,
    output logic                               cmd_ready_o,
    input  cur_idx_pkg::cmd_t                  cmd_i,
    output logic                               ar_valid_o,
    input  logic                               ar_ready_i,
    output cur_pkg::idx_ax_t                   ar_o,
    output logic                               burst_valid_o,
    input  logic                               burst_pop_i,
    output cur_idx_pkg::burst_t                burst_o
);

  import cur_pkg::*;
  import cur_idx_pkg::*;

  // Each stage reads only the descriptor and command fields it needs
  /* verilator lint_off UNUSEDSIGNAL */

  localparam logic [IdxIdW-1:0] Id = Weights ? IdxIdWeights : IdxIdIndices;
  localparam int unsigned JobIdxW = (Cfg.jobs > 1) ? $clog2(Cfg.jobs) : 1;
  localparam logic [2:0] Size16 = 3'd4;

  // Locate the block
  logic            s1_valid_q;
  logic            s1_ready;
  cmd_t            s1_q;
  logic [PosW-1:0] s1_pos_q;

  assign cmd_ready_o = !s1_valid_q || s1_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (cmd_ready_o) begin
      s1_valid_q <= cmd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      s1_q     <= cmd_i;
      s1_pos_q <= cmd_i.start + PosW'({cmd_i.number, 4'b0000});
    end
  end

  // Add the low address half
  logic              s2_valid_q;
  logic              s2_ready;
  cmd_t              s2_q;
  logic              s2_wide_q;
  logic  [     31:0] s2_offset_high_q;
  logic  [     32:0] s2_low_q;
  desc_t             s1_desc;
  logic              s1_wide;
  logic  [     31:0] s1_base_low;
  logic  [AddrW-1:0] s1_offset;

  assign s1_desc = job_table_i[JobIdxW'(s1_q.job)].desc;
  assign s1_wide = Weights ? 1'b0 : s1_desc.index64;
  assign s1_base_low = Weights ? s1_desc.weights_addr[31:0] : s1_desc.indices_addr[31:0];
  assign s1_offset = s1_wide ? {13'b0, s1_pos_q, 3'b000} : {14'b0, s1_pos_q, 2'b00};
  assign s1_ready = !s2_valid_q || s2_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s1_ready) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && s1_ready) begin
      s2_q             <= s1_q;
      s2_wide_q        <= s1_wide;
      s2_offset_high_q <= s1_offset[63:32];
      s2_low_q         <= {1'b0, s1_base_low} + {1'b0, s1_offset[31:0]};
    end
  end

  // Add the high address half
  logic              s3_valid_q;
  logic              s3_ready;
  cmd_t              s3_q;
  logic              s3_wide_q;
  logic  [AddrW-1:0] s3_addr_q;
  desc_t             s2_desc;
  logic  [     31:0] s2_base_high;

  assign s2_desc = job_table_i[JobIdxW'(s2_q.job)].desc;
  assign s2_base_high = Weights ? s2_desc.weights_addr[63:32] : s2_desc.indices_addr[63:32];
  assign s2_ready = !s3_valid_q || s3_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (s2_ready) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && s2_ready) begin
      s3_q      <= s2_q;
      s3_wide_q <= s2_wide_q;
      s3_addr_q <= {s2_base_high + s2_offset_high_q + 32'(s2_low_q[32]), s2_low_q[31:0]};
    end
  end

  // Split the block at a 4 KB boundary, at most two bursts
  logic    [            7:0] bytes;
  logic    [           12:0] to_page;
  logic                      split;
  logic    [            7:0] first_bytes;
  logic    [BlockEntryW-1:0] first_count;
  logic    [            4:0] first_beats;
  logic    [            7:0] second_bytes;
  logic    [            4:0] second_beats;
  logic                      second_q;
  logic                      ar_valid_q;
  idx_ax_t                   ar_q;
  logic                      burst_ready;
  logic                      issue;
  burst_t                    burst_in;

  always_comb begin
    bytes   = s3_wide_q ? {s3_q.count, 3'b000} : {1'b0, s3_q.count, 2'b00};
    to_page = 13'd4096 - {1'b0, s3_addr_q[11:0]};
    split   = 13'(bytes) > to_page;
    if (split) begin
      first_bytes = to_page[7:0];
      first_count = s3_wide_q ? BlockEntryW'(to_page[7:3]) : BlockEntryW'(to_page[7:2]);
    end else begin
      first_bytes = bytes;
      first_count = s3_q.count;
    end
    first_beats  = 5'((9'(s3_addr_q[3:0]) + 9'(first_bytes) + 9'd15) >> 4);
    second_bytes = bytes - first_bytes;
    second_beats = 5'((9'(second_bytes) + 9'd15) >> 4);
  end

  assign issue    = s3_valid_q && burst_ready && (!ar_valid_q || ar_ready_i);
  assign s3_ready = issue && (second_q || !split);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q   <= 1'b0;
      ar_valid_q <= 1'b0;
    end else begin
      if (issue) begin
        second_q <= split && !second_q;
      end
      if (issue) begin
        ar_valid_q <= 1'b1;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_q.id    <= Id;
      ar_q.size  <= Size16;
      ar_q.burst <= AxiBurstIncr;
      ar_q.cache <= 4'b0011;
      ar_q.prot  <= 3'b000;
      if (second_q) begin
        ar_q.addr <= {s3_addr_q[AddrW-1:12] + 1'b1, 12'h000};
        ar_q.len  <= 8'(second_beats - 1'b1);
      end else begin
        ar_q.addr <= {s3_addr_q[AddrW-1:4], 4'h0};
        ar_q.len  <= 8'(first_beats - 1'b1);
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  always_comb begin
    burst_in         = '0;
    burst_in.granted = s3_q.granted;
    burst_in.ctx     = s3_q.ctx;
    burst_in.block   = s3_q.block;
    burst_in.ring    = s3_q.ring;
    burst_in.wide    = s3_wide_q;
    if (second_q) begin
      burst_in.first = first_count;
      burst_in.lane  = 2'b00;
      burst_in.count = s3_q.count - first_count;
      burst_in.last  = 1'b1;
    end else begin
      burst_in.first = '0;
      burst_in.lane  = s3_wide_q ? {1'b0, s3_addr_q[3]} : s3_addr_q[3:2];
      burst_in.count = first_count;
      burst_in.last  = !split;
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // Match bursts to in-order responses
  cur_fifo #(
      .data_t(burst_t),
      .Depth (Bursts)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (burst_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_valid_o),
      .out_ready_i(burst_pop_i),
      .out_data_o (burst_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  a_element_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q |-> (s3_wide_q ? (s3_addr_q[2:0] == '0) : (s3_addr_q[1:0] == '0)));

  a_short_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> first_beats <= 5'd9);

  a_pop_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_pop_i |-> burst_valid_o);
`endif

endmodule
