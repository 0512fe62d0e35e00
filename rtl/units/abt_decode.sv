// Format decode. Each of the 16 texels of a pass picks its bits out of the bank
// row that DAT delivered for it, and BC blocks are expanded to 8-bit RGBA on the
// way, so the second stage only converts texel words to the exact channel terms
// of the filter. The pass is registered on entry, after selection and in the
// output skid buffer, and the registers move together on the buffer's registered
// ready, copied once per group of bits.
module abt_decode
  import abt_pkg::*;
  import abt_filter_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          abt_stream_if.sink   pass_in,
          abt_stream_if.source pass_out
);

  typedef texel_term_t [CHANNELS-1:0] rgba_t;
  typedef logic [TEXELS_PER_PASS-1:0][WORD_W-1:0] texel_words_t;

  // Divisions by 3, 5 and 7 of palette sums, exact over their ranges
  localparam logic [9:0] DIV3_MUL = 10'd683;
  localparam int unsigned DIV3_SHIFT = 11;
  localparam logic [11:0] DIV5_MUL = 12'd3277;
  localparam int unsigned DIV5_SHIFT = 14;
  localparam logic [12:0] DIV7_MUL = 13'd4682;
  localparam int unsigned DIV7_SHIFT = 15;

  typedef struct packed {
    pass_mark_t                       mark;
    pass_info_t                       info;
    logic                             xlate_fault;
    logic [VA_W-1:0]                  fault_va;
    texel_ref_t [TEXELS_PER_PASS-1:0] texel;
    texel_words_t                     word;
  } selected_t;

  // Copies of the stall enable: the valid flags, then the groups of each register
  localparam int unsigned COPY_GROUP_W = 256;
  localparam int unsigned HELD_GROUPS = ($bits(pass_raw_t) + COPY_GROUP_W - 1) / COPY_GROUP_W;
  localparam int unsigned PICKED_GROUPS = ($bits(selected_t) + COPY_GROUP_W - 1) / COPY_GROUP_W;
  localparam int unsigned CONTROL_COPY = 0;
  localparam int unsigned HELD_COPY = CONTROL_COPY + 1;
  localparam int unsigned PICKED_COPY = HELD_COPY + HELD_GROUPS;
  localparam int unsigned COPIES = PICKED_COPY + PICKED_GROUPS;

  // Format and sRGB flag of the pass, copied once per lane's texels, because
  // their decode selects in every texel's muxes
  localparam int unsigned TEXELS_PER_LANE = TEXELS_PER_PASS / LANES;
  localparam int unsigned KIND_W = $bits(format_e) + 1;

  pass_raw_t                            held;
  logic                                 held_valid;
  selected_t                            selected;
  selected_t                            picked;
  logic                                 picked_valid;
  logic        [COPIES-1:0]             advance;
  pass_texel_t                          decoded;
  logic        [ LANES-1:0][KIND_W-1:0] held_kind;
  logic        [ LANES-1:0][KIND_W-1:0] picked_kind;

  // Pipeline control
  assign pass_in.ready = advance[CONTROL_COPY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid   <= 1'b0;
      picked_valid <= 1'b0;
    end else if (advance[CONTROL_COPY]) begin
      held_valid   <= pass_in.valid;
      picked_valid <= held_valid;
    end
  end

  abt_stage_reg #(
      .payload_t(pass_raw_t),
      .GROUP_W  (COPY_GROUP_W)
  ) u_held (
      .clk   (clk),
      .enable(advance[HELD_COPY+:HELD_GROUPS] & {HELD_GROUPS{pass_in.valid}}),
      .d     (pass_in.data),
      .q     (held)
  );

  abt_stage_reg #(
      .payload_t(selected_t),
      .GROUP_W  (COPY_GROUP_W)
  ) u_picked (
      .clk   (clk),
      .enable(advance[PICKED_COPY+:PICKED_GROUPS] & {PICKED_GROUPS{held_valid}}),
      .d     (selected),
      .q     (picked)
  );

  abt_reg_copies #(
      .COPIES(LANES),
      .WIDTH (KIND_W)
  ) u_held_kind (
      .clk(clk),
      .rst_n(rst_n),
      .next ((advance[CONTROL_COPY] && pass_in.valid)
          ? {pass_in.data.info.format, pass_in.data.info.srgb} : held_kind[0]),
      .copy(held_kind)
  );

  abt_reg_copies #(
      .COPIES(LANES),
      .WIDTH (KIND_W)
  ) u_picked_kind (
      .clk  (clk),
      .rst_n(rst_n),
      .next ((advance[CONTROL_COPY] && held_valid) ? held_kind[0] : picked_kind[0]),
      .copy (picked_kind)
  );

  abt_skid_wide #(
      .payload_t(pass_texel_t),
      .READY_COPIES(COPIES)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(picked_valid),
      .in_ready(advance),
      .in_data(decoded),
      .out_valid(pass_out.valid),
      .out_ready(pass_out.ready),
      .out_data(pass_out.data)
  );

  function automatic logic is_bc(input format_e format);
    return format inside {FMT_BC1, FMT_BC2, FMT_BC3, FMT_BC4, FMT_BC5};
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
  always_comb begin
    selected.mark = held.mark;
    selected.info = held.info;
    selected.xlate_fault = held.xlate_fault;
    selected.fault_va = held.fault_va;
    selected.texel = held.texel;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int j = 0; j < TEXELS_PER_LANE; j++) begin
        int                   texel;
        format_e              format;
        logic    [WORD_W-1:0] word;
        texel  = lane * TEXELS_PER_LANE + j;
        format = format_e'(held_kind[lane][KIND_W-1:1]);
        word   = held.raw[texel][WORD_W*held.texel[texel].word+:WORD_W];
        if (is_bc(format)) begin
          selected.word[texel] = {
            32'd0,
            bc_texel(format, held.raw[texel], held.texel[texel].word, held.texel[texel].block_texel)
          };
        end else if (format == FMT_RGBA16F) begin
          selected.word[texel] = word;
        end else begin
          selected.word[texel] = {32'd0, word[32*held.texel[texel].half+:32]};
        end
      end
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

  // Per-format conversion; BC texels arrive as RGBA8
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
      FMT_RGBA16F: begin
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

  always_comb begin
    decoded.mark = picked.mark;
    decoded.info = picked.info;
    decoded.xlate_fault = picked.xlate_fault;
    decoded.fault_va = picked.fault_va;
    decoded.texel = picked.texel;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int j = 0; j < TEXELS_PER_LANE; j++) begin
        int texel;
        texel = lane * TEXELS_PER_LANE + j;
        decoded.color[texel] = decode_word(format_e'(picked_kind[lane][KIND_W-1:1]),
                                           picked_kind[lane][0], picked.word[texel]);
        if (!picked.texel[texel].valid || picked.texel[texel].border) begin
          decoded.color[texel] = '0;
        end
      end
    end
  end

endmodule
