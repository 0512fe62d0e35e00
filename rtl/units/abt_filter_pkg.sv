// Widths, operand forms and end constants of the exact filter datapath
package abt_filter_pkg;
  import abt_pkg::*;

  // Weights: bilinear 0..65536, folded with a cube corner 0..3*65536, level 0..256
  localparam int unsigned BILINEAR_W = 2 * SUBTEXEL_W + 1;
  localparam int unsigned FOLDED_W = BILINEAR_W + 1;
  localparam int unsigned LEVEL_WEIGHT_W = LOD_FRAC_W + 1;
  localparam int unsigned WEIGHT_W = 26;

  // Products and their alignment; the accumulator LSB is 2^-24 of weight times value
  localparam int unsigned PRODUCT_W = WEIGHT_W + TERM_SIG_W;
  localparam int unsigned MAG_W = 50;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned ACC_LSB_EXP = 24;
  localparam int unsigned ACC_W = 81;

  // R32F splits its significand over two channel fields
  localparam int unsigned R32F_SPLIT = 12;

  // End normalization and constant
  localparam int unsigned NORM_W = 16;
  localparam int unsigned CONST_W = 16;
  localparam int unsigned ACC_POS_W = 7;
  localparam int unsigned END_EXP_W = 8;
  localparam int unsigned DENOMS = 4;
  localparam int unsigned DENOM_SEL_W = 2;

  // Denominator selects: 1, 3, 255 and 1023
  localparam logic [DENOM_SEL_W-1:0] DENOM_ONE = 2'd0;
  localparam logic [DENOM_SEL_W-1:0] DENOM_UNORM2 = 2'd1;
  localparam logic [DENOM_SEL_W-1:0] DENOM_UNORM8 = 2'd2;
  localparam logic [DENOM_SEL_W-1:0] DENOM_UNORM10 = 2'd3;
  localparam int DENOM_VALUE[DENOMS] = '{1, 3, 255, 1023};

  // Times D is a shift and a subtract: D = 2^shift - 1, with 0 meaning D = 1
  localparam int unsigned SCALE_SHIFT_W = 4;
  localparam int DENOM_SHIFT[DENOMS] = '{0, 2, 8, 10};

  // One aligned product: magnitude, sign and the left shift into the accumulator
  typedef struct packed {
    logic                      sign;
    logic signed [SHIFT_W-1:0] shift;
    logic [MAG_W-1:0]          magnitude;
  } product_t;

  // Infinity and NaN flags of one lane and channel
  typedef struct packed {
    logic nan;
    logic pos_inf;
    logic neg_inf;
  } special_t;

  // End constant K(Q) = floor(2^(15 - k) / Q + 1/2) and exponent k = -ceil(log2 Q) for Q = 3 N D
  function automatic int end_exponent(input int probes, input int denom);
    return -$clog2(3 * probes * denom);
  endfunction

  function automatic logic [CONST_W-1:0] end_constant(input int probes, input int denom);
    longint quotient;
    quotient = (longint'(1) << (16 - end_exponent(probes, denom))) / longint'(3 * probes * denom);
    return CONST_W'((quotient + 1) >> 1);
  endfunction

  // FP16 as a term, also used for the border colour
  function automatic texel_term_t fp16_term(input logic [FP16_W-1:0] half);
    texel_term_t term;
    term = '0;
    term.sign = half[15];
    if (half[14:10] == 5'h1F) begin
      term.is_nan = (half[9:0] != '0);
      term.is_inf = (half[9:0] == '0);
    end else if (half[14:10] == '0) begin
      term.significand = TERM_SIG_W'(half[9:0]);
      term.exponent = -TERM_EXP_W'(24);
    end else begin
      term.significand = TERM_SIG_W'({1'b1, half[9:0]});
      term.exponent = TERM_EXP_W'(half[14:10]) - TERM_EXP_W'(25);
    end
    return term;
  endfunction

  // UNORM codes enter as integers, divided by their denominator at the end
  function automatic texel_term_t code_term(input logic [9:0] code);
    texel_term_t term;
    term = '0;
    term.significand = TERM_SIG_W'(code);
    return term;
  endfunction


  // Register blocks of the tap, sum and round units, one copy of the stall enable each;
  // the sum aligns each of its terms on a copy of its own
  localparam int unsigned SUM_TERMS = 5;
  localparam int unsigned TAP_ENABLES = 2;
  localparam int unsigned SUM_ENABLES = SUM_TERMS + 4;
  localparam int unsigned ROUND_ENABLES = 3;
endpackage
