// FP32 square root

module cur_fp_sqrt (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    input  logic [31:0] a_i,
    output logic        out_valid_o,
    output logic [31:0] y_o
);

  import cur_update_pkg::SqrtLatency;

  localparam int unsigned ManW = 24;
  localparam int unsigned LzW = $clog2(ManW + 1);
  // Root bits after the leading one, with a round bit
  localparam int unsigned Steps = ManW;
  localparam int unsigned RootW = ManW + 1;
  // Partial remainder in units of 2^-24, which stays below 2^26
  localparam int unsigned RemW = 27;
  localparam int unsigned TrialW = RemW + 1;
  localparam int unsigned ExpW = 10;
  localparam int unsigned Bias = 127;
  localparam logic [31:0] CanonNaN = 32'h7FC0_0000;

  // Classify
  logic            a_nan;
  logic            a_inf;
  logic            a_zero;
  logic [ManW-1:0] a_man;
  logic [ LzW-1:0] a_lead;

  assign a_nan  = (a_i[30:23] == '1) && (a_i[22:0] != '0);
  assign a_inf  = (a_i[30:23] == '1) && (a_i[22:0] == '0);
  assign a_zero = a_i[30:0] == '0;
  assign a_man  = {a_i[30:23] != '0, a_i[22:0]};

  // Count leading zeros of a subnormal mantissa
  always_comb begin
    a_lead = LzW'(ManW);
    for (int i = 0; i < ManW; i++) begin
      if (a_man[i]) a_lead = LzW'(ManW - 1 - i);
    end
  end

  logic                   s1_special;
  logic        [    31:0] s1_special_value;
  logic        [ManW-1:0] s1_man;
  logic        [ LzW-1:0] s1_lead;
  logic signed [ExpW-1:0] s1_exp;

  always_ff @(posedge clk_i) begin
    s1_special <= a_nan || a_inf || a_zero || a_i[31];
    // Keep the sign of zero, and return NaN for every other negative input
    if (a_zero) begin
      s1_special_value <= a_i;
    end else if (a_nan || a_i[31]) begin
      s1_special_value <= CanonNaN;
    end else begin
      s1_special_value <= a_i;
    end
    s1_man  <= a_man;
    s1_lead <= a_lead;
    s1_exp  <= ExpW'((a_i[30:23] == '0) ? 1 : a_i[30:23]) - ExpW'(Bias);
  end

  // Normalize, and make the unbiased exponent even
  logic signed [ExpW-1:0] unbiased;
  logic        [ManW-1:0] normalized;
  logic        [ManW+1:0] radicand;

  assign unbiased   = s1_exp - ExpW'(s1_lead);
  assign normalized = s1_man << s1_lead;
  assign radicand   = unbiased[0] ? {1'b0, normalized, 1'b0} : {2'b00, normalized};

  logic            s2_special;
  logic [    31:0] s2_special_value;
  logic [     7:0] s2_exp;
  logic [RemW-1:0] s2_remainder;

  always_ff @(posedge clk_i) begin
    s2_special       <= s1_special;
    s2_special_value <= s1_special_value;
    s2_exp           <= 8'((unbiased >>> 1) + ExpW'(Bias));
    // The leading root bit is always one, so start from the radicand less one
    s2_remainder     <= RemW'({radicand - (ManW + 2)'(1 << (ManW - 1)), 1'b0});
  end

  // Restoring recurrence, one root bit a stage
  logic             step_special      [Steps+1];
  logic [     31:0] step_special_value[Steps+1];
  logic [      7:0] step_exp          [Steps+1];
  logic [ RemW-1:0] step_remainder    [Steps+1];
  logic [RootW-1:0] step_root         [Steps+1];

  assign step_special[0]       = s2_special;
  assign step_special_value[0] = s2_special_value;
  assign step_exp[0]           = s2_exp;
  assign step_remainder[0]     = s2_remainder;
  assign step_root[0]          = RootW'(1) << (RootW - 1);

  for (genvar j = 1; j <= Steps; j++) begin : g_step
    logic [TrialW-1:0] subtrahend;
    logic [TrialW-1:0] trial;
    logic              fits;

    assign subtrahend = TrialW'({step_root[j-1], 1'b0}) | (TrialW'(1) << (RootW - 1 - j));
    assign trial = {step_remainder[j-1], 1'b0} - subtrahend;
    assign fits = !trial[TrialW-1];

    always_ff @(posedge clk_i) begin
      step_special[j] <= step_special[j-1];
      step_special_value[j] <= step_special_value[j-1];
      step_exp[j] <= step_exp[j-1];
      step_remainder[j] <= fits ? trial[RemW-1:0] : {step_remainder[j-1][RemW-2:0], 1'b0};
      step_root[j] <= fits ? (step_root[j-1] | (RootW'(1) << (RootW - 1 - j))) : step_root[j-1];
    end
  end

  // Round to nearest even
  logic [RootW-2:0] root;
  logic             round_up;
  logic [     30:0] rounded;

  assign root     = step_root[Steps][RootW-2:0];
  assign round_up = root[0] && ((step_remainder[Steps] != '0) || root[1]);
  assign rounded  = {step_exp[Steps], root[RootW-2:1]} + 31'(round_up);

  always_ff @(posedge clk_i) begin
    y_o <= step_special[Steps] ? step_special_value[Steps] : {1'b0, rounded};
  end

  // Valid pipeline
  logic [SqrtLatency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SqrtLatency-2:0], in_valid_i};
    end
  end

  assign out_valid_o = valid_q[SqrtLatency-1];

`ifndef SYNTHESIS
  initial assert (SqrtLatency == Steps + 3);

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));
`endif

endmodule
