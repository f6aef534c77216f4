// Round-robin arbiter

module cur_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [                      N-1:0] req_i,
    input  logic                               advance_i,
    output logic [                      N-1:0] grant_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] index_o
);

  localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] mask_q;
  logic [N-1:0] masked;
  logic [N-1:0] pick;

  // Prefer requests above the last grant
  assign masked = req_i & mask_q;

  always_comb begin
    pick = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req_i[i]) pick = N'(1) << i;
    end
    if (masked != '0) begin
      pick = '0;
      for (int i = N - 1; i >= 0; i--) begin
        if (masked[i]) pick = N'(1) << i;
      end
    end
  end

  assign grant_o = pick;

  always_comb begin
    index_o = '0;
    for (int i = 0; i < N; i++) begin
      if (pick[i]) index_o = IndexW'(i);
    end
  end

  // Move the priority past the granted request
  if (N > 1) begin : g_rotate
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q <= '1;
      end else if (advance_i && (req_i != '0)) begin
        mask_q <= ~((pick << 1) - N'(1)) & ~pick;
      end
    end
  end else begin : g_single
    logic unused_advance;
    assign unused_advance = advance_i;
    assign mask_q = '1;
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
`endif

endmodule
