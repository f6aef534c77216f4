// Index buffer write path with realignment

module cur_idx_write #(
    parameter int unsigned RowW  = 10,
    parameter int unsigned Width = 64
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 r_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  cur_pkg::idx_r_t                      r_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                 burst_valid_i,
    output logic                                 burst_pop_o,
    input  cur_idx_pkg::burst_t                  burst_i,
    output logic                 [3:0]           write_o,
    output logic                 [3:0][RowW-1:0] write_addr_o,
    output logic                 [3:0][ Width:0] write_data_o,
    output logic                                 arrive_valid_o,
    output cur_idx_pkg::arrive_t                 arrive_o
);

  import cur_pkg::*;
  import cur_idx_pkg::*;

  localparam int unsigned Banks = 4;

  // Block entry of lane 0 in the current beat, negative on a realigned first beat
  logic              in_burst_q;
  logic signed [6:0] entry_q;
  logic signed [6:0] entry;
  logic signed [6:0] entry_end;
  logic signed [6:0] entry_first;

  assign entry       = in_burst_q ? entry_q : (7'(burst_i.first) - 7'(burst_i.lane));
  assign entry_first = 7'(burst_i.first);
  assign entry_end   = 7'(burst_i.first) + 7'(burst_i.count);
  assign burst_pop_o = r_valid_i && r_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q <= 1'b0;
    end else if (r_valid_i) begin
      in_burst_q <= !r_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      entry_q <= entry + (burst_i.wide ? 7'sd2 : 7'sd4);
    end
  end

  // Route each lane to the bank of its entry
  logic [Banks-1:0]           write;
  logic [Banks-1:0][RowW-1:0] write_addr;
  logic [Banks-1:0][ Width:0] write_data;
  logic [      2:0]           written;

  always_comb begin
    written = '0;
    for (int b = 0; b < Banks; b++) begin
      logic        [1:0] lane;
      logic signed [6:0] target;
      lane = 2'(b) - entry[1:0];
      target = entry + 7'(lane);
      write[b]      = r_valid_i && (!burst_i.wide || !lane[1])
          && (target >= entry_first) && (target < entry_end);
      write_addr[b] = {burst_i.block[RowW-3:0], target[3:2]};
      if (burst_i.wide) begin
        write_data[b] = {r_i.resp[1], Width'(r_i.data[lane[0]*64+:64])};
      end else begin
        write_data[b] = {r_i.resp[1], Width'(r_i.data[lane*32+:32])};
      end
      written += 3'(write[b]);
    end
  end

  // Register the writes and report the entries in the same cycle
  logic    arrive_valid_q;
  arrive_t arrive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_o        <= '0;
      arrive_valid_q <= 1'b0;
    end else begin
      write_o        <= write;
      arrive_valid_q <= r_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      write_addr_o        <= write_addr;
      write_data_o        <= write_data;
      arrive_q.granted    <= burst_i.granted;
      arrive_q.ctx        <= burst_i.ctx;
      arrive_q.ring       <= burst_i.ring;
      arrive_q.count      <= written;
      arrive_q.block_done <= r_i.last && burst_i.last;
    end
  end

  assign arrive_valid_o = arrive_valid_q;
  assign arrive_o       = arrive_q;

`ifndef SYNTHESIS
  a_beat_has_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> burst_valid_i);

  a_entries_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> entry_end <= 7'sd16);
`endif

endmodule
