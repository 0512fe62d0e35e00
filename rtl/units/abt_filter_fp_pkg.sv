// FP32 and FP16 arithmetic of decode and filter: RNE, FP32 flush to zero
package abt_filter_fp_pkg;

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned MANT_W = FRAC_W + 1;
  localparam int unsigned EXP_BIAS = 127;

  // Exponent arithmetic runs signed and two bits wider than the field
  localparam int unsigned SEXP_W = EXP_W + 2;

  localparam logic [31:0] FP32_QNAN = 32'h7FC0_0000;
  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;
  localparam logic [31:0] FP32_INF = 32'h7F80_0000;
  localparam logic [15:0] FP16_QNAN = 16'h7E00;

  // Aligned sum with guard, round and sticky bits
  localparam int unsigned ADD_W = MANT_W + 4;

  // Multiplier operand b is split in two halves between the stages
  localparam int unsigned MUL_SPLIT = 12;

  typedef enum logic [1:0] {
    SPECIAL_NONE = 2'd0,
    SPECIAL_ZERO = 2'd1,
    SPECIAL_INF  = 2'd2,
    SPECIAL_NAN  = 2'd3
  } special_e;

  typedef struct packed {
    special_e                    special;
    logic                        sign;
    logic signed [SEXP_W-1:0]    exponent;
    logic [MANT_W+MUL_SPLIT-1:0] low;
    logic [MANT_W+MUL_SPLIT-1:0] high;
  } mul_part_t;

  typedef struct packed {
    special_e                 special;
    logic                     sign;
    logic signed [SEXP_W-1:0] exponent;
    logic [ADD_W-1:0]         total;
    logic [31:0]              passthrough;
  } add_part_t;

  // Classification ignores the sign
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_nan32(input logic [31:0] value);
    return (value[30:23] == 8'hFF) && (value[22:0] != '0);
  endfunction

  function automatic logic is_inf32(input logic [31:0] value);
    return (value[30:23] == 8'hFF) && (value[22:0] == '0);
  endfunction

  // Denormal inputs count as zero
  function automatic logic is_zero32(input logic [31:0] value);
    return value[30:23] == 8'h00;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Rounding and packing of a normalized significand
  function automatic logic [31:0] pack32(input logic sign, input logic signed [SEXP_W-1:0] exponent,
                                         input logic [MANT_W-1:0] mant, input logic guard,
                                         input logic sticky);
    logic [MANT_W:0] rounded;
    logic signed [SEXP_W-1:0] final_exp;
    logic increment;
    // Below the normal range IEEE rounds on the denormal grid before we flush, so
    // only an all-ones significand just under 2^-126 survives, as 2^-126
    if (exponent < SEXP_W'(0)) begin
      return {sign, 31'd0};
    end
    if (exponent == SEXP_W'(0)) begin
      return (mant == '1) ? {sign, 8'd1, 23'd0} : {sign, 31'd0};
    end
    increment = guard && (sticky || mant[0]);
    rounded   = {1'b0, mant} + {{MANT_W{1'b0}}, increment};
    final_exp = exponent;
    if (rounded[MANT_W]) begin
      final_exp = exponent + SEXP_W'(1);
    end
    if (final_exp >= SEXP_W'(255)) begin
      return {sign, FP32_INF[30:0]};
    end
    if (final_exp <= SEXP_W'(0)) begin
      return {sign, 31'd0};
    end
    if (rounded[MANT_W]) begin
      return {sign, final_exp[EXP_W-1:0], 23'd0};
    end
    return {sign, final_exp[EXP_W-1:0], rounded[FRAC_W-1:0]};
  endfunction

  // Multiply, first stage: specials, exponent and two partial products
  function automatic mul_part_t fmul_start(input logic [31:0] a, input logic [31:0] b);
    mul_part_t part;
    logic [MANT_W-1:0] mant_a;
    logic [MANT_W-1:0] mant_b;
    part.sign = a[31] ^ b[31];
    part.special = SPECIAL_NONE;
    if (is_nan32(a) || is_nan32(b)) begin
      part.special = SPECIAL_NAN;
    end else if (is_inf32(a) || is_inf32(b)) begin
      part.special = (is_zero32(a) || is_zero32(b)) ? SPECIAL_NAN : SPECIAL_INF;
    end else if (is_zero32(a) || is_zero32(b)) begin
      part.special = SPECIAL_ZERO;
    end
    mant_a = {1'b1, a[22:0]};
    mant_b = {1'b1, b[22:0]};
    part.exponent = $signed({2'b00, a[30:23]}) + $signed({2'b00, b[30:23]}) - SEXP_W'(EXP_BIAS);
    part.low = mant_a * mant_b[MUL_SPLIT-1:0];
    part.high = mant_a * mant_b[MANT_W-1:MUL_SPLIT];
    return part;
  endfunction

  // Multiply, second stage: sum, normalize, round
  function automatic logic [31:0] fmul_finish(input mul_part_t part);
    logic [2*MANT_W-1:0] product;
    logic [MANT_W-1:0] mant;
    logic guard;
    logic sticky;
    logic signed [SEXP_W-1:0] exponent;
    product = {{MANT_W - MUL_SPLIT{1'b0}}, part.low} + {part.high, {MUL_SPLIT{1'b0}}};
    case (part.special)
      SPECIAL_NAN: return FP32_QNAN;
      SPECIAL_INF: return {part.sign, FP32_INF[30:0]};
      SPECIAL_ZERO: return {part.sign, 31'd0};
      default: ;
    endcase
    if (product[2*MANT_W-1]) begin
      mant = product[2*MANT_W-1:MANT_W];
      guard = product[MANT_W-1];
      sticky = |product[MANT_W-2:0];
      exponent = part.exponent + SEXP_W'(1);
    end else begin
      mant = product[2*MANT_W-2:MANT_W-1];
      guard = product[MANT_W-2];
      sticky = |product[MANT_W-3:0];
      exponent = part.exponent;
    end
    return pack32(part.sign, exponent, mant, guard, sticky);
  endfunction

  function automatic logic [31:0] fmul(input logic [31:0] a, input logic [31:0] b);
    return fmul_finish(fmul_start(a, b));
  endfunction

  // Add, first stage: specials, swap, align and add with guard, round and sticky
  function automatic add_part_t fadd_start(input logic [31:0] a, input logic [31:0] b);
    add_part_t part;
    logic [31:0] major;
    logic [31:0] minor;
    logic [EXP_W-1:0] shift;
    logic [ADD_W-1:0] major_ext;
    logic [ADD_W-1:0] minor_ext;
    logic [ADD_W-1:0] minor_aligned;
    logic [ADD_W-1:0] lost_mask;
    logic lost;
    part.special = SPECIAL_NONE;
    part.passthrough = '0;
    if (is_nan32(a) || is_nan32(b) || (is_inf32(a) && is_inf32(b) && (a[31] != b[31]))) begin
      part.special = SPECIAL_NAN;
    end else if (is_inf32(a)) begin
      part.special = SPECIAL_INF;
      part.passthrough = a;
    end else if (is_inf32(b)) begin
      part.special = SPECIAL_INF;
      part.passthrough = b;
    end else if (is_zero32(a) && is_zero32(b)) begin
      part.special = SPECIAL_ZERO;
      part.passthrough = {a[31] && b[31], 31'd0};
    end else if (is_zero32(b)) begin
      part.special = SPECIAL_ZERO;
      part.passthrough = a;
    end else if (is_zero32(a)) begin
      part.special = SPECIAL_ZERO;
      part.passthrough = b;
    end

    if (a[30:0] >= b[30:0]) begin
      major = a;
      minor = b;
    end else begin
      major = b;
      minor = a;
    end
    shift = major[30:23] - minor[30:23];
    major_ext = {1'b0, 1'b1, major[22:0], 3'b000};
    minor_ext = {1'b0, 1'b1, minor[22:0], 3'b000};
    if (shift >= EXP_W'(ADD_W)) begin
      minor_aligned = '0;
      lost = 1'b1;
    end else begin
      minor_aligned = minor_ext >> shift;
      lost_mask = ~({ADD_W{1'b1}} << shift);
      lost = |(minor_ext & lost_mask);
    end
    minor_aligned[0] = minor_aligned[0] | lost;
    part.sign = major[31];
    part.exponent = $signed({2'b00, major[30:23]});
    if (major[31] == minor[31]) begin
      part.total = major_ext + minor_aligned;
    end else begin
      part.total = major_ext - minor_aligned;
    end
    return part;
  endfunction

  // Add, second stage: leading-zero count, normalize, round
  function automatic logic [31:0] fadd_finish(input add_part_t part);
    /* verilator lint_off UNUSEDSIGNAL */
    // The carry bit is always clear after normalizing
    logic [ADD_W-1:0] norm;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [4:0] zeros;
    logic signed [SEXP_W-1:0] exponent;
    logic found;
    case (part.special)
      SPECIAL_NAN: return FP32_QNAN;
      SPECIAL_INF, SPECIAL_ZERO: return part.passthrough;
      default: ;
    endcase
    if (part.total == '0) begin
      return 32'd0;
    end
    if (part.total[ADD_W-1]) begin
      norm = part.total >> 1;
      norm[0] = part.total[1] | part.total[0];
      exponent = part.exponent + SEXP_W'(1);
    end else begin
      zeros = '0;
      found = 1'b0;
      for (int bit_index = ADD_W - 2; bit_index >= 0; bit_index--) begin
        if (!found && part.total[bit_index]) begin
          found = 1'b1;
          zeros = 5'(ADD_W - 2 - bit_index);
        end
      end
      norm = part.total << zeros;
      exponent = part.exponent - SEXP_W'(zeros);
    end
    return pack32(part.sign, exponent, norm[ADD_W-2:3], norm[2], norm[1] | norm[0]);
  endfunction

  function automatic logic [31:0] fadd(input logic [31:0] a, input logic [31:0] b);
    return fadd_finish(fadd_start(a, b));
  endfunction

  // FP16 to FP32 is exact; FP16 denormals become FP32 normals
  function automatic logic [31:0] fp16_to_fp32(input logic [15:0] half);
    logic [9:0] frac;
    logic [4:0] zeros;
    logic found;
    logic [9:0] shifted;
    frac = half[9:0];
    if (half[14:10] == 5'h1F) begin
      return {half[15], 8'hFF, frac, 13'd0};
    end
    if (half[14:10] != 5'h00) begin
      return {half[15], 8'(half[14:10]) + 8'd112, frac, 13'd0};
    end
    if (frac == '0) begin
      return {half[15], 31'd0};
    end
    zeros = '0;
    found = 1'b0;
    for (int bit_index = 9; bit_index >= 0; bit_index--) begin
      if (!found && frac[bit_index]) begin
        found = 1'b1;
        zeros = 5'(9 - bit_index);
      end
    end
    shifted = frac << (zeros + 5'd1);
    return {half[15], 8'd113 - 8'(zeros) - 8'd1, shifted, 13'd0};
  endfunction

  // FP32 to FP16 with RNE, FP16 denormals kept, overflow to infinity
  function automatic logic [15:0] fp32_to_fp16(input logic [31:0] value);
    logic [7:0] exp32;
    logic [MANT_W-1:0] mant;
    logic [14:0] packed_value;
    logic [14:0] rounded;
    logic [3:0] shift;
    logic [MANT_W+10:0] wide;
    logic guard;
    logic sticky;
    exp32 = value[30:23];
    if (is_nan32(value)) begin
      return FP16_QNAN;
    end
    if (exp32 == 8'hFF) begin
      return {value[31], 15'h7C00};
    end
    if (exp32 == 8'h00) begin
      return {value[31], 15'd0};
    end
    if (exp32 >= 8'd143) begin
      return {value[31], 15'h7C00};
    end
    // Below 2^-25 everything rounds to zero
    if (exp32 < 8'd102) begin
      return {value[31], 15'd0};
    end
    mant = {1'b1, value[22:0]};
    if (exp32 >= 8'd113) begin
      packed_value = {5'(exp32 - 8'd112), mant[22:13]};
      guard = mant[12];
      sticky = |mant[11:0];
    end else begin
      shift = 4'(8'd112 - exp32);
      wide = {mant, 11'd0} >> shift;
      packed_value = {5'd0, wide[MANT_W+10:MANT_W+1]};
      guard = wide[MANT_W];
      sticky = |wide[MANT_W-1:0];
    end
    rounded = packed_value + 15'(guard && (sticky || packed_value[0]));
    return {value[31], rounded};
  endfunction

  // UNORM of n bits to FP32: the binary expansion of v / (2^n - 1) repeats v
  // forever, so the first 24 bits after the leading one round up exactly when
  // the next bit is set, and no tie can occur.
  function automatic logic [31:0] unorm8_to_fp32(input logic [7:0] code);
    logic [55:0] pattern;
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits below the rounding bit never matter, because the expansion never ends
    logic [55:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [2:0] zeros;
    logic found;
    logic [MANT_W:0] rounded;
    logic [7:0] exponent;
    if (code == '0) begin
      return 32'd0;
    end
    pattern = {7{code}};
    zeros   = '0;
    found   = 1'b0;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      if (!found && code[bit_index]) begin
        found = 1'b1;
        zeros = 3'(7 - bit_index);
      end
    end
    shifted  = pattern << zeros;
    rounded  = {1'b0, shifted[55:32]} + {{MANT_W{1'b0}}, shifted[31]};
    exponent = 8'd126 - 8'(zeros);
    if (rounded[MANT_W]) begin
      return {1'b0, exponent + 8'd1, 23'd0};
    end
    return {1'b0, exponent, rounded[FRAC_W-1:0]};
  endfunction

  function automatic logic [31:0] unorm10_to_fp32(input logic [9:0] code);
    logic [59:0] pattern;
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits below the rounding bit never matter, because the expansion never ends
    logic [59:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [3:0] zeros;
    logic found;
    logic [MANT_W:0] rounded;
    logic [7:0] exponent;
    if (code == '0) begin
      return 32'd0;
    end
    pattern = {6{code}};
    zeros   = '0;
    found   = 1'b0;
    for (int bit_index = 9; bit_index >= 0; bit_index--) begin
      if (!found && code[bit_index]) begin
        found = 1'b1;
        zeros = 4'(9 - bit_index);
      end
    end
    shifted  = pattern << zeros;
    rounded  = {1'b0, shifted[59:36]} + {{MANT_W{1'b0}}, shifted[35]};
    exponent = 8'd126 - 8'(zeros);
    if (rounded[MANT_W]) begin
      return {1'b0, exponent + 8'd1, 23'd0};
    end
    return {1'b0, exponent, rounded[FRAC_W-1:0]};
  endfunction

  // 0, 1/3, 2/3 and 1 rounded to FP32
  function automatic logic [31:0] unorm2_to_fp32(input logic [1:0] code);
    case (code)
      2'd0: return 32'h0000_0000;
      2'd1: return 32'h3EAA_AAAB;
      2'd2: return 32'h3F2A_AAAB;
      default: return FP32_ONE;
    endcase
  endfunction

  // Unsigned integer times 2^-scale, exact while the integer has at most 24 significant bits
  function automatic logic [31:0] uint_to_fp32(input logic [25:0] value, input logic [4:0] scale);
    logic [4:0] zeros;
    logic found;
    /* verilator lint_off UNUSEDSIGNAL */
    // The leading one and the two bits below 24 significant bits are zero or implied
    logic [25:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    if (value == '0) begin
      return 32'd0;
    end
    zeros = '0;
    found = 1'b0;
    for (int bit_index = 25; bit_index >= 0; bit_index--) begin
      if (!found && value[bit_index]) begin
        found = 1'b1;
        zeros = 5'(25 - bit_index);
      end
    end
    shifted = value << zeros;
    return {1'b0, 8'd152 - 8'(zeros) - 8'(scale), shifted[24:2]};
  endfunction

endpackage
