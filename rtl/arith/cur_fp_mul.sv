// FP32 multiplier

module cur_fp_mul (
    input  logic        clk_i,
    input  logic        en_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic [31:0] y_o
);

  localparam int unsigned ManW = 24;
  localparam int unsigned HalfW = ManW / 2;
  localparam int unsigned ProdW = 2 * ManW;
  localparam int unsigned LzW = $clog2(ManW + 1);
  // Exponent arithmetic is signed and wide enough for both extremes
  localparam int unsigned ExpW = 11;
  localparam int unsigned Bias = 127;
  localparam logic signed [ExpW-1:0] FlushExp = -ExpW'(ManW + 1);
  localparam logic [31:0] CanonNaN = 32'h7FC0_0000;

  // Classify
  logic                   a_nan;
  logic                   b_nan;
  logic                   a_inf;
  logic                   b_inf;
  logic                   a_zero;
  logic                   b_zero;
  logic        [ManW-1:0] a_man;
  logic        [ManW-1:0] b_man;
  logic signed [ExpW-1:0] exp_sum;

  assign a_nan  = (a_i[30:23] == '1) && (a_i[22:0] != '0);
  assign b_nan  = (b_i[30:23] == '1) && (b_i[22:0] != '0);
  assign a_inf  = (a_i[30:23] == '1) && (a_i[22:0] == '0);
  assign b_inf  = (b_i[30:23] == '1) && (b_i[22:0] == '0);
  assign a_zero = a_i[30:0] == '0;
  assign b_zero = b_i[30:0] == '0;
  assign a_man  = {a_i[30:23] != '0, a_i[22:0]};
  assign b_man  = {b_i[30:23] != '0, b_i[22:0]};

  // Count the leading zeros of subnormal mantissas beside the partial products. The product
  // then has its leading one at one of two known places, so no count follows its sum.
  logic [LzW-1:0] a_lead;
  logic [LzW-1:0] b_lead;

  always_comb begin
    a_lead = LzW'(ManW);
    b_lead = LzW'(ManW);
    for (int i = 0; i < ManW; i++) begin
      if (a_man[i]) a_lead = LzW'(ManW - 1 - i);
      if (b_man[i]) b_lead = LzW'(ManW - 1 - i);
    end
  end

  // Subnormals take the minimum exponent, less their leading zeros
  assign exp_sum = ExpW'((a_i[30:23] == '0) ? 1 : a_i[30:23]) +
      ExpW'((b_i[30:23] == '0) ? 1 : b_i[30:23]) - ExpW'(Bias - 1) -
      ExpW'(a_lead) - ExpW'(b_lead);

  // Form four half-width partial products
  logic                      s1_special;
  logic        [       31:0] s1_special_value;
  logic                      s1_sign;
  logic                      s1_zero;
  logic signed [   ExpW-1:0] s1_exp;
  logic        [      LzW:0] s1_lead;
  logic        [2*HalfW-1:0] s1_low_low;
  logic        [2*HalfW-1:0] s1_low_high;
  logic        [2*HalfW-1:0] s1_high_low;
  logic        [2*HalfW-1:0] s1_high_high;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_special <= a_nan || b_nan || a_inf || b_inf;
      s1_special_value <= (a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero)) ? CanonNaN :
          {a_i[31] ^ b_i[31], 8'hFF, 23'd0};
      s1_sign <= a_i[31] ^ b_i[31];
      s1_zero <= a_zero || b_zero;
      s1_exp <= exp_sum;
      s1_lead <= (LzW + 1)'(a_lead) + (LzW + 1)'(b_lead);
      s1_low_low <= a_man[HalfW-1:0] * b_man[HalfW-1:0];
      s1_low_high <= a_man[HalfW-1:0] * b_man[ManW-1:HalfW];
      s1_high_low <= a_man[ManW-1:HalfW] * b_man[HalfW-1:0];
      s1_high_high <= a_man[ManW-1:HalfW] * b_man[ManW-1:HalfW];
    end
  end

  // Sum the partial products, and prepare the exponent cases of both product ranges
  logic        [ProdW-1:0] product;
  logic signed [ ExpW-1:0] tiny_shift;

  assign product = {s1_high_high, s1_low_low} + (ProdW'(s1_low_high) << HalfW) +
      (ProdW'(s1_high_low) << HalfW);

  // A result below the minimum exponent moves by the leading zeros less the exponent deficit
  assign tiny_shift = ExpW'(s1_lead) + s1_exp - 1'b1;

  logic             s2_special;
  logic [     31:0] s2_special_value;
  logic             s2_sign;
  logic             s2_zero;
  logic [      7:0] s2_exp;
  logic [      7:0] s2_exp_less;
  logic             s2_normal_top;
  logic             s2_normal_next;
  logic             s2_overflow_top;
  logic             s2_overflow_next;
  logic [    LzW:0] s2_lead;
  logic             s2_tiny_left;
  logic [    LzW:0] s2_tiny_shift;
  logic [ProdW-1:0] s2_product;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s2_special       <= s1_special;
      s2_special_value <= s1_special_value;
      s2_sign          <= s1_sign;
      s2_zero          <= s1_zero;
      s2_exp           <= s1_exp[7:0];
      s2_exp_less      <= 8'(s1_exp - 1'b1);
      s2_normal_top    <= s1_exp >= 1;
      s2_normal_next   <= s1_exp >= 2;
      s2_overflow_top  <= s1_exp >= 255;
      s2_overflow_next <= s1_exp >= 256;
      s2_lead          <= s1_lead;
      s2_tiny_left     <= tiny_shift >= 0;
      if (tiny_shift >= 0) begin
        s2_tiny_shift <= (LzW + 1)'(tiny_shift);
      end else if (tiny_shift < FlushExp) begin
        s2_tiny_shift <= (LzW + 1)'(ManW + 2);
      end else begin
        s2_tiny_shift <= (LzW + 1)'(-tiny_shift);
      end
      s2_product <= product;
    end
  end

  // Normalize and round to nearest even
  logic [   ProdW-1:0] lead_shifted;
  logic                top;
  logic                normal;
  logic [ProdW+ManW:0] wide;
  logic [   ProdW-1:0] normalized;
  logic                sticky;
  logic [         7:0] exp_out;
  logic [        30:0] packed_mag;
  logic                round_up;
  logic [        30:0] rounded;
  logic                overflow;
  logic [        31:0] result;

  assign lead_shifted = s2_product << s2_lead;
  assign top = lead_shifted[ProdW-1];
  assign normal = top ? s2_normal_top : s2_normal_next;

  always_comb begin
    wide = '0;
    if (normal) begin
      normalized = top ? lead_shifted : lead_shifted << 1;
      exp_out    = top ? s2_exp : s2_exp_less;
      sticky     = normalized[ManW-2:0] != '0;
    end else if (s2_tiny_left) begin
      // Denormalize results below the minimum exponent, by a left or a right shift
      normalized = s2_product << s2_tiny_shift;
      exp_out    = 8'd1;
      sticky     = normalized[ManW-2:0] != '0;
    end else begin
      wide       = {s2_product, {(ManW + 1) {1'b0}}} >> s2_tiny_shift;
      normalized = wide[ProdW+ManW:ManW+1];
      exp_out    = 8'd1;
      sticky     = wide[ManW:0] != '0 || normalized[ManW-2:0] != '0;
    end
  end

  assign overflow   = normal && (top ? s2_overflow_top : s2_overflow_next);
  assign packed_mag = {normalized[ProdW-1] ? exp_out : 8'd0, normalized[ProdW-2:ManW]};
  assign round_up   = normalized[ManW-1] && (sticky || normalized[ManW]);
  assign rounded    = packed_mag + 31'(round_up);

  always_comb begin
    if (s2_special) begin
      result = s2_special_value;
    end else if (s2_zero) begin
      result = {s2_sign, 31'd0};
    end else if (overflow) begin
      result = {s2_sign, 8'hFF, 23'd0};
    end else begin
      result = {s2_sign, rounded};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      y_o <= result;
    end
  end

endmodule
