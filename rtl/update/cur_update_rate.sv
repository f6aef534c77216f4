// Adagrad rate chain

module cur_update_rate
  import cur_pkg::*;
  import cur_update_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      in_valid_i,
    input  rate_in_t  in_i,
    output logic      out_valid_o,
    output rate_out_t out_o
);

  localparam int unsigned MulLatency = 3;
  localparam int unsigned AddLatency = 4;
  localparam int unsigned LzW = $clog2(DimW + 1);
  localparam logic [FpW-1:0] One = 32'h3F80_0000;

  // Cycles after in_valid_i at which each operation starts
  localparam int unsigned MulStart = 1 + DivLatency;
  localparam int unsigned StateStart = MulStart + MulLatency;
  localparam int unsigned SqrtStart = StateStart + AddLatency;
  localparam int unsigned EpsStart = SqrtStart + SqrtLatency;
  localparam int unsigned RateStart = EpsStart + AddLatency;

  // Convert D to binary32, exactly
  logic [ LzW-1:0] dim_lead;
  logic [DimW-2:0] dim_shifted;
  logic [ FpW-1:0] dim_float;

  always_comb begin
    dim_lead = LzW'(DimW);
    for (int i = 0; i < DimW; i++) begin
      if (in_i.dim[i]) dim_lead = LzW'(DimW - 1 - i);
    end
  end

  assign dim_shifted = (DimW - 1)'(in_i.dim << dim_lead);
  assign dim_float = (in_i.dim == '0) ? '0 :
      {1'b0, 8'(127 + DimW - 1) - 8'(dim_lead), dim_shifted, (24 - DimW)'(0)};

  logic           convert_valid_q;
  logic [FpW-1:0] dim_float_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      convert_valid_q <= 1'b0;
    end else begin
      convert_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    dim_float_q <= dim_float;
  end

  // Operands wait beside the chain until their operation starts
  logic [ FpW-1:0] sum_late;
  logic [ FpW-1:0] state_late;
  logic [ FpW-1:0] eps_late;
  logic [ FpW-1:0] lr_late;
  logic [HazW-1:0] entry_late;
  logic [ FpW-1:0] new_state;
  logic [ FpW-1:0] new_state_late;

  cur_update_delay #(
      .Width(FpW),
      .Depth(MulStart)
  ) u_sum_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (in_i.sum),
      .out_o (sum_late)
  );

  cur_update_delay #(
      .Width(FpW),
      .Depth(StateStart)
  ) u_state_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (in_i.state),
      .out_o (state_late)
  );

  cur_update_delay #(
      .Width(FpW),
      .Depth(EpsStart)
  ) u_eps_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (in_i.eps),
      .out_o (eps_late)
  );

  cur_update_delay #(
      .Width(FpW),
      .Depth(RateStart)
  ) u_lr_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (in_i.lr),
      .out_o (lr_late)
  );

  cur_update_delay #(
      .Width(HazW),
      .Depth(RateLatency)
  ) u_entry_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (in_i.entry),
      .out_o (entry_late)
  );

  cur_update_delay #(
      .Width(FpW),
      .Depth(RateLatency - SqrtStart)
  ) u_new_state_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (new_state),
      .out_o (new_state_late)
  );

  // Take r = 1 / D and m = S r
  logic           reciprocal_valid;
  logic [FpW-1:0] reciprocal;
  logic [FpW-1:0] mean;

  cur_fp_div u_reciprocal (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (convert_valid_q),
      .a_i        (One),
      .b_i        (dim_float_q),
      .out_valid_o(reciprocal_valid),
      .y_o        (reciprocal)
  );

  cur_fp_mul u_mean (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (sum_late),
      .b_i  (reciprocal),
      .y_o  (mean)
  );

  // Add m to the state
  cur_fp_add u_state (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (state_late),
      .b_i  (mean),
      .y_o  (new_state)
  );

  // Track the valid bit across the multiply and add
  logic [MulLatency+AddLatency-1:0] state_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_valid_q <= '0;
    end else begin
      state_valid_q <= {state_valid_q[MulLatency+AddLatency-2:0], reciprocal_valid};
    end
  end

  // Take the root and add eps
  logic           root_valid;
  logic [FpW-1:0] root;
  logic [FpW-1:0] denominator;

  cur_fp_sqrt u_root (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (state_valid_q[MulLatency+AddLatency-1]),
      .a_i        (new_state),
      .out_valid_o(root_valid),
      .y_o        (root)
  );

  cur_fp_add u_denominator (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (root),
      .b_i  (eps_late),
      .y_o  (denominator)
  );

  logic [AddLatency-1:0] denominator_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      denominator_valid_q <= '0;
    end else begin
      denominator_valid_q <= {denominator_valid_q[AddLatency-2:0], root_valid};
    end
  end

  // Divide lr by the denominator
  logic           rate_valid;
  logic [FpW-1:0] rate;

  cur_fp_div u_rate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (denominator_valid_q[AddLatency-1]),
      .a_i        (lr_late),
      .b_i        (denominator),
      .out_valid_o(rate_valid),
      .y_o        (rate)
  );

  assign out_valid_o = rate_valid;
  assign out_o = '{entry: entry_late, state: new_state_late, rate: rate};

`ifndef SYNTHESIS
  initial assert (RateStart + DivLatency == RateLatency);

  a_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));

  a_dim_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_i.dim != '0);

  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##RateLatency out_valid_o);
`endif

endmodule
