// FP32 maximum

module cur_fp_max (
    input  logic        clk_i,
    input  logic        en_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic [31:0] y_o
);

  localparam int unsigned Stages = 4;
  localparam logic [31:0] CanonNaN = 32'h7FC0_0000;

  logic        a_nan;
  logic        b_nan;
  logic [31:0] a_key;
  logic [31:0] b_key;
  logic [31:0] result;

  // Map to unsigned keys so that -0 sorts below +0
  assign a_nan = (a_i[30:23] == '1) && (a_i[22:0] != '0);
  assign b_nan = (b_i[30:23] == '1) && (b_i[22:0] != '0);
  assign a_key = a_i[31] ? ~a_i : {1'b1, a_i[30:0]};
  assign b_key = b_i[31] ? ~b_i : {1'b1, b_i[30:0]};

  always_comb begin
    if (a_nan || b_nan) begin
      result = CanonNaN;
    end else if (b_key > a_key) begin
      result = b_i;
    end else begin
      result = a_i;
    end
  end

  // Delay to the adder latency
  logic [Stages-1:0][31:0] stage_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      stage_q <= {stage_q[Stages-2:0], result};
    end
  end

  assign y_o = stage_q[Stages-1];

endmodule
