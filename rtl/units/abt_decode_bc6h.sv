// One BC6H texel per clock. The first stage unpacks the endpoints of the
// texel's subset and its index weight, the second unquantizes and interpolates
// the endpoints, and the third scales the result to FP16 bits. Endpoint codes
// are kept shifted up to bit 15, so that the delta transform wraps at the
// endpoint precision by itself and unquantization needs no shifter.
module abt_decode_bc6h
  import abt_pkg::*;
  import abt_bptc_tables_pkg::*;
(
    input  logic                     clk,
    input  logic [  BPTC_STAGES-1:0] enable,
    input  logic [      BLOCK_W-1:0] block,
    input  logic [BLOCK_TEXEL_W-1:0] texel,
    input  logic                     is_signed,
    output logic [     3*FP16_W-1:0] rgb
);

  localparam int unsigned RGB = 3;
  localparam int unsigned ENDPOINTS = 4;
  localparam int unsigned ENDPOINT_W = 16;
  localparam int unsigned WIDTH_W = 5;
  localparam int unsigned UNQ_W = ENDPOINT_W + 1;
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned WEIGHT_W = 7;
  localparam int unsigned SUM_W = UNQ_W + WEIGHT_W - 1;
  localparam int unsigned WEIGHT_SHIFT = 6;
  localparam int unsigned SIGNED_SHIFT = 5;
  localparam int unsigned UNSIGNED_SHIFT = 6;
  localparam int unsigned SCALED_W = ENDPOINT_W + SIGNED_SHIFT;
  localparam int unsigned TEXELS = 16;
  localparam int unsigned MODE_W = 5;
  localparam int unsigned SHAPE_LSB = 77;
  localparam int unsigned SHAPE_W = 5;
  // First index bit of two-region and one-region modes
  localparam int unsigned INDEX_LSB_TWO = 82;
  localparam int unsigned INDEX_LSB_ONE = 65;
  localparam logic signed [SUM_W-1:0] WEIGHT_ROUND = 23'sd32;
  localparam logic [ENDPOINT_W-1:0] CODE_SIGNED_MAX = 16'h7FFF;
  localparam logic [ENDPOINT_W-1:0] CODE_SIGNED_MIN = 16'h8000;
  localparam logic [UNQ_W-1:0] UNQ_SIGNED_MAX = 17'h07FFF;
  localparam logic [UNQ_W-1:0] UNQ_SIGNED_MIN = 17'h18001;
  localparam logic [UNQ_W-1:0] UNQ_UNSIGNED_MAX = 17'h0FFFF;

  typedef logic [ENDPOINT_W-1:0] channel_t;

  // Mode field values; the first two take two bits and the others five
  typedef enum logic [MODE_W-1:0] {
    MODE_0        = 5'd0,
    MODE_1        = 5'd1,
    MODE_2        = 5'd2,
    MODE_3        = 5'd3,
    MODE_6        = 5'd6,
    MODE_7        = 5'd7,
    MODE_10       = 5'd10,
    MODE_11       = 5'd11,
    MODE_14       = 5'd14,
    MODE_15       = 5'd15,
    MODE_18       = 5'd18,
    MODE_22       = 5'd22,
    MODE_26       = 5'd26,
    MODE_30       = 5'd30,
    MODE_RESERVED = 5'd19
  } mode_e;

  // Endpoint precisions
  typedef enum logic [2:0] {
    PREC_6,
    PREC_7,
    PREC_8,
    PREC_9,
    PREC_10,
    PREC_11,
    PREC_12,
    PREC_16
  } precision_e;

  typedef struct packed {
    logic two_regions;
    logic transformed;
    precision_e precision;
    logic [RGB-1:0][WIDTH_W-1:0] delta_bits;
  } mode_info_t;

  function automatic mode_e block_mode(input logic [MODE_W-1:0] field);
    if (!field[1]) begin
      return mode_e'({3'd0, field[1:0]});
    end
    if (field inside {5'd19, 5'd23, 5'd27, 5'd31}) begin
      return MODE_RESERVED;
    end
    return mode_e'(field);
  endfunction

  // Code shifted up to bit 15
  function automatic channel_t align(input channel_t code, input precision_e precision);
    unique case (precision)
      PREC_6:  return code << 10;
      PREC_7:  return code << 9;
      PREC_8:  return code << 8;
      PREC_9:  return code << 7;
      PREC_10: return code << 6;
      PREC_11: return code << 5;
      PREC_12: return code << 4;
      default: return code;
    endcase
  endfunction

  // Ones below the least significant bit of an aligned code
  function automatic channel_t below_code(input precision_e precision);
    return align('1, precision) ^ '1;
  endfunction

  // Delta widths in channel order
  function automatic logic [RGB-1:0][WIDTH_W-1:0] rgb_bits(input logic [WIDTH_W-1:0] red,
                                                           input logic [WIDTH_W-1:0] green,
                                                           input logic [WIDTH_W-1:0] blue);
    return {blue, green, red};
  endfunction

  // Regions, transform, endpoint precision and R, G, B delta widths
  function automatic mode_info_t mode_info(input mode_e mode);
    unique case (mode)
      MODE_0:  return '{1'b1, 1'b1, PREC_10, rgb_bits(5'd5, 5'd5, 5'd5)};
      MODE_1:  return '{1'b1, 1'b1, PREC_7, rgb_bits(5'd6, 5'd6, 5'd6)};
      MODE_2:  return '{1'b1, 1'b1, PREC_11, rgb_bits(5'd5, 5'd4, 5'd4)};
      MODE_6:  return '{1'b1, 1'b1, PREC_11, rgb_bits(5'd4, 5'd5, 5'd4)};
      MODE_10: return '{1'b1, 1'b1, PREC_11, rgb_bits(5'd4, 5'd4, 5'd5)};
      MODE_14: return '{1'b1, 1'b1, PREC_9, rgb_bits(5'd5, 5'd5, 5'd5)};
      MODE_18: return '{1'b1, 1'b1, PREC_8, rgb_bits(5'd6, 5'd5, 5'd5)};
      MODE_22: return '{1'b1, 1'b1, PREC_8, rgb_bits(5'd5, 5'd6, 5'd5)};
      MODE_26: return '{1'b1, 1'b1, PREC_8, rgb_bits(5'd5, 5'd5, 5'd6)};
      MODE_30: return '{1'b1, 1'b0, PREC_6, rgb_bits(5'd6, 5'd6, 5'd6)};
      MODE_3:  return '{1'b0, 1'b0, PREC_10, rgb_bits(5'd10, 5'd10, 5'd10)};
      MODE_7:  return '{1'b0, 1'b1, PREC_11, rgb_bits(5'd9, 5'd9, 5'd9)};
      MODE_11: return '{1'b0, 1'b1, PREC_12, rgb_bits(5'd8, 5'd8, 5'd8)};
      MODE_15: return '{1'b0, 1'b1, PREC_16, rgb_bits(5'd4, 5'd4, 5'd4)};
      default: return '{1'b0, 1'b0, PREC_16, rgb_bits(5'd16, 5'd16, 5'd16)};
    endcase
  endfunction

  // Low bits of value, sign-extended from bit width - 1
  function automatic channel_t extend(input channel_t value, input logic [WIDTH_W-1:0] width);
    channel_t result;
    for (int position = 0; position < ENDPOINT_W; position++) begin
      result[position] = (WIDTH_W'(position) < width) ? value[position] : value[4'(width-1'b1)];
    end
    return result;
  endfunction

  // Unquantized endpoint of an aligned code. The zero, largest and, when
  // signed, smallest codes are special. Any other code gets half a step added
  // to its magnitude, which for a negative aligned code is code - 1 with the
  // bits below the half step cleared.
  function automatic logic [UNQ_W-1:0] unquantize(input channel_t code, input channel_t below,
                                                  input logic full, input logic as_signed);
    channel_t half_step;
    channel_t step_mask;
    half_step = below ^ (below >> 1);
    step_mask = {below[ENDPOINT_W-2:0], 1'b1};
    if (full) begin
      return {as_signed && code[ENDPOINT_W-1], code};
    end
    if (code == '0) begin
      return '0;
    end
    if (!as_signed) begin
      return &(code | below) ? UNQ_UNSIGNED_MAX : {1'b0, code | half_step};
    end
    if ((code | below) == CODE_SIGNED_MAX) begin
      return UNQ_SIGNED_MAX;
    end
    if ((code | step_mask) == (CODE_SIGNED_MIN | step_mask)) begin
      return UNQ_SIGNED_MIN;
    end
    if (code[ENDPOINT_W-1]) begin
      return {1'b1, (code - 1'b1) & ~(below >> 1)};
    end
    return {1'b0, code | half_step};
  endfunction

  // Block stage: mode and endpoint fields
  mode_e mode;
  mode_info_t info;
  logic [ENDPOINTS-1:0][ENDPOINT_W-1:0] r;
  logic [ENDPOINTS-1:0][ENDPOINT_W-1:0] g;
  logic [ENDPOINTS-1:0][ENDPOINT_W-1:0] b;

  assign mode = block_mode(block[MODE_W-1:0]);
  assign info = mode_info(mode);

  // Endpoint bits as the block format tables scatter them, least significant
  // block bit first; a reserved mode leaves every field zero
  always_comb begin
    r = '0;
    g = '0;
    b = '0;
    unique case (mode)
      MODE_0: begin
        g[2][4]   = block[2];
        b[2][4]   = block[3];
        b[3][4]   = block[4];
        r[0][9:0] = block[14:5];
        g[0][9:0] = block[24:15];
        b[0][9:0] = block[34:25];
        r[1][4:0] = block[39:35];
        g[3][4]   = block[40];
        g[2][3:0] = block[44:41];
        g[1][4:0] = block[49:45];
        b[3][0]   = block[50];
        g[3][3:0] = block[54:51];
        b[1][4:0] = block[59:55];
        b[3][1]   = block[60];
        b[2][3:0] = block[64:61];
        r[2][4:0] = block[69:65];
        b[3][2]   = block[70];
        r[3][4:0] = block[75:71];
        b[3][3]   = block[76];
      end
      MODE_1: begin
        g[2][5]   = block[2];
        g[3][4]   = block[3];
        g[3][5]   = block[4];
        r[0][6:0] = block[11:5];
        b[3][0]   = block[12];
        b[3][1]   = block[13];
        b[2][4]   = block[14];
        g[0][6:0] = block[21:15];
        b[2][5]   = block[22];
        b[3][2]   = block[23];
        g[2][4]   = block[24];
        b[0][6:0] = block[31:25];
        b[3][3]   = block[32];
        b[3][5]   = block[33];
        b[3][4]   = block[34];
        r[1][5:0] = block[40:35];
        g[2][3:0] = block[44:41];
        g[1][5:0] = block[50:45];
        g[3][3:0] = block[54:51];
        b[1][5:0] = block[60:55];
        b[2][3:0] = block[64:61];
        r[2][5:0] = block[70:65];
        r[3][5:0] = block[76:71];
      end
      MODE_2: begin
        r[0][9:0] = block[14:5];
        g[0][9:0] = block[24:15];
        b[0][9:0] = block[34:25];
        r[1][4:0] = block[39:35];
        r[0][10]  = block[40];
        g[2][3:0] = block[44:41];
        g[1][3:0] = block[48:45];
        g[0][10]  = block[49];
        b[3][0]   = block[50];
        g[3][3:0] = block[54:51];
        b[1][3:0] = block[58:55];
        b[0][10]  = block[59];
        b[3][1]   = block[60];
        b[2][3:0] = block[64:61];
        r[2][4:0] = block[69:65];
        b[3][2]   = block[70];
        r[3][4:0] = block[75:71];
        b[3][3]   = block[76];
      end
      MODE_6: begin
        r[0][9:0] = block[14:5];
        g[0][9:0] = block[24:15];
        b[0][9:0] = block[34:25];
        r[1][3:0] = block[38:35];
        r[0][10]  = block[39];
        g[3][4]   = block[40];
        g[2][3:0] = block[44:41];
        g[1][4:0] = block[49:45];
        g[0][10]  = block[50];
        g[3][3:0] = block[54:51];
        b[1][3:0] = block[58:55];
        b[0][10]  = block[59];
        b[3][1]   = block[60];
        b[2][3:0] = block[64:61];
        r[2][3:0] = block[68:65];
        b[3][0]   = block[69];
        b[3][2]   = block[70];
        r[3][3:0] = block[74:71];
        g[2][4]   = block[75];
        b[3][3]   = block[76];
      end
      MODE_10: begin
        r[0][9:0] = block[14:5];
        g[0][9:0] = block[24:15];
        b[0][9:0] = block[34:25];
        r[1][3:0] = block[38:35];
        r[0][10]  = block[39];
        b[2][4]   = block[40];
        g[2][3:0] = block[44:41];
        g[1][3:0] = block[48:45];
        g[0][10]  = block[49];
        b[3][0]   = block[50];
        g[3][3:0] = block[54:51];
        b[1][4:0] = block[59:55];
        b[0][10]  = block[60];
        b[2][3:0] = block[64:61];
        r[2][3:0] = block[68:65];
        b[3][1]   = block[69];
        b[3][2]   = block[70];
        r[3][3:0] = block[74:71];
        b[3][4]   = block[75];
        b[3][3]   = block[76];
      end
      MODE_14: begin
        r[0][8:0] = block[13:5];
        b[2][4]   = block[14];
        g[0][8:0] = block[23:15];
        g[2][4]   = block[24];
        b[0][8:0] = block[33:25];
        b[3][4]   = block[34];
        r[1][4:0] = block[39:35];
        g[3][4]   = block[40];
        g[2][3:0] = block[44:41];
        g[1][4:0] = block[49:45];
        b[3][0]   = block[50];
        g[3][3:0] = block[54:51];
        b[1][4:0] = block[59:55];
        b[3][1]   = block[60];
        b[2][3:0] = block[64:61];
        r[2][4:0] = block[69:65];
        b[3][2]   = block[70];
        r[3][4:0] = block[75:71];
        b[3][3]   = block[76];
      end
      MODE_18: begin
        r[0][7:0] = block[12:5];
        g[3][4]   = block[13];
        b[2][4]   = block[14];
        g[0][7:0] = block[22:15];
        b[3][2]   = block[23];
        g[2][4]   = block[24];
        b[0][7:0] = block[32:25];
        b[3][3]   = block[33];
        b[3][4]   = block[34];
        r[1][5:0] = block[40:35];
        g[2][3:0] = block[44:41];
        g[1][4:0] = block[49:45];
        b[3][0]   = block[50];
        g[3][3:0] = block[54:51];
        b[1][4:0] = block[59:55];
        b[3][1]   = block[60];
        b[2][3:0] = block[64:61];
        r[2][5:0] = block[70:65];
        r[3][5:0] = block[76:71];
      end
      MODE_22: begin
        r[0][7:0] = block[12:5];
        b[3][0]   = block[13];
        b[2][4]   = block[14];
        g[0][7:0] = block[22:15];
        g[2][5]   = block[23];
        g[2][4]   = block[24];
        b[0][7:0] = block[32:25];
        g[3][5]   = block[33];
        b[3][4]   = block[34];
        r[1][4:0] = block[39:35];
        g[3][4]   = block[40];
        g[2][3:0] = block[44:41];
        g[1][5:0] = block[50:45];
        g[3][3:0] = block[54:51];
        b[1][4:0] = block[59:55];
        b[3][1]   = block[60];
        b[2][3:0] = block[64:61];
        r[2][4:0] = block[69:65];
        b[3][2]   = block[70];
        r[3][4:0] = block[75:71];
        b[3][3]   = block[76];
      end
      MODE_26: begin
        r[0][7:0] = block[12:5];
        b[3][1]   = block[13];
        b[2][4]   = block[14];
        g[0][7:0] = block[22:15];
        b[2][5]   = block[23];
        g[2][4]   = block[24];
        b[0][7:0] = block[32:25];
        b[3][5]   = block[33];
        b[3][4]   = block[34];
        r[1][4:0] = block[39:35];
        g[3][4]   = block[40];
        g[2][3:0] = block[44:41];
        g[1][4:0] = block[49:45];
        b[3][0]   = block[50];
        g[3][3:0] = block[54:51];
        b[1][5:0] = block[60:55];
        b[2][3:0] = block[64:61];
        r[2][4:0] = block[69:65];
        b[3][2]   = block[70];
        r[3][4:0] = block[75:71];
        b[3][3]   = block[76];
      end
      MODE_30: begin
        r[0][5:0] = block[10:5];
        g[3][4]   = block[11];
        b[3][0]   = block[12];
        b[3][1]   = block[13];
        b[2][4]   = block[14];
        g[0][5:0] = block[20:15];
        g[2][5]   = block[21];
        b[2][5]   = block[22];
        b[3][2]   = block[23];
        g[2][4]   = block[24];
        b[0][5:0] = block[30:25];
        g[3][5]   = block[31];
        b[3][3]   = block[32];
        b[3][5]   = block[33];
        b[3][4]   = block[34];
        r[1][5:0] = block[40:35];
        g[2][3:0] = block[44:41];
        g[1][5:0] = block[50:45];
        g[3][3:0] = block[54:51];
        b[1][5:0] = block[60:55];
        b[2][3:0] = block[64:61];
        r[2][5:0] = block[70:65];
        r[3][5:0] = block[76:71];
      end
      MODE_3: begin
        r[0][9:0] = block[14:5];
        g[0][9:0] = block[24:15];
        b[0][9:0] = block[34:25];
        r[1][9:0] = block[44:35];
        g[1][9:0] = block[54:45];
        b[1][9:0] = block[64:55];
      end
      MODE_7: begin
        r[0][9:0] = block[14:5];
        g[0][9:0] = block[24:15];
        b[0][9:0] = block[34:25];
        r[1][8:0] = block[43:35];
        r[0][10]  = block[44];
        g[1][8:0] = block[53:45];
        g[0][10]  = block[54];
        b[1][8:0] = block[63:55];
        b[0][10]  = block[64];
      end
      MODE_11: begin
        r[0][9:0]   = block[14:5];
        g[0][9:0]   = block[24:15];
        b[0][9:0]   = block[34:25];
        r[1][7:0]   = block[42:35];
        r[0][11:10] = {block[43], block[44]};
        g[1][7:0]   = block[52:45];
        g[0][11:10] = {block[53], block[54]};
        b[1][7:0]   = block[62:55];
        b[0][11:10] = {block[63], block[64]};
      end
      MODE_15: begin
        r[0][9:0]   = block[14:5];
        g[0][9:0]   = block[24:15];
        b[0][9:0]   = block[34:25];
        r[1][3:0]   = block[38:35];
        r[0][15:10] = {block[39], block[40], block[41], block[42], block[43], block[44]};
        g[1][3:0]   = block[48:45];
        g[0][15:10] = {block[49], block[50], block[51], block[52], block[53], block[54]};
        b[1][3:0]   = block[58:55];
        b[0][15:10] = {block[59], block[60], block[61], block[62], block[63], block[64]};
      end
      default: ;
    endcase
  end

  // Subset of the texel and its anchor
  logic [SHAPE_W-1:0] shape;
  logic subset;
  logic [BLOCK_TEXEL_W-1:0] anchor;

  assign shape  = block[SHAPE_LSB+:SHAPE_W];
  assign subset = info.two_regions && partition_subset(2'd2, {1'b0, shape}, texel) != 2'd0;
  assign anchor = anchor_texel(2'd2, {1'b0, shape}, 2'd1);

  // Endpoint pair of the subset, aligned. Deltas are sign-extended at their own
  // width and added to endpoint 0, and the 16-bit sum wraps at the precision.
  // An untransformed mode adds them to zero instead.
  logic [RGB-1:0][ENDPOINT_W-1:0] low;
  logic [RGB-1:0][ENDPOINT_W-1:0] high;

  always_comb begin
    for (int channel = 0; channel < RGB; channel++) begin
      logic [ENDPOINTS-1:0][ENDPOINT_W-1:0] fields;
      logic [WIDTH_W-1:0] delta_bits;
      channel_t base;
      channel_t offset;
      channel_t low_delta;
      channel_t high_delta;
      fields = (channel == 0) ? r : (channel == 1) ? g : b;
      delta_bits = info.delta_bits[channel];
      base = align(fields[0], info.precision);
      offset = info.transformed ? base : '0;
      low_delta = align(extend(fields[2], delta_bits), info.precision);
      high_delta = align(extend(subset ? fields[3] : fields[1], delta_bits), info.precision);
      low[channel] = subset ? offset + low_delta : base;
      high[channel] = offset + high_delta;
    end
  end

  // Texel index; the anchor texels store one bit less
  logic [TEXELS-1:0][INDEX_W-1:0] index_one;
  logic [TEXELS-1:0][INDEX_W-1:0] index_before;
  logic [TEXELS-1:0][INDEX_W-1:0] index_after;
  logic [INDEX_W-1:0] index;

  assign index_one[0] = {1'b0, block[INDEX_LSB_ONE+:3]};
  assign index_before[0] = {2'b00, block[INDEX_LSB_TWO+:2]};
  assign index_after[0] = '0;
  assign index_after[1] = '0;
  assign index_before[TEXELS-1] = {2'b00, block[BLOCK_W-2+:2]};

  for (genvar n = 1; n < TEXELS; n++) begin : g_index
    assign index_one[n] = block[INDEX_LSB_ONE+4*n-1+:4];
    if (n < TEXELS - 1) begin : g_before
      assign index_before[n] = {1'b0, block[INDEX_LSB_TWO+3*n-1+:3]};
    end
    if (n > 1) begin : g_after
      assign index_after[n] = {1'b0, block[INDEX_LSB_TWO+3*n-2+:3]};
    end
  end

  always_comb begin
    index = index_one[texel];
    if (info.two_regions) begin
      if (texel > anchor) begin
        index = index_after[texel];
      end else if (texel == anchor) begin
        index = {2'b00, index_before[texel][1:0]};
      end else begin
        index = index_before[texel];
      end
    end
  end

  logic [RGB-1:0][ENDPOINT_W-1:0] end_low;
  logic [RGB-1:0][ENDPOINT_W-1:0] end_high;
  precision_e end_precision;
  logic end_signed;
  logic [WEIGHT_W-1:0] end_weight;

  always_ff @(posedge clk) begin
    if (enable[0]) begin
      end_low <= low;
      end_high <= high;
      end_precision <= info.precision;
      end_signed <= is_signed;
      end_weight <= index_weight(info.two_regions ? 3'd3 : 3'd4, index);
    end
  end

  // Unquantization and interpolation
  logic [RGB-1:0][UNQ_W-1:0] unq_low;
  logic [RGB-1:0][UNQ_W-1:0] unq_high;

  always_comb begin
    channel_t below;
    logic full;
    below = below_code(end_precision);
    full  = end_precision == PREC_16;
    for (int channel = 0; channel < RGB; channel++) begin
      unq_low[channel]  = unquantize(end_low[channel], below, full, end_signed);
      unq_high[channel] = unquantize(end_high[channel], below, full, end_signed);
    end
  end

  // Weighted sum (64 - w) * low + w * high, taken as 64 * low + w * (high - low)
  // to need one multiply. Its low bits are only rounding.
  logic [RGB-1:0][UNQ_W-1:0] value;
  logic value_signed;

  always_ff @(posedge clk) begin
    if (enable[1]) begin
      for (int channel = 0; channel < RGB; channel++) begin
        logic signed [UNQ_W-1:0] low_value;
        logic signed [UNQ_W-1:0] high_value;
        logic signed [UNQ_W:0] difference;
        logic signed [WEIGHT_W:0] weight;
        /* verilator lint_off UNUSEDSIGNAL */
        logic signed [SUM_W-1:0] sum;
        /* verilator lint_on UNUSEDSIGNAL */
        low_value = unq_low[channel];
        high_value = unq_high[channel];
        difference = high_value - low_value;
        weight = {1'b0, end_weight};
        sum = (SUM_W'(low_value) <<< WEIGHT_SHIFT) + difference * weight + WEIGHT_ROUND;
        value[channel] <= sum[WEIGHT_SHIFT+:UNQ_W];
      end
      value_signed <= end_signed;
    end
  end

  // Final scaling by 31/64, or by 31/32 on the magnitude of a signed value.
  // A negative value is inverted, which gives its magnitude less one, and the
  // low ones put that one back into 31 * magnitude. A value of -1 scales to
  // zero and so gets no sign bit.
  logic [RGB-1:0][FP16_W-1:0] half;

  always_ff @(posedge clk) begin
    if (enable[2]) begin
      for (int channel = 0; channel < RGB; channel++) begin
        logic negative;
        channel_t magnitude;
        /* verilator lint_off UNUSEDSIGNAL */
        logic [SCALED_W-1:0] scaled;
        /* verilator lint_on UNUSEDSIGNAL */
        negative = value_signed && value[channel][UNQ_W-1];
        magnitude = negative ? ~value[channel][ENDPOINT_W-1:0] : value[channel][ENDPOINT_W-1:0];
        scaled = {magnitude, {SIGNED_SHIFT{negative}}} - SCALED_W'(magnitude);
        if (value_signed) begin
          half[channel] <= {negative && value[channel] != '1, scaled[SIGNED_SHIFT+:FP16_W-1]};
        end else begin
          half[channel] <= {1'b0, scaled[UNSIGNED_SHIFT+:FP16_W-1]};
        end
      end
    end
  end

  assign rgb = half;

endmodule
