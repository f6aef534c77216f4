// FP32 divider

module cur_fp_div (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        out_valid_o,
    output logic [31:0] y_o
);

  import cur_update_pkg::DivLatency;

  localparam int unsigned ManW = 24;
  localparam int unsigned LzW = $clog2(ManW + 1);
  // Two quotient bits below the fraction for rounding
  localparam int unsigned QuoW = ManW + 2;
  localparam int unsigned RemW = ManW + 1;
  localparam int unsigned ExpW = 11;
  localparam int unsigned Bias = 127;
  localparam int unsigned ShiftW = $clog2(QuoW + 2);
  localparam logic [31:0] CanonNaN = 32'h7FC0_0000;

  // Classify
  logic            a_nan;
  logic            b_nan;
  logic            a_inf;
  logic            b_inf;
  logic            a_zero;
  logic            b_zero;
  logic [ManW-1:0] a_man;
  logic [ManW-1:0] b_man;
  logic [ LzW-1:0] a_lead;
  logic [ LzW-1:0] b_lead;

  assign a_nan  = (a_i[30:23] == '1) && (a_i[22:0] != '0);
  assign b_nan  = (b_i[30:23] == '1) && (b_i[22:0] != '0);
  assign a_inf  = (a_i[30:23] == '1) && (a_i[22:0] == '0);
  assign b_inf  = (b_i[30:23] == '1) && (b_i[22:0] == '0);
  assign a_zero = a_i[30:0] == '0;
  assign b_zero = b_i[30:0] == '0;
  assign a_man  = {a_i[30:23] != '0, a_i[22:0]};
  assign b_man  = {b_i[30:23] != '0, b_i[22:0]};

  // Count leading zeros of subnormal mantissas
  always_comb begin
    a_lead = LzW'(ManW);
    b_lead = LzW'(ManW);
    for (int i = 0; i < ManW; i++) begin
      if (a_man[i]) a_lead = LzW'(ManW - 1 - i);
      if (b_man[i]) b_lead = LzW'(ManW - 1 - i);
    end
  end

  logic                   s1_special;
  logic        [    31:0] s1_special_value;
  logic                   s1_sign;
  logic        [ManW-1:0] s1_a_man;
  logic        [ManW-1:0] s1_b_man;
  logic        [ LzW-1:0] s1_a_lead;
  logic        [ LzW-1:0] s1_b_lead;
  logic signed [ExpW-1:0] s1_exp;

  always_ff @(posedge clk_i) begin
    s1_special <= a_nan || b_nan || a_inf || b_inf || a_zero || b_zero;
    if (a_nan || b_nan || (a_inf && b_inf) || (a_zero && b_zero)) begin
      s1_special_value <= CanonNaN;
    end else if (a_inf || b_zero) begin
      s1_special_value <= {a_i[31] ^ b_i[31], 8'hFF, 23'd0};
    end else begin
      s1_special_value <= {a_i[31] ^ b_i[31], 31'd0};
    end
    s1_sign <= a_i[31] ^ b_i[31];
    s1_a_man <= a_man;
    s1_b_man <= b_man;
    s1_a_lead <= a_lead;
    s1_b_lead <= b_lead;
    // Subnormals take the minimum exponent
    s1_exp <= ExpW'((a_i[30:23] == '0) ? 1 : a_i[30:23]) -
        ExpW'((b_i[30:23] == '0) ? 1 : b_i[30:23]) + ExpW'(Bias);
  end

  // Normalize both mantissas and take the quotient exponent
  logic                   s2_special;
  logic        [    31:0] s2_special_value;
  logic                   s2_sign;
  logic        [ManW-1:0] s2_divisor;
  logic        [RemW-1:0] s2_remainder;
  logic signed [ExpW-1:0] s2_exp;

  always_ff @(posedge clk_i) begin
    s2_special       <= s1_special;
    s2_special_value <= s1_special_value;
    s2_sign          <= s1_sign;
    s2_divisor       <= s1_b_man << s1_b_lead;
    s2_remainder     <= RemW'(s1_a_man << s1_a_lead);
    s2_exp           <= s1_exp - ExpW'(s1_a_lead) + ExpW'(s1_b_lead);
  end

  // Restoring recurrence, one quotient bit a stage
  logic                   step_special      [QuoW+1];
  logic        [    31:0] step_special_value[QuoW+1];
  logic                   step_sign         [QuoW+1];
  logic        [ManW-1:0] step_divisor      [QuoW+1];
  logic        [RemW-1:0] step_remainder    [QuoW+1];
  logic        [QuoW-1:0] step_quotient     [QuoW+1];
  logic signed [ExpW-1:0] step_exp          [QuoW+1];

  assign step_special[0]       = s2_special;
  assign step_special_value[0] = s2_special_value;
  assign step_sign[0]          = s2_sign;
  assign step_divisor[0]       = s2_divisor;
  assign step_remainder[0]     = s2_remainder;
  assign step_quotient[0]      = '0;
  assign step_exp[0]           = s2_exp;

  for (genvar k = 0; k < QuoW; k++) begin : g_step
    logic [RemW:0] trial;
    logic          fits;

    assign trial = {1'b0, step_remainder[k]} - {2'b00, step_divisor[k]};
    assign fits  = !trial[RemW];

    always_ff @(posedge clk_i) begin
      step_special[k+1] <= step_special[k];
      step_special_value[k+1] <= step_special_value[k];
      step_sign[k+1] <= step_sign[k];
      step_divisor[k+1] <= step_divisor[k];
      step_remainder[k+1] <= fits ? {trial[RemW-2:0], 1'b0} : {step_remainder[k][RemW-2:0], 1'b0};
      step_quotient[k+1] <= {step_quotient[k][QuoW-2:0], fits};
      step_exp[k+1] <= step_exp[k];
    end
  end

  // Normalize the quotient and find the subnormal shift
  logic        [QuoW-1:0] quotient;
  logic signed [ExpW-1:0] normal_exp;
  logic signed [ExpW-1:0] tiny_shift;

  assign quotient   = step_quotient[QuoW];
  assign normal_exp = quotient[QuoW-1] ? step_exp[QuoW] : step_exp[QuoW] - 1'b1;
  assign tiny_shift = ExpW'(1) - normal_exp;

  logic              s3_special;
  logic [      31:0] s3_special_value;
  logic              s3_sign;
  logic [  QuoW-1:0] s3_quotient;
  logic              s3_inexact;
  logic              s3_overflow;
  logic [       7:0] s3_exp;
  logic [ShiftW-1:0] s3_shift;

  always_ff @(posedge clk_i) begin
    s3_special       <= step_special[QuoW];
    s3_special_value <= step_special_value[QuoW];
    s3_sign          <= step_sign[QuoW];
    s3_quotient      <= quotient[QuoW-1] ? quotient : {quotient[QuoW-2:0], 1'b0};
    s3_inexact       <= step_remainder[QuoW] != '0;
    s3_overflow      <= normal_exp >= ExpW'(255);
    s3_exp           <= normal_exp[7:0];
    if (normal_exp >= ExpW'(1)) begin
      s3_shift <= '0;
    end else if (tiny_shift > ExpW'(QuoW + 1)) begin
      s3_shift <= ShiftW'(QuoW + 1);
    end else begin
      s3_shift <= ShiftW'(tiny_shift);
    end
  end

  // Denormalize and round to nearest even
  logic [2*QuoW:0] shifted;
  logic [QuoW-1:0] kept;
  logic            sticky;
  logic [    30:0] packed_mag;
  logic            round_up;
  logic [    30:0] rounded;
  logic [    31:0] result;

  assign shifted = {s3_quotient, (QuoW + 1)'(0)} >> s3_shift;
  assign kept = shifted[2*QuoW:QuoW+1];
  assign sticky = kept[0] || (shifted[QuoW:0] != '0) || s3_inexact;
  assign packed_mag = {kept[QuoW-1] ? s3_exp : 8'd0, kept[QuoW-2:2]};
  assign round_up = kept[1] && (sticky || kept[2]);
  assign rounded = packed_mag + 31'(round_up);

  always_comb begin
    if (s3_special) begin
      result = s3_special_value;
    end else if (s3_overflow) begin
      result = {s3_sign, 8'hFF, 23'd0};
    end else begin
      result = {s3_sign, rounded};
    end
  end

  always_ff @(posedge clk_i) begin
    y_o <= result;
  end

  // Valid pipeline
  logic [DivLatency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DivLatency-2:0], in_valid_i};
    end
  end

  assign out_valid_o = valid_q[DivLatency-1];

`ifndef SYNTHESIS
  initial assert (DivLatency == QuoW + 4);

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));
`endif

endmodule
