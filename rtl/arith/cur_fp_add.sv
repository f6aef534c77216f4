// FP32 adder

module cur_fp_add (
    input  logic        clk_i,
    input  logic        en_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic [31:0] y_o
);

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned ManW = FracW + 1;
  // Mantissa with guard, round and sticky bits
  localparam int unsigned ExtW = ManW + 3;
  localparam int unsigned SumW = ExtW + 1;
  localparam int unsigned LzW = $clog2(SumW);
  localparam logic [31:0] CanonNaN = 32'h7FC0_0000;

  // Classify and order by magnitude
  logic            a_nan;
  logic            b_nan;
  logic            a_inf;
  logic            b_inf;
  logic            swap;
  logic [    31:0] greater;
  logic [    30:0] lesser;
  logic [ExpW-1:0] a_exp;
  logic [ExpW-1:0] b_exp;
  logic [  ExpW:0] a_minus_b;
  logic [ExpW-1:0] b_minus_a;
  logic [ExpW-1:0] greater_exp;
  logic [ExpW-1:0] exp_diff;
  logic            near;

  assign a_nan = (a_i[30:23] == '1) && (a_i[22:0] != '0);
  assign b_nan = (b_i[30:23] == '1) && (b_i[22:0] != '0);
  assign a_inf = (a_i[30:23] == '1) && (a_i[22:0] == '0);
  assign b_inf = (b_i[30:23] == '1) && (b_i[22:0] == '0);
  assign swap = b_i[30:0] > a_i[30:0];
  assign greater = swap ? b_i : a_i;
  assign lesser = swap ? a_i[30:0] : b_i[30:0];

  // Subnormals take the minimum exponent with no hidden bit
  assign a_exp = (a_i[30:23] == '0) ? ExpW'(1) : a_i[30:23];
  assign b_exp = (b_i[30:23] == '0) ? ExpW'(1) : b_i[30:23];

  // Take both exponent differences beside the magnitude compare, which then only selects
  assign a_minus_b = {1'b0, a_exp} - {1'b0, b_exp};
  assign b_minus_a = b_exp - a_exp;
  assign greater_exp = swap ? b_exp : a_exp;
  assign exp_diff = swap ? b_minus_a : a_minus_b[ExpW-1:0];
  assign near = (a_i[31] != b_i[31]) && ((a_minus_b[ExpW:1] == '0) || (a_minus_b == '1));

  logic            s1_special;
  logic [    31:0] s1_special_value;
  logic            s1_sign;
  logic            s1_subtract;
  logic            s1_both_negative;
  logic [ExpW-1:0] s1_exp;
  logic [ManW-1:0] s1_greater_man;
  logic [ManW-1:0] s1_lesser_man;
  logic [ExpW-1:0] s1_shift;
  logic            s1_near;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_special <= a_nan || b_nan || a_inf || b_inf;
      s1_special_value <= (a_nan || b_nan || (a_inf && b_inf && (a_i[31] != b_i[31]))) ?
          CanonNaN : (a_inf ? a_i : b_i);
      s1_sign <= greater[31];
      s1_subtract <= a_i[31] != b_i[31];
      s1_both_negative <= a_i[31] && b_i[31];
      s1_exp <= greater_exp;
      s1_greater_man <= {greater[30:23] != '0, greater[22:0]};
      s1_lesser_man <= {lesser[30:23] != '0, lesser[22:0]};
      s1_shift <= exp_diff;
      s1_near <= near;
    end
  end

  // Align the lesser operand
  logic [     ExtW-1:0] aligned;
  logic [ExtW+ManW-1:0] shifted;
  logic                 sticky;
  logic [          4:0] shift_amount;

  assign shift_amount = (s1_shift > ExpW'(ExtW)) ? 5'(ExtW) : s1_shift[4:0];
  assign shifted      = {s1_lesser_man, {ExtW{1'b0}}} >> shift_amount;
  assign sticky       = shifted[ManW-1:0] != '0;
  assign aligned      = {shifted[ExtW+ManW-1:ManW+1], shifted[ManW] | sticky};

  // Subtract early on the near path, where the exponents differ by at most one and
  // cancellation can be deep, so that its leading zeros are counted beside the far add.
  // Both alignments are subtracted, and the exponent difference only selects.
  logic [SumW-1:0] near_difference_even;
  logic [SumW-1:0] near_difference_odd;
  logic [SumW-1:0] near_difference;

  assign near_difference_even = {1'b0, s1_greater_man, 3'b000} - {1'b0, s1_lesser_man, 3'b000};
  assign near_difference_odd = {1'b0, s1_greater_man, 3'b000} - {2'b00, s1_lesser_man, 2'b00};
  assign near_difference = s1_shift[0] ? near_difference_odd : near_difference_even;

  logic            s2_special;
  logic [    31:0] s2_special_value;
  logic            s2_sign;
  logic            s2_subtract;
  logic            s2_both_negative;
  logic [ExpW-1:0] s2_exp;
  logic [ExtW-1:0] s2_greater;
  logic [ExtW-1:0] s2_lesser;
  logic            s2_near;
  logic [SumW-1:0] s2_near_difference;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s2_special         <= s1_special;
      s2_special_value   <= s1_special_value;
      s2_sign            <= s1_sign;
      s2_subtract        <= s1_subtract;
      s2_both_negative   <= s1_both_negative;
      s2_exp             <= s1_exp;
      s2_greater         <= {s1_greater_man, 3'b000};
      s2_lesser          <= aligned;
      s2_near            <= s1_near;
      s2_near_difference <= near_difference;
    end
  end

  // Add, and pick the normalizing shift of either path
  logic [SumW-1:0] total;
  logic [SumW-1:0] difference;
  logic [SumW-1:0] sum;
  logic [ LzW-1:0] near_leading;
  logic [ LzW-1:0] near_shift;
  logic            far_shift;
  logic [ LzW-1:0] left_shift;

  // Add and subtract side by side, so that the operation only selects the result
  assign total = {1'b0, s2_greater} + {1'b0, s2_lesser};
  assign difference = {1'b0, s2_greater} - {1'b0, s2_lesser};
  assign sum = s2_subtract ? difference : total;

  always_comb begin
    near_leading = LzW'(SumW);
    for (int i = 0; i < SumW; i++) begin
      if (s2_near_difference[i]) near_leading = LzW'(SumW - 1 - i);
    end
  end

  // Stop at the minimum exponent so that subnormal results stay exact. The exponent after a
  // full shift (exp + 1 - leading zeros) is taken straight from the count, and its sign picks
  // the stop, so that the count feeds one subtraction on its way to the exponent register.
  logic [ExpW+1:0] near_exp;
  logic            near_stop;
  logic [ExpW+1:0] stop_exp;

  assign near_exp   = {2'b00, s2_exp} + 1'b1 - (ExpW + 2)'(near_leading);
  assign near_stop  = near_exp[ExpW+1] || (near_exp == '0) || (near_leading == '0);
  assign near_shift = near_stop ? LzW'(s2_exp - 1'b1) : LzW'(near_leading - 1'b1);
  assign stop_exp   = {2'b00, s2_exp} - (ExpW + 2)'(LzW'(s2_exp - 1'b1));

  // A far sum keeps its leading one in the top two places, and only a far difference can drop
  // it by one place. That difference has exponents at least two apart, so the greater operand
  // is normal and the lesser is below half of it, and the place is lost exactly when the lesser
  // exceeds the greater below its leading one. The compare stands in for the sum's top bit,
  // which would wait for the whole carry chain. After a carry out the shift is not used.
  assign far_shift  = s2_subtract && ({1'b0, s2_greater[ExtW-2:0]} < s2_lesser);
  assign left_shift = s2_near ? near_shift : LzW'(far_shift);

  // Prepare the exponent of each normalization, so that the last stage only selects
  logic [ExpW+1:0] exp_up;
  logic [ExpW+1:0] exp_less;
  logic [ExpW+1:0] exp_kept;
  logic [ExpW+1:0] exp_down;

  assign exp_up   = {2'b00, s2_exp} + 1'b1;
  assign exp_less = {2'b00, s2_exp} - 1'b1;
  assign exp_kept = !s2_near ? {2'b00, s2_exp} : (near_stop ? stop_exp : near_exp);
  assign exp_down = (far_shift && !s2_near) ? exp_less : exp_kept;

  logic            s3_special;
  logic [    31:0] s3_special_value;
  logic            s3_sign;
  logic            s3_zero_sign;
  logic [ExpW+1:0] s3_exp_up;
  logic [ExpW+1:0] s3_exp_down;
  logic [SumW-1:0] s3_sum;
  logic [ LzW-1:0] s3_left_shift;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s3_special       <= s2_special;
      s3_special_value <= s2_special_value;
      s3_sign          <= s2_sign;
      s3_zero_sign     <= s2_both_negative;
      s3_exp_up        <= exp_up;
      s3_exp_down      <= exp_down;
      s3_sum           <= sum;
      s3_left_shift    <= left_shift;
    end
  end

  // Normalize and round to nearest even
  logic [SumW-1:0] normalized;
  logic [ExpW+1:0] exp_norm;
  logic            sticky_out;
  logic [    30:0] packed_mag;
  logic            round_up;
  logic [    30:0] rounded;
  logic            overflow;
  logic [    31:0] result;

  always_comb begin
    if (s3_sum[SumW-1]) begin
      // Shift a carry out back down, folding the lost bit into sticky
      normalized = {1'b0, s3_sum[SumW-1:2], s3_sum[1] | s3_sum[0]};
      exp_norm   = s3_exp_up;
    end else begin
      normalized = s3_sum << s3_left_shift;
      exp_norm   = s3_exp_down;
    end
    sticky_out = normalized[1] | normalized[0];
  end

  assign overflow   = exp_norm >= (ExpW + 2)'(255);
  assign packed_mag = {normalized[ExtW-1] ? exp_norm[ExpW-1:0] : ExpW'(0), normalized[ExtW-2:3]};
  assign round_up   = normalized[2] && (sticky_out || normalized[3]);
  assign rounded    = packed_mag + 31'(round_up);

  always_comb begin
    if (s3_special) begin
      result = s3_special_value;
    end else if (s3_sum == '0) begin
      result = {s3_zero_sign, 31'd0};
    end else if (overflow) begin
      result = {s3_sign, 8'hFF, 23'd0};
    end else begin
      result = {s3_sign, rounded};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      y_o <= result;
    end
  end

endmodule
