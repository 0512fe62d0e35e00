// FP32 multiply, round to nearest even, denormals flushed on input and output.
// One register stage inside after the mantissa product, normalize and round after it.
// A result below the normal range after rounding is flushed to signed zero.
module abt_fp32_mul
  import abt_pkg::*;
(
    input  logic              clk,
    input  logic              enable,
    input  logic [FP32_W-1:0] a,
    input  logic [FP32_W-1:0] b,
    output logic [FP32_W-1:0] product
);
  localparam int unsigned MANT_W = 24;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned EXP_BIAS = 127;
  localparam logic [EXP_W-1:0] EXP_MAX = 8'hFF;
  localparam logic [FP32_W-1:0] QNAN = 32'h7FC0_0000;

  // Unpack
  logic             sign;
  logic [EXP_W-1:0] exp_a;
  logic [EXP_W-1:0] exp_b;
  logic             zero_a;
  logic             zero_b;
  logic             nan_a;
  logic             nan_b;
  logic             inf_a;
  logic             inf_b;

  assign sign   = a[31] ^ b[31];
  assign exp_a  = a[30:23];
  assign exp_b  = b[30:23];
  assign zero_a = (exp_a == '0);
  assign zero_b = (exp_b == '0);
  assign nan_a  = (exp_a == EXP_MAX) && (a[22:0] != '0);
  assign nan_b  = (exp_b == EXP_MAX) && (b[22:0] != '0);
  assign inf_a  = (exp_a == EXP_MAX) && (a[22:0] == '0);
  assign inf_b  = (exp_b == EXP_MAX) && (b[22:0] == '0);

  // Special results
  logic              special;
  logic [FP32_W-1:0] special_value;

  always_comb begin
    special = 1'b1;
    special_value = '0;
    if (nan_a || nan_b || (inf_a && zero_b) || (zero_a && inf_b)) begin
      special_value = QNAN;
    end else if (inf_a || inf_b) begin
      special_value = {sign, EXP_MAX, 23'd0};
    end else if (zero_a || zero_b) begin
      special_value = {sign, 31'd0};
    end else begin
      special = 1'b0;
    end
  end

  // Stage 1: mantissa product and exponent sum
  logic                       s1_special;
  logic        [  FP32_W-1:0] s1_special_value;
  logic                       s1_sign;
  logic signed [   EXP_W+1:0] s1_exp;
  logic        [2*MANT_W-1:0] s1_mant;

  always_ff @(posedge clk) begin
    if (enable) begin
      s1_special <= special;
      s1_special_value <= special_value;
      s1_sign <= sign;
      s1_exp <= $signed({2'b00, exp_a}) + $signed({2'b00, exp_b}) - $signed(10'(EXP_BIAS));
      s1_mant <= {1'b1, a[22:0]} * {1'b1, b[22:0]};
    end
  end

  // Normalize: the product is in [1, 4)
  logic        [MANT_W-1:0] kept;
  logic                     guard;
  logic                     sticky;
  logic signed [ EXP_W+1:0] norm_exp;

  always_comb begin
    if (s1_mant[2*MANT_W-1]) begin
      kept = s1_mant[2*MANT_W-1:MANT_W];
      guard = s1_mant[MANT_W-1];
      sticky = (s1_mant[MANT_W-2:0] != '0);
      norm_exp = s1_exp + 10'sd1;
    end else begin
      kept = s1_mant[2*MANT_W-2:MANT_W-1];
      guard = s1_mant[MANT_W-2];
      sticky = (s1_mant[MANT_W-3:0] != '0);
      norm_exp = s1_exp;
    end
  end

  // Round to nearest even
  logic        [ MANT_W:0] rounded;
  logic signed [EXP_W+1:0] final_exp;

  assign rounded   = {1'b0, kept} + (MANT_W + 1)'(guard && (sticky || kept[0]));
  assign final_exp = rounded[MANT_W] ? (norm_exp + 10'sd1) : norm_exp;

  always_comb begin
    if (s1_special) begin
      product = s1_special_value;
    end else if (final_exp <= 10'sd0) begin
      product = {s1_sign, 31'd0};
    end else if (final_exp >= $signed(10'(EXP_MAX))) begin
      product = {s1_sign, EXP_MAX, 23'd0};
    end else if (rounded[MANT_W]) begin
      product = {s1_sign, final_exp[EXP_W-1:0], rounded[MANT_W-1:1]};
    end else begin
      product = {s1_sign, final_exp[EXP_W-1:0], rounded[MANT_W-2:0]};
    end
  end
endmodule
