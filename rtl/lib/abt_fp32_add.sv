// FP32 add or subtract, round to nearest even, denormals flushed on input and output.
// Two register stages inside (align, then add), normalize and round after the second.
// A NaN result is the canonical quiet NaN.
module abt_fp32_add
  import abt_pkg::*;
(
    input  logic              clk,
    input  logic              enable,
    input  logic              subtract,
    input  logic [FP32_W-1:0] a,
    input  logic [FP32_W-1:0] b,
    output logic [FP32_W-1:0] sum
);
  localparam int unsigned MANT_W = 24;
  localparam int unsigned EXT_W = MANT_W + 3;
  localparam int unsigned EXP_W = 8;
  localparam logic [EXP_W-1:0] EXP_MAX = 8'hFF;
  localparam logic [FP32_W-1:0] QNAN = 32'h7FC0_0000;

  function automatic logic [4:0] leading_zeros(input logic [EXT_W-1:0] value);
    leading_zeros = 5'(EXT_W);
    for (int bit_index = 0; bit_index < EXT_W; bit_index++) begin
      if (value[bit_index]) begin
        leading_zeros = 5'(EXT_W - 1 - bit_index);
      end
    end
  endfunction

  // Unpack
  logic             sign_a;
  logic             sign_b;
  logic [EXP_W-1:0] exp_a;
  logic [EXP_W-1:0] exp_b;
  logic             zero_a;
  logic             zero_b;
  logic             nan_a;
  logic             nan_b;
  logic             inf_a;
  logic             inf_b;

  assign sign_a = a[31];
  assign sign_b = b[31] ^ subtract;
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
    if (nan_a || nan_b || (inf_a && inf_b && (sign_a != sign_b))) begin
      special_value = QNAN;
    end else if (inf_a) begin
      special_value = {sign_a, EXP_MAX, 23'd0};
    end else if (inf_b) begin
      special_value = {sign_b, EXP_MAX, 23'd0};
    end else if (zero_a && zero_b) begin
      special_value = {sign_a && sign_b, 31'd0};
    end else if (zero_b) begin
      special_value = {sign_a, a[30:0]};
    end else if (zero_a) begin
      special_value = {sign_b, b[30:0]};
    end else begin
      special = 1'b0;
    end
  end

  // Order by magnitude and align the smaller operand
  logic              a_larger;
  logic              big_sign;
  logic [ EXP_W-1:0] big_exp;
  logic [MANT_W-1:0] big_mant;
  logic [MANT_W-1:0] small_mant;
  logic [ EXP_W-1:0] exp_diff;
  logic [ EXT_W-1:0] small_wide;
  logic [ EXT_W-1:0] small_shifted;
  logic              small_sticky;

  assign a_larger = (a[30:0] >= b[30:0]);
  assign big_sign = a_larger ? sign_a : sign_b;
  assign big_exp = a_larger ? exp_a : exp_b;
  assign big_mant = a_larger ? {1'b1, a[22:0]} : {1'b1, b[22:0]};
  assign small_mant = a_larger ? {1'b1, b[22:0]} : {1'b1, a[22:0]};
  assign exp_diff = a_larger ? (exp_a - exp_b) : (exp_b - exp_a);
  assign small_wide = {small_mant, 3'b000};

  always_comb begin
    if (exp_diff >= EXP_W'(EXT_W)) begin
      small_shifted = '0;
      small_sticky  = 1'b1;
    end else begin
      small_shifted = small_wide >> exp_diff;
      small_sticky  = ((small_shifted << exp_diff) != small_wide);
    end
  end

  // Stage 1
  logic              s1_special;
  logic [FP32_W-1:0] s1_special_value;
  logic              s1_sign;
  logic [ EXP_W-1:0] s1_exp;
  logic              s1_subtract;
  logic [ EXT_W-1:0] s1_big;
  logic [ EXT_W-1:0] s1_small;

  always_ff @(posedge clk) begin
    if (enable) begin
      s1_special <= special;
      s1_special_value <= special_value;
      s1_sign <= big_sign;
      s1_exp <= big_exp;
      s1_subtract <= (sign_a != sign_b);
      s1_big <= {big_mant, 3'b000};
      s1_small <= {small_shifted[EXT_W-1:1], small_shifted[0] | small_sticky};
    end
  end

  // Add and count leading zeros
  logic [EXT_W:0] raw_sum;
  logic [    4:0] raw_zeros;

  assign raw_sum = s1_subtract ? ({1'b0, s1_big} - {1'b0, s1_small}) : ({1'b0, s1_big} + {1'b0, s1_small});
  assign raw_zeros = leading_zeros(raw_sum[EXT_W-1:0]);

  // Stage 2
  logic              s2_special;
  logic [FP32_W-1:0] s2_special_value;
  logic              s2_sign;
  logic [ EXP_W-1:0] s2_exp;
  logic [   EXT_W:0] s2_sum;
  logic [       4:0] s2_zeros;

  always_ff @(posedge clk) begin
    if (enable) begin
      s2_special <= s1_special;
      s2_special_value <= s1_special_value;
      s2_sign <= s1_sign;
      s2_exp <= s1_exp;
      s2_sum <= raw_sum;
      s2_zeros <= raw_zeros;
    end
  end

  // Normalize
  logic [EXT_W-1:0] norm;
  logic signed [EXP_W+1:0] norm_exp;

  always_comb begin
    if (s2_sum[EXT_W]) begin
      norm = {s2_sum[EXT_W:2], s2_sum[1] | s2_sum[0]};
      norm_exp = $signed({2'b00, s2_exp}) + 10'sd1;
    end else begin
      norm = s2_sum[EXT_W-1:0] << s2_zeros;
      norm_exp = $signed({2'b00, s2_exp}) - $signed({5'd0, s2_zeros});
    end
  end

  // Round to nearest even
  logic                    guard;
  logic                    round_up;
  logic        [ MANT_W:0] rounded;
  logic signed [EXP_W+1:0] final_exp;

  assign guard = norm[2];
  assign round_up = guard && (norm[1] || norm[0] || norm[3]);
  assign rounded = {1'b0, norm[EXT_W-1:3]} + (MANT_W + 1)'(round_up);
  assign final_exp = rounded[MANT_W] ? (norm_exp + 10'sd1) : norm_exp;

  always_comb begin
    if (s2_special) begin
      sum = s2_special_value;
    end else if (s2_sum == '0) begin
      sum = '0;
    end else if (final_exp <= 10'sd0) begin
      sum = {s2_sign, 31'd0};
    end else if (final_exp >= 10'sd255) begin
      sum = {s2_sign, EXP_MAX, 23'd0};
    end else if (rounded[MANT_W]) begin
      sum = {s2_sign, final_exp[EXP_W-1:0], rounded[MANT_W-1:1]};
    end else begin
      sum = {s2_sign, final_exp[EXP_W-1:0], rounded[MANT_W-2:0]};
    end
  end
endmodule
