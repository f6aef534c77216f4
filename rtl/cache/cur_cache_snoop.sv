// Hot-row cache snoop of written bursts

module cur_cache_snoop #(
    parameter cur_pkg::cfg_t Cfg       = cur_pkg::CfgDefault,
    parameter int unsigned   SetW      = $clog2(Cfg.cache_lines / cur_pkg::CacheWays),
    parameter int unsigned   LineAddrW = cur_pkg::AddrW - 6
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // write port
    input  logic                            snoop_valid_i,
    output logic                            snoop_ready_o,
    input  cur_pkg::snoop_t                 snoop_i,
    // allocations of the lookup pipeline
    input  logic                            commit_i,
    input  logic                            alloc_i,
    input  logic            [          1:0] alloc_way_i,
    input  logic            [LineAddrW-1:0] commit_line_i,
    input  logic                            recent_alloc_i[2],
    input  logic            [          1:0] recent_way_i  [2],
    input  logic            [LineAddrW-1:0] recent_line_i,
    // line applied in the next cycle
    output logic                            next_valid_o,
    output logic            [LineAddrW-1:0] next_line_o,
    // line state
    output logic                            apply_o,
    output logic            [     SetW-1:0] apply_set_o,
    output logic            [          3:0] apply_ways_o
);

  import cur_pkg::*;

  localparam int unsigned TagW = LineAddrW - SetW;

  // Issue the lines of the burst, then wait for the last one to be applied
  logic [7:0] beat_q;
  logic       issued_q;
  logic       issue;
  logic       issue_last;

  assign issue      = snoop_valid_i && !issued_q;
  assign issue_last = beat_q == snoop_i.len;

  // Stage 0: read the tags of the snoop copy
  logic                 s0_valid_q;
  logic                 s0_last_q;
  logic [LineAddrW-1:0] s0_line_q;
  logic                 s1_valid_q;
  logic                 s1_last_q;
  logic [LineAddrW-1:0] s1_line_q;
  logic                 s2_valid_q;
  logic                 s2_last_q;
  logic [     SetW-1:0] s2_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q     <= '0;
      issued_q   <= 1'b0;
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      if (issue) begin
        beat_q   <= issue_last ? '0 : beat_q + 1'b1;
        issued_q <= issue_last;
      end else if (snoop_ready_o) begin
        issued_q <= 1'b0;
      end
      s0_valid_q <= issue;
      s1_valid_q <= s0_valid_q;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s0_line_q <= (beat_q == '0) ? snoop_i.line : {s0_line_q[LineAddrW-1:6], s0_line_q[5:0] + 6'd1};
    end
    s0_last_q <= issue_last;
    s1_line_q <= s0_line_q;
    s1_last_q <= s0_last_q;
    s2_set_q  <= s1_line_q[SetW-1:0];
    s2_last_q <= s1_last_q;
  end

  logic [3:0][TagW-1:0] tags;

  for (genvar w = 0; w < CacheWays; w++) begin : g_tags
    cur_ram_1r1w #(
        .Words(1 << SetW),
        .Width(TagW)
    ) u_tag_ram (
        .clk_i       (clk_i),
        .write_i     (commit_i && alloc_i && alloc_way_i == 2'(w)),
        .write_addr_i(commit_line_i[SetW-1:0]),
        .wdata_i     (commit_line_i[LineAddrW-1:SetW]),
        .read_i      (s0_valid_q),
        .read_addr_i (s0_line_q[SetW-1:0]),
        .rdata_o     (tags[w])
    );
  end

  // Stage 1: compare tags, and the line with the two commits that the tag read missed
  logic [3:0] s2_raw_match_q;
  logic       s2_same_set_q  [2];
  logic       s2_same_line_q [2];

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < CacheWays; w++) begin
      s2_raw_match_q[w] <= tags[w] == s1_line_q[LineAddrW-1:SetW];
    end
    s2_same_set_q[0]  <= commit_i && commit_line_i[SetW-1:0] == s1_line_q[SetW-1:0];
    s2_same_line_q[0] <= commit_i && commit_line_i == s1_line_q;
    s2_same_set_q[1]  <= recent_line_i[SetW-1:0] == s1_line_q[SetW-1:0];
    s2_same_line_q[1] <= recent_line_i == s1_line_q;
  end

  assign next_valid_o = s1_valid_q;
  assign next_line_o  = s1_line_q;

  // Stage 2: apply, the later commit taking precedence
  always_comb begin
    for (int w = 0; w < CacheWays; w++) begin
      if (s2_same_set_q[0] && recent_alloc_i[0] && recent_way_i[0] == 2'(w)) begin
        apply_ways_o[w] = s2_same_line_q[0];
      end else if (s2_same_set_q[1] && recent_alloc_i[1] && recent_way_i[1] == 2'(w)) begin
        apply_ways_o[w] = s2_same_line_q[1];
      end else begin
        apply_ways_o[w] = s2_raw_match_q[w];
      end
    end
  end

  assign apply_o       = s2_valid_q;
  assign apply_set_o   = s2_set_q;
  assign snoop_ready_o = s2_valid_q && s2_last_q;

`ifndef SYNTHESIS
  a_snoop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snoop_valid_i && !snoop_ready_o |=> snoop_valid_i && $stable(
      snoop_i
  ));

  a_ready_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_ready_o |-> snoop_valid_i);

  a_one_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snoop_valid_i |-> 32'(snoop_i.line[11:6]) + 32'(snoop_i.len) < 64);
`endif

endmodule
