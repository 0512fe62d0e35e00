// One texel of a decode pass. BC1 to BC5 texels are expanded to 8-bit RGBA as
// they are picked out of the bank row, and the other uncompressed words are
// taken as they are. Those words then wait beside the BC7 and BC6H decoders for
// as many stages as the decoders take, and only the path of the pass's format
// loads. The word at the end is registered and converted to the exact channel
// terms of the filter.
module abt_decode_texel
  import abt_pkg::*;
  import abt_filter_pkg::*;
#(
    localparam int unsigned KIND_W = $bits(format_e) + 1
) (
    input  logic                            clk,
    input  logic        [  BPTC_STAGES-1:0] stage_enable,
    input  logic                            picked_enable,
    input  logic        [   BANK_ROW_W-1:0] bank_row,
    input  logic                            row_word,
    input  logic                            row_half,
    input  logic        [BLOCK_TEXEL_W-1:0] block_texel,
    input  format_e     [    BPTC_STAGES:0] stage_format,
    input  logic        [       KIND_W-1:0] picked_kind,
    output texel_term_t [     CHANNELS-1:0] terms
);

  typedef texel_term_t [CHANNELS-1:0] rgba_t;

  // Divisions by 3, 5 and 7 of palette sums, exact over their ranges
  localparam logic [9:0] DIV3_MUL = 10'd683;
  localparam int unsigned DIV3_SHIFT = 11;
  localparam logic [11:0] DIV5_MUL = 12'd3277;
  localparam int unsigned DIV5_SHIFT = 14;
  localparam logic [12:0] DIV7_MUL = 13'd4682;
  localparam int unsigned DIV7_SHIFT = 15;

  function automatic logic is_bc(input format_e format);
    return format inside {FMT_BC1, FMT_BC2, FMT_BC3, FMT_BC4, FMT_BC5};
  endfunction

  function automatic logic is_bc6h(input format_e format);
    return format inside {FMT_BC6H_UF16, FMT_BC6H_SF16};
  endfunction

  // BC colour endpoint to 8-bit RGB, red in the top byte
  function automatic logic [23:0] expand565(input logic [15:0] color);
    return {color[15:11], color[15:13], color[10:5], color[10:9], color[4:0], color[4:2]};
  endfunction

  // One channel of the BC1 palette
  function automatic logic [7:0] color_channel(input logic [7:0] e0, input logic [7:0] e1,
                                               input logic [1:0] index, input logic four_colors);
    logic [ 9:0] sum;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the quotient bits of the reciprocal product are used
    logic [19:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */
    case (index)
      2'd0: return e0;
      2'd1: return e1;
      default: ;
    endcase
    if (!four_colors) begin
      sum = {2'b00, e0} + {2'b00, e1} + 10'd1;
      return (index == 2'd2) ? sum[8:1] : 8'd0;
    end
    sum = (index == 2'd2) ? ({1'b0, e0, 1'b0} + {2'b00, e1} + 10'd1)
                          : ({2'b00, e0} + {1'b0, e1, 1'b0} + 10'd1);
    scaled = sum * DIV3_MUL;
    return scaled[DIV3_SHIFT+7:DIV3_SHIFT];
  endfunction

  // RGBA8 of texel n of a BC1 colour block
  function automatic logic [31:0] color_texel(input logic [63:0] block, input logic [3:0] n,
                                              input logic force_four);
    logic [23:0] e0;
    logic [23:0] e1;
    logic [1:0] index;
    logic four_colors;
    logic [31:0] rgba;
    e0 = expand565(block[15:0]);
    e1 = expand565(block[31:16]);
    index = block[32+2*n+:2];
    four_colors = force_four || (block[15:0] > block[31:16]);
    rgba[7:0] = color_channel(e0[23:16], e1[23:16], index, four_colors);
    rgba[15:8] = color_channel(e0[15:8], e1[15:8], index, four_colors);
    rgba[23:16] = color_channel(e0[7:0], e1[7:0], index, four_colors);
    rgba[31:24] = (!four_colors && index == 2'd3) ? 8'd0 : 8'd255;
    return rgba;
  endfunction

  // Value n of an alpha block (BC3 alpha, BC4 and BC5 channels)
  function automatic logic [7:0] alpha_texel(input logic [63:0] block, input logic [3:0] n);
    logic [ 7:0] a0;
    logic [ 7:0] a1;
    logic [ 2:0] index;
    logic [ 3:0] weight0;
    logic [ 3:0] weight1;
    logic [11:0] sum;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the quotient bits of the reciprocal product are used
    logic [24:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */
    a0 = block[7:0];
    a1 = block[15:8];
    index = block[16+3*n+:3];
    case (index)
      3'd0: return a0;
      3'd1: return a1;
      default: ;
    endcase
    weight1 = {1'b0, index} - 4'd1;
    if (a0 > a1) begin
      weight0 = 4'd8 - {1'b0, index};
      sum = weight0 * a0 + weight1 * a1 + 12'd3;
      scaled = sum * DIV7_MUL;
      return scaled[DIV7_SHIFT+7:DIV7_SHIFT];
    end
    if (index == 3'd6) begin
      return 8'd0;
    end
    if (index == 3'd7) begin
      return 8'd255;
    end
    weight0 = 4'd6 - {1'b0, index};
    sum = weight0 * a0 + weight1 * a1 + 12'd2;
    scaled = sum * DIV5_MUL;
    return scaled[DIV5_SHIFT+7:DIV5_SHIFT];
  endfunction

  // RGBA8 of one BC texel; an 8-byte block sits in the word the reference names
  function automatic logic [31:0] bc_texel(input format_e format, input logic [BANK_ROW_W-1:0] row,
                                           input logic word, input logic [3:0] n);
    logic [63:0] small_block;
    /* verilator lint_off UNUSEDSIGNAL */
    // BC2 and BC3 replace the colour block's alpha with their own
    logic [31:0] opaque;
    /* verilator lint_on UNUSEDSIGNAL */
    small_block = row[WORD_W*word+:WORD_W];
    opaque = color_texel(row[127:64], n, 1'b1);
    case (format)
      FMT_BC1: return color_texel(small_block, n, 1'b0);
      FMT_BC2: return {row[4*n+:4], row[4*n+:4], opaque[23:0]};
      FMT_BC3: return {alpha_texel(row[63:0], n), opaque[23:0]};
      FMT_BC4: return {8'd255, 16'd0, alpha_texel(small_block, n)};
      default: return {8'd255, 8'd0, alpha_texel(row[127:64], n), alpha_texel(row[63:0], n)};
    endcase
  endfunction

  // Texel bits out of the bank row
  logic [WORD_W-1:0] word;
  logic [WORD_W-1:0] selected;

  assign word = bank_row[WORD_W*row_word+:WORD_W];

  always_comb begin
    if (is_bc(stage_format[0])) begin
      selected = {32'd0, bc_texel(stage_format[0], bank_row, row_word, block_texel)};
    end else if (stage_format[0] == FMT_RGBA16F) begin
      selected = word;
    end else begin
      selected = {32'd0, word[32*row_half+:32]};
    end
  end

  // Stage loads of the three paths, each only for the formats it serves
  logic [BPTC_STAGES-1:0] bc7_enable;
  logic [BPTC_STAGES-1:0] bc6h_enable;
  logic [BPTC_STAGES-1:0] word_enable;

  always_comb begin
    for (int stage = 0; stage < BPTC_STAGES; stage++) begin
      bc7_enable[stage] = stage_enable[stage] && (stage_format[stage] == FMT_BC7);
      bc6h_enable[stage] = stage_enable[stage] && is_bc6h(stage_format[stage]);
      word_enable[stage] = stage_enable[stage] && (stage_format[stage] != FMT_BC7) &&
          !is_bc6h(stage_format[stage]);
    end
  end

  // Block decoders
  logic [        31:0] bc7_rgba;
  logic [3*FP16_W-1:0] bc6h_rgb;

  abt_decode_bc7 u_bc7 (
      .clk(clk),
      .enable(bc7_enable),
      .block(bank_row),
      .texel(block_texel),
      .rgba(bc7_rgba)
  );

  abt_decode_bc6h u_bc6h (
      .clk(clk),
      .enable(bc6h_enable),
      .block(bank_row),
      .texel(block_texel),
      .is_signed(stage_format[0] == FMT_BC6H_SF16),
      .rgb(bc6h_rgb)
  );

  // Other formats wait as many stages as the decoders take
  logic [BPTC_STAGES-1:0][WORD_W-1:0] waiting;

  always_ff @(posedge clk) begin
    if (word_enable[0]) begin
      waiting[0] <= selected;
    end
    for (int stage = 1; stage < BPTC_STAGES; stage++) begin
      if (word_enable[stage]) begin
        waiting[stage] <= waiting[stage-1];
      end
    end
  end

  // Word of the pass after the last stage. The decoder outputs leave their last
  // register through logic of their own, so only this mux may follow them.
  localparam logic [FP16_W-1:0] FP16_ONE = 16'h3C00;

  logic [WORD_W-1:0] ended;
  logic [WORD_W-1:0] picked;

  always_comb begin
    if (stage_format[BPTC_STAGES] == FMT_BC7) begin
      ended = {32'd0, bc7_rgba};
    end else if (is_bc6h(stage_format[BPTC_STAGES])) begin
      ended = {FP16_ONE, bc6h_rgb};
    end else begin
      ended = waiting[BPTC_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (picked_enable) begin
      picked <= ended;
    end
  end

  // R32F flushes what cannot reach the accumulator LSB and saturates to infinity at 2^16
  localparam int unsigned FP32_BIAS = 127;
  localparam int unsigned FP32_MANT_W = 23;
  localparam int unsigned R32F_INF_EXP = 16;
  localparam int unsigned R32F_ZERO_EXP = 50;

  function automatic void r32f_terms(input logic [31:0] bits, output texel_term_t high,
                                     output texel_term_t low);
    logic [7:0] biased;
    logic [FP32_MANT_W:0] significand;
    biased = bits[FP32_W-2:FP32_MANT_W];
    significand = {1'b1, bits[FP32_MANT_W-1:0]};
    high = '0;
    low = '0;
    high.sign = bits[31];
    if (biased == 8'hFF && bits[FP32_MANT_W-1:0] != '0) begin
      high.is_nan = 1'b1;
    end else if (biased >= 8'(FP32_BIAS + R32F_INF_EXP)) begin
      high.is_inf = 1'b1;
    end else if (biased >= 8'(FP32_BIAS - R32F_ZERO_EXP)) begin
      high.significand = TERM_SIG_W'(significand[FP32_MANT_W:R32F_SPLIT]);
      high.exponent = TERM_EXP_W'(biased) - TERM_EXP_W'(FP32_BIAS + FP32_MANT_W - R32F_SPLIT);
      low.significand = TERM_SIG_W'(significand[R32F_SPLIT-1:0]);
      low.exponent = TERM_EXP_W'(biased) - TERM_EXP_W'(FP32_BIAS + FP32_MANT_W);
    end
  endfunction

  // The sRGB table is read as two narrower ROMs because synthesis refuses an
  // inferred array over 4096 bits, and the whole table is 5376
  localparam int unsigned SRGB_CODES = 256;

  typedef logic [SRGB_CODES-1:0][TERM_EXP_W-1:0] srgb_exponents_t;
  typedef logic [SRGB_CODES-1:0][TERM_SIG_W-1:0] srgb_significands_t;

  function automatic srgb_exponents_t srgb_exponents();
    srgb_exponents_t values;
    for (int code = 0; code < SRGB_CODES; code++) begin
      values[code] = abt_decode_srgb_pkg::SRGB_TO_LINEAR[code][TERM_SIG_W+:TERM_EXP_W];
    end
    return values;
  endfunction

  function automatic srgb_significands_t srgb_significands();
    srgb_significands_t values;
    for (int code = 0; code < SRGB_CODES; code++) begin
      values[code] = abt_decode_srgb_pkg::SRGB_TO_LINEAR[code][TERM_SIG_W-1:0];
    end
    return values;
  endfunction

  localparam srgb_exponents_t SRGB_EXPONENT = srgb_exponents();
  localparam srgb_significands_t SRGB_SIGNIFICAND = srgb_significands();

  function automatic texel_term_t srgb_term(input logic [7:0] code);
    texel_term_t term;
    term = '0;
    term.exponent = SRGB_EXPONENT[code];
    term.significand = SRGB_SIGNIFICAND[code];
    return term;
  endfunction

  // Per-format conversion; BC1 to BC5 and BC7 texels arrive as RGBA8, and BC6H
  // texels as RGBA16F with alpha one
  function automatic rgba_t decode_word(input format_e format, input logic srgb,
                                        input logic [WORD_W-1:0] bits);
    rgba_t color;
    logic [31:0] texel32;
    texel32 = bits[31:0];
    color = '0;
    color[3] = code_term(10'd1);
    case (format)
      FMT_RGB10A2: begin
        color[0] = code_term(texel32[9:0]);
        color[1] = code_term(texel32[19:10]);
        color[2] = code_term(texel32[29:20]);
        color[3] = code_term(10'(texel32[31:30]));
      end
      FMT_RG16F: begin
        color[0] = fp16_term(texel32[15:0]);
        color[1] = fp16_term(texel32[31:16]);
      end
      FMT_RGBA16F, FMT_BC6H_UF16, FMT_BC6H_SF16: begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          color[channel] = fp16_term(bits[16*channel+:16]);
        end
      end
      FMT_R32F: begin
        r32f_terms(texel32, color[0], color[1]);
      end
      default: begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          color[channel] = code_term(10'(texel32[8*channel+:8]));
          if (srgb && channel < 3) begin
            color[channel] = srgb_term(texel32[8*channel+:8]);
          end
        end
      end
    endcase
    return color;
  endfunction

  // Conversion of the registered word
  assign terms = decode_word(format_e'(picked_kind[KIND_W-1:1]), picked_kind[0], picked);

endmodule
