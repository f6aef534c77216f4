// Float32 reference arithmetic for the testbenches

package tb_fp_model_pkg;

  localparam logic [31:0] CanonNaN = 32'h7FC0_0000;

  function automatic bit is_nan(logic [31:0] x);
    return (x[30:23] == 8'hFF) && (x[22:0] != '0);
  endfunction

  function automatic logic [31:0] canon(logic [31:0] x);
    return is_nan(x) ? CanonNaN : x;
  endfunction

  // Widen a float32 to a real exactly, through the binary64 encoding
  function automatic real single_to_real(logic [31:0] x);
    logic [63:0] bits;
    logic [22:0] fraction;
    int lead;
    if (x[30:23] == 8'hFF) begin
      bits = {x[31], 11'h7FF, x[22:0], 29'd0};
    end else if (x[30:23] == 8'h00) begin
      if (x[22:0] == '0) begin
        bits = {x[31], 63'd0};
      end else begin
        lead = 0;
        for (int i = 0; i < 23; i++) if (x[i]) lead = i;
        fraction = x[22:0] << (23 - lead);
        bits = {x[31], 11'(lead - 149 + 1023), fraction, 29'd0};
      end
    end else begin
      bits = {x[31], 11'(x[30:23]) + 11'd896, x[22:0], 29'd0};
    end
    return $bitstoreal(bits);
  endfunction

  // Round a real to float32, nearest even. Sums and products of two float32 values are exact
  // or correctly rounded in binary64, so rounding them once more gives the float32 result.
  function automatic logic [31:0] real_to_single(real value);
    logic [63:0] bits;
    logic [52:0] significand;
    logic [52:0] kept;
    int exponent;
    int shift;
    int field;
    bit guard;
    bit sticky;
    bits = $realtobits(value);
    if (bits[62:52] == 11'h7FF) return (bits[51:0] != '0) ? CanonNaN : {bits[63], 8'hFF, 23'd0};
    if (bits[62:52] == 11'h000) return {bits[63], 31'd0};
    exponent = int'(bits[62:52]) - 1023;
    if (exponent > 127) return {bits[63], 8'hFF, 23'd0};
    significand = {1'b1, bits[51:0]};
    if (exponent >= -126) begin
      shift = 29;
      field = exponent + 127;
    end else begin
      shift = 29 + (-126 - exponent);
      field = 0;
    end
    if (shift > 53) return {bits[63], 31'd0};
    kept   = significand >> shift;
    guard  = significand[shift-1];
    sticky = (significand & ((53'd1 << (shift - 1)) - 1)) != '0;
    if (guard && (sticky || kept[0])) kept = kept + 1;
    if (field == 0) return {bits[63], 31'(kept)};
    if (kept[24]) begin
      kept  = kept >> 1;
      field = field + 1;
    end
    if (field >= 255) return {bits[63], 8'hFF, 23'd0};
    return {bits[63], 8'(field), kept[22:0]};
  endfunction

  function automatic logic [31:0] model_add(logic [31:0] a, logic [31:0] b);
    if (is_nan(a) || is_nan(b)) return CanonNaN;
    // Exact zero sums are +0 except -0 + -0
    if (a[30:0] == '0 && b[30:0] == '0) return {a[31] && b[31], 31'd0};
    return canon(real_to_single(single_to_real(a) + single_to_real(b)));
  endfunction

  function automatic logic [31:0] model_mul(logic [31:0] a, logic [31:0] b);
    if (is_nan(a) || is_nan(b)) return CanonNaN;
    return canon(real_to_single(single_to_real(a) * single_to_real(b)));
  endfunction

  function automatic logic [31:0] model_max(logic [31:0] a, logic [31:0] b);
    if (is_nan(a) || is_nan(b)) return CanonNaN;
    if (a[30:0] == '0 && b[30:0] == '0) return (a[31] && b[31]) ? a : 32'h0;
    return (single_to_real(b) > single_to_real(a)) ? b : a;
  endfunction

  function automatic real power_of_two(int exponent);
    return $bitstoreal({1'b0, 11'(exponent + 1023), 52'd0});
  endfunction

  function automatic logic [31:0] half_to_single(logic [15:0] half);
    real magnitude;
    if (half[14:10] == 5'h1F) return (half[9:0] == '0) ? {half[15], 8'hFF, 23'd0} : CanonNaN;
    if (half[14:10] == '0) magnitude = real'(half[9:0]) * power_of_two(-24);
    else magnitude = real'(1024 + half[9:0]) * power_of_two(int'(half[14:10]) - 25);
    return {half[15], 31'(real_to_single(magnitude))};
  endfunction

endpackage
