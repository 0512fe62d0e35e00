// End of one lane and channel: the exact sum is divided by 3 N D with one
// multiply and rounded once to FP16. The sum is cut to its top 16 bits, which
// are multiplied by a 16-bit table constant for 1 / (3 N D), and the 32-bit
// product is rounded to nearest even with FP16 denormals and overflow to
// infinity. Infinity and NaN flags replace the value.
module abt_filter_round
  import abt_pkg::*;
  import abt_filter_pkg::*;
(
    input  logic                            clk,
    input  logic        [ROUND_ENABLES-1:0] enable,
    input  logic signed [        ACC_W-1:0] total,
    input  special_t                        special,
    input  logic        [      PROBE_W-1:0] probes,
    input  logic        [  DENOM_SEL_W-1:0] denom,
    output logic        [       FP16_W-1:0] half
);

  localparam int unsigned QUOTIENT_W = NORM_W + CONST_W;
  localparam int unsigned ROUND_SHIFT_W = 6;
  localparam int unsigned LEAD_W = 5;
  localparam int unsigned HALF_EXP_W = 5;
  localparam int unsigned HALF_MANT_W = 10;
  localparam int unsigned CALC_W = END_EXP_W + 1;
  localparam logic signed [CALC_W-1:0] HALF_BIAS = 15;
  localparam logic signed [CALC_W-1:0] HALF_MIN_EXP = -14;
  localparam logic signed [CALC_W-1:0] HALF_MAX_EXP = 15;
  localparam logic signed [CALC_W-1:0] MANT_SHIFT = CALC_W'(HALF_MANT_W);
  localparam logic signed [CALC_W-1:0] SHIFT_MAX = 63;
  localparam int unsigned EXP_OFFSET = 2 * (NORM_W - 1) + 2 * ACC_LSB_EXP;
  localparam logic [FP16_W-1:0] HALF_NAN = 16'h7E00;
  localparam logic [FP16_W-1:0] HALF_INF = 16'h7C00;

  // End constants by probe count and denominator
  logic [MAX_ANISO-1:0][DENOMS-1:0][  CONST_W-1:0] const_table;
  logic [MAX_ANISO-1:0][DENOMS-1:0][END_EXP_W-1:0] exp_table;

  for (genvar n = 0; n < MAX_ANISO; n++) begin : g_probes
    for (genvar d = 0; d < DENOMS; d++) begin : g_denom
      assign const_table[n][d] = end_constant(n + 1, DENOM_VALUE[d]);
      assign exp_table[n][d]   = END_EXP_W'(end_exponent(n + 1, DENOM_VALUE[d]));
    end
  end

  // Magnitude and constant
  logic [ACC_W-2:0] magnitude;
  logic sign;
  logic zero;
  special_t abs_special;
  logic [CONST_W-1:0] constant;
  logic signed [END_EXP_W-1:0] const_exp;

  always_ff @(posedge clk) begin
    if (enable[0]) begin
      logic [PROBE_W-2:0] index;
      index = (probes == '0 || probes > PROBE_W'(MAX_ANISO)) ? '0 : (PROBE_W - 1)'(probes - 1'b1);
      magnitude <= (ACC_W - 1)'(total < 0 ? -total : total);
      sign <= total < 0;
      zero <= total == '0;
      abs_special <= special;
      constant <= const_table[index][denom];
      const_exp <= exp_table[index][denom];
    end
  end

  // Leading one and top 16 bits
  logic [NORM_W-1:0] top_bits;
  logic signed [END_EXP_W-1:0] top_exp;
  logic norm_sign;
  logic norm_zero;
  special_t norm_special;
  logic [CONST_W-1:0] norm_constant;

  always_ff @(posedge clk) begin
    if (enable[1]) begin
      logic [ACC_POS_W-1:0] position;
      position = '0;
      for (int bit_index = 0; bit_index < ACC_W - 1; bit_index++) begin
        if (magnitude[bit_index]) begin
          position = ACC_POS_W'(bit_index);
        end
      end
      if (int'(position) >= NORM_W - 1) begin
        top_bits <= NORM_W'(magnitude >> (int'(position) - (NORM_W - 1)));
      end else begin
        top_bits <= NORM_W'(magnitude << ((NORM_W - 1) - int'(position)));
      end
      top_exp <= END_EXP_W'(position) + const_exp - END_EXP_W'(EXP_OFFSET);
      norm_sign <= sign;
      norm_zero <= zero;
      norm_special <= abs_special;
      norm_constant <= constant;
    end
  end

  // Constant multiply; the value is quotient * 2^quotient_exp
  logic [QUOTIENT_W-1:0] quotient;
  logic signed [END_EXP_W-1:0] quotient_exp;
  logic quotient_sign;
  logic quotient_zero;
  special_t quotient_special;

  always_ff @(posedge clk) begin
    if (enable[2]) begin
      quotient <= top_bits * norm_constant;
      quotient_exp <= top_exp;
      quotient_sign <= norm_sign;
      quotient_zero <= norm_zero;
      quotient_special <= norm_special;
    end
  end

  // FP16 rounding; the packed exponent and mantissa take the carry of the round up
  always_comb begin
    logic [LEAD_W-1:0] lead;
    logic signed [CALC_W-1:0] exponent;
    logic signed [CALC_W-1:0] shift;
    logic [2*QUOTIENT_W-1:0] wide;
    logic [HALF_MANT_W-1:0] kept;
    logic round_bit;
    logic sticky;
    logic [FP16_W-2:0] packed_value;
    lead = quotient[QUOTIENT_W-1] ? LEAD_W'(QUOTIENT_W - 1) : LEAD_W'(QUOTIENT_W - 2);
    exponent = CALC_W'(quotient_exp) + $signed(CALC_W'(lead));
    if (exponent >= HALF_MIN_EXP) begin
      shift = $signed(CALC_W'(lead)) - MANT_SHIFT;
    end else begin
      shift = -CALC_W'(quotient_exp) + HALF_MIN_EXP - MANT_SHIFT;
    end
    if (shift > SHIFT_MAX) begin
      shift = SHIFT_MAX;
    end
    wide = {quotient, QUOTIENT_W'(0)} >> ROUND_SHIFT_W'(shift);
    kept = wide[QUOTIENT_W+:HALF_MANT_W];
    round_bit = wide[QUOTIENT_W-1];
    sticky = wide[QUOTIENT_W-2:0] != '0;
    packed_value = {HALF_EXP_W'(0), kept};
    if (exponent >= HALF_MIN_EXP) begin
      packed_value[FP16_W-2:HALF_MANT_W] = HALF_EXP_W'(exponent + HALF_BIAS);
    end
    packed_value = packed_value + (FP16_W - 1)'(round_bit && (sticky || kept[0]));
    half = {quotient_sign, packed_value};
    if (exponent > HALF_MAX_EXP) begin
      half = {quotient_sign, HALF_INF[FP16_W-2:0]};
    end
    if (quotient_zero) begin
      half = '0;
    end
    if (quotient_special.nan || (quotient_special.pos_inf && quotient_special.neg_inf)) begin
      half = HALF_NAN;
    end else if (quotient_special.pos_inf) begin
      half = HALF_INF;
    end else if (quotient_special.neg_inf) begin
      half = {1'b1, HALF_INF[FP16_W-2:0]};
    end
  end

endmodule
