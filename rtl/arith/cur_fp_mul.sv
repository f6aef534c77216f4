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
  localparam int unsigned LzW = $clog2(ProdW + 1);
  // Exponent arithmetic is signed and wide enough for both extremes
  localparam int unsigned ExpW = 11;
  localparam int unsigned Bias = 127;
  localparam logic signed [ExpW-1:0] FlushExp = -ExpW'(ManW + 1);
  localparam logic [31:0] CanonNaN = 32'h7FC0_0000;

  // Classify and form four half-width partial products
  logic                   a_nan;
  logic                   b_nan;
  logic                   a_inf;
  logic                   b_inf;
  logic                   a_zero;
  logic                   b_zero;
  logic        [ManW-1:0] a_man;
  logic        [ManW-1:0] b_man;
  logic signed [ExpW-1:0] exp_sum;

  assign a_nan = (a_i[30:23] == '1) && (a_i[22:0] != '0);
  assign b_nan = (b_i[30:23] == '1) && (b_i[22:0] != '0);
  assign a_inf = (a_i[30:23] == '1) && (a_i[22:0] == '0);
  assign b_inf = (b_i[30:23] == '1) && (b_i[22:0] == '0);
  assign a_zero = a_i[30:0] == '0;
  assign b_zero = b_i[30:0] == '0;
  assign a_man = {a_i[30:23] != '0, a_i[22:0]};
  assign b_man = {b_i[30:23] != '0, b_i[22:0]};

  // Subnormals take the minimum exponent with no hidden bit
  assign exp_sum = ExpW'((a_i[30:23] == '0) ? 1 : a_i[30:23]) +
      ExpW'((b_i[30:23] == '0) ? 1 : b_i[30:23]) - ExpW'(Bias - 1);

  logic                      s1_special;
  logic        [       31:0] s1_special_value;
  logic                      s1_sign;
  logic signed [   ExpW-1:0] s1_exp;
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
      s1_exp <= exp_sum;
      s1_low_low <= a_man[HalfW-1:0] * b_man[HalfW-1:0];
      s1_low_high <= a_man[HalfW-1:0] * b_man[ManW-1:HalfW];
      s1_high_low <= a_man[ManW-1:HalfW] * b_man[HalfW-1:0];
      s1_high_high <= a_man[ManW-1:HalfW] * b_man[ManW-1:HalfW];
    end
  end

  // Sum the partial products and count leading zeros
  logic [ProdW-1:0] product;
  logic [  LzW-1:0] leading;

  assign product = {s1_high_high, s1_low_low} + (ProdW'(s1_low_high) << HalfW) +
      (ProdW'(s1_high_low) << HalfW);

  always_comb begin
    leading = LzW'(ProdW);
    for (int i = 0; i < ProdW; i++) begin
      if (product[i]) leading = LzW'(ProdW - 1 - i);
    end
  end

  logic                    s2_special;
  logic        [     31:0] s2_special_value;
  logic                    s2_sign;
  logic signed [ ExpW-1:0] s2_exp;
  logic        [ProdW-1:0] s2_product;
  logic        [  LzW-1:0] s2_leading;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s2_special       <= s1_special;
      s2_special_value <= s1_special_value;
      s2_sign          <= s1_sign;
      s2_exp           <= s1_exp;
      s2_product       <= product;
      s2_leading       <= leading;
    end
  end

  // Normalize and round to nearest even
  logic signed [    ExpW-1:0] exp_norm;
  logic signed [    ExpW-1:0] exp_out;
  logic        [ProdW+ManW:0] wide;
  logic        [   ProdW-1:0] normalized;
  logic                       sticky;
  logic        [        30:0] packed_mag;
  logic                       round_up;
  logic        [        30:0] rounded;
  logic        [         6:0] right_shift;
  logic        [        31:0] result;

  assign exp_norm = s2_exp - ExpW'(s2_leading);

  always_comb begin
    right_shift = '0;
    wide        = '0;
    if (exp_norm >= 1) begin
      normalized = s2_product << s2_leading;
      exp_out    = exp_norm;
      sticky     = normalized[ManW-2:0] != '0;
    end else begin
      // Denormalize results below the minimum exponent
      if (s2_exp >= 1) begin
        normalized = s2_product << (s2_exp - 1);
        sticky     = normalized[ManW-2:0] != '0;
      end else begin
        right_shift = (s2_exp < FlushExp) ? 7'(ManW + 2) : 7'(1 - s2_exp);
        wide        = {s2_product, {(ManW + 1) {1'b0}}} >> right_shift;
        normalized  = wide[ProdW+ManW:ManW+1];
        sticky      = wide[ManW:0] != '0 || normalized[ManW-2:0] != '0;
      end
      exp_out = ExpW'(1);
    end
  end

  assign packed_mag = {normalized[ProdW-1] ? exp_out[7:0] : 8'd0, normalized[ProdW-2:ManW]};
  assign round_up   = normalized[ManW-1] && (sticky || normalized[ManW]);
  assign rounded    = packed_mag + 31'(round_up);

  always_comb begin
    if (s2_special) begin
      result = s2_special_value;
    end else if (s2_product == '0) begin
      result = {s2_sign, 31'd0};
    end else if (exp_out >= 255) begin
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
