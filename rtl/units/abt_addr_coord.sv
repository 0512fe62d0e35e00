// One axis of one lane: the FP32 coordinate is reduced by the address mode to fixed point,
// moved by its anisotropic probe offset and reduced again, scaled to texels of the level,
// and the one or two texel indices of the footprint are mapped back into the level. On a
// cube face the coordinate is clamped into the face and an index one past an edge is
// flagged for the seam mapping.
// Fixed-point values count units of 2^-24 and every conversion truncates toward -inf.
module abt_addr_coord
  import abt_pkg::*;
  import abt_addr_pkg::*;
  import abt_addr_tables_pkg::*;
(
    input  logic                          clk,
    input  logic       [COORD_STAGES-1:0] advance,
    input  logic       [      FP32_W-1:0] coord,
    input  logic       [      FP32_W-1:0] step,
    input  logic       [ PROBE_POS_W-1:0] probe_pos,
    input  addr_mode_e                    mode,
    input  logic                          cube,
    input  logic       [      SIZE_W-1:0] size,
    input  logic                          linear,
    output axis_foot_t                    foot
);
  localparam int unsigned OFS_W = 29;
  localparam int unsigned PRODUCT_W = 39;
  localparam int unsigned HALF_MANT_W = 12;
  localparam int unsigned PART_W = PROBE_POS_W - 1 + HALF_MANT_W;
  localparam int unsigned INDEX_W = 18;
  localparam int unsigned SCALED_W = 42;
  localparam int unsigned SPLIT_W = 14;
  localparam logic signed [FIX_W-1:0] CLAMP_LOW = -(FIX_W'(2) << FIX_FRAC_W);
  localparam logic signed [FIX_W-1:0] CLAMP_HIGH = FIX_W'(3) << FIX_FRAC_W;
  localparam logic signed [FIX_W-1:0] FACE_HIGH = (FIX_W'(1) << FIX_FRAC_W) - FIX_W'(1);
  localparam logic signed [OFS_W-1:0] OFS_LIMIT = OFS_W'(1) << 27;
  localparam logic [7:0] EXP_COORD_ONE = 8'd126;
  localparam logic [7:0] EXP_STEP_ONE = 8'd142;

  // FP32 coordinate in fixed point: magnitude truncated to 2^-24, with the sticky bits below
  // and a flag for values beyond the clamp range. Zero, denormals and NaN read as zero, and
  // an infinity is a big value with a zero magnitude, so wrap and mirror reduce it to zero.
  typedef struct packed {
    logic             negative;
    logic             big;
    logic             sticky;
    logic [OFS_W-1:0] magnitude;
  } coord_fix_t;

  function automatic coord_fix_t convert(logic [FP32_W-1:0] value);
    coord_fix_t        fix;
    logic       [ 7:0] exponent;
    logic       [23:0] mantissa;
    logic       [ 7:0] shift;
    logic       [23:0] mask;

    exponent = value[30:23];
    mantissa = {1'b1, value[22:0]};
    fix.negative = value[31];
    fix.sticky = 1'b0;
    fix.big = 1'b0;
    if (exponent >= EXP_COORD_ONE) begin
      shift = exponent - EXP_COORD_ONE;
      fix.magnitude = OFS_W'(mantissa) << shift;
      fix.big = shift >= 8'd3;
    end else begin
      shift = EXP_COORD_ONE - exponent;
      fix.magnitude = OFS_W'(mantissa >> shift);
      mask = (24'd1 << shift) - 24'd1;
      fix.sticky = |(mantissa & mask);
    end

    if ((exponent == 8'd0) || ((exponent == 8'hFF) && (value[22:0] != '0))) begin
      fix = '0;
    end else if (exponent == 8'hFF) begin
      fix.magnitude = '0;
      fix.big = 1'b1;
    end
    return fix;
  endfunction

  // Coordinate reduced per address mode
  function automatic logic signed [FIX_W-1:0] reduce(coord_fix_t fix, addr_mode_e kind, logic face);
    logic        [     24:0] modular;
    logic signed [OFS_W-1:0] signed_value;
    logic signed [FIX_W-1:0] result;

    modular = fix.negative ? -(fix.magnitude[24:0] + 25'(fix.sticky)) : fix.magnitude[24:0];
    signed_value = fix.negative ? -(fix.magnitude + OFS_W'(fix.sticky)) : fix.magnitude;
    if (face) begin
      if (fix.negative) begin
        result = '0;
      end else if (fix.big || (signed_value > OFS_W'(FACE_HIGH))) begin
        result = FACE_HIGH;
      end else begin
        result = FIX_W'(signed_value);
      end
    end else if (kind == ADDR_WRAP) begin
      result = FIX_W'({1'b0, modular[23:0]});
    end else if (kind == ADDR_MIRROR) begin
      result = FIX_W'(modular);
    end else if (fix.big) begin
      result = fix.negative ? CLAMP_LOW : CLAMP_HIGH;
    end else if (signed_value < OFS_W'(CLAMP_LOW)) begin
      result = CLAMP_LOW;
    end else if (signed_value > OFS_W'(CLAMP_HIGH)) begin
      result = CLAMP_HIGH;
    end else begin
      result = FIX_W'(signed_value);
    end
    return result;
  endfunction

  // Texel index mapped into the level, with the high and outside flags on top
  function automatic logic [DIM_W+1:0] map_index(logic signed [INDEX_W-1:0] index, addr_mode_e kind,
                                                 logic face, logic [SIZE_W-1:0] extent);
    logic signed [INDEX_W-1:0] width;
    // The bits above the level size are zero once the index is mapped
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [INDEX_W-1:0] mapped;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                      below;
    logic                      above;
    logic                      outside;

    width   = INDEX_W'(extent);
    below   = index < 0;
    above   = index >= width;
    mapped  = index;
    outside = 1'b0;
    if (face) begin
      outside = below || above;
    end else begin
      unique case (kind)
        ADDR_WRAP: begin
          if (below) begin
            mapped = index + width;
          end else if (above) begin
            mapped = index - width;
          end
        end
        ADDR_MIRROR: begin
          if (below) begin
            mapped = -index - INDEX_W'(1);
          end else if (index >= (width <<< 1)) begin
            mapped = index - (width <<< 1);
          end else if (above) begin
            mapped = (width <<< 1) - index - INDEX_W'(1);
          end
        end
        ADDR_CLAMP: begin
          if (below) begin
            mapped = '0;
          end else if (above) begin
            mapped = width - INDEX_W'(1);
          end
        end
        default: begin
          if (below || above) begin
            mapped  = '0;
            outside = 1'b1;
          end
        end
      endcase
    end
    return {face && above, outside, mapped[DIM_W-1:0]};
  endfunction

  // Stage 1: coordinate in fixed point and the two halves of the probe offset product
  coord_fix_t              fix_1;
  logic       [PART_W-1:0] part_low_1;
  logic       [PART_W-1:0] part_high_1;
  logic                    negative_1;
  logic       [       7:0] exponent_1;
  logic                    no_offset_1;
  addr_mode_e              mode_1;
  logic                    face_1;
  logic       [SIZE_W-1:0] size_1;
  logic                    linear_1;

  always_ff @(posedge clk) begin
    if (advance[0]) begin
      fix_1 <= convert(coord);
      part_low_1 <= PART_W'(probe_pos[PROBE_POS_W-2:0]) * PART_W'(step[HALF_MANT_W-1:0]);
      part_high_1 <= PART_W'(probe_pos[PROBE_POS_W-2:0]) * PART_W'({1'b1, step[22:HALF_MANT_W]});
      negative_1 <= probe_pos[PROBE_POS_W-1] ^ step[31];
      exponent_1 <= step[30:23];
      no_offset_1 <= (probe_pos[PROBE_POS_W-2:0] == '0) || (step[30:23] == 8'd0)
          || (step[30:23] == 8'hFF);
      mode_1 <= mode;
      face_1 <= cube;
      size_1 <= size;
      linear_1 <= linear;
    end
  end

  // Stage 2: reduced coordinate and probe offset product
  logic signed [    FIX_W-1:0] reduced_2;
  logic        [PRODUCT_W-1:0] product_2;
  logic                        negative_2;
  logic        [          7:0] exponent_2;
  logic                        no_offset_2;
  addr_mode_e                  mode_2;
  logic                        face_2;
  logic        [   SIZE_W-1:0] size_2;
  logic                        linear_2;

  always_ff @(posedge clk) begin
    if (advance[1]) begin
      product_2 <= (PRODUCT_W'(part_high_1) << HALF_MANT_W) + PRODUCT_W'(part_low_1);
      reduced_2 <= reduce(fix_1, mode_1, face_1);
      negative_2 <= negative_1;
      exponent_2 <= exponent_1;
      no_offset_2 <= no_offset_1;
      mode_2 <= mode_1;
      face_2 <= face_1;
      size_2 <= size_1;
      linear_2 <= linear_1;
    end
  end

  // Stage 3: probe offset in fixed point, modular for wrap and mirror, saturated for clamp
  logic signed [ FIX_W-1:0] reduced_3;
  logic        [      24:0] offset_mod_3;
  logic signed [ OFS_W-1:0] offset_sat_3;
  addr_mode_e               mode_3;
  logic                     face_3;
  logic        [SIZE_W-1:0] size_3;
  logic                     linear_3;

  always_ff @(posedge clk) begin
    logic [           7:0] shift;
    logic [PRODUCT_W+27:0] wide;
    logic [ PRODUCT_W-1:0] narrow;
    logic [ PRODUCT_W-1:0] mask;
    logic [          24:0] low;
    logic [          26:0] magnitude;
    logic                  sticky;
    logic                  big;
    if (advance[2]) begin
      sticky = 1'b0;
      if (exponent_2 >= EXP_STEP_ONE) begin
        shift = exponent_2 - EXP_STEP_ONE;
        wide = (PRODUCT_W + 28)'(product_2) << shift;
        low = product_2[24:0] << shift;
        magnitude = wide[26:0];
        big = (shift >= 8'd28) || (|wide[PRODUCT_W+27:27]);
      end else begin
        shift = EXP_STEP_ONE - exponent_2;
        narrow = product_2 >> shift;
        low = narrow[24:0];
        magnitude = narrow[26:0];
        big = |narrow[PRODUCT_W-1:27];
        mask = (PRODUCT_W'(1) << shift) - PRODUCT_W'(1);
        sticky = |(product_2 & mask);
      end

      if (no_offset_2) begin
        offset_mod_3 <= '0;
        offset_sat_3 <= '0;
      end else begin
        offset_mod_3 <= negative_2 ? -(low + 25'(sticky)) : low;
        if (big) begin
          offset_sat_3 <= negative_2 ? -OFS_LIMIT : OFS_LIMIT;
        end else begin
          offset_sat_3 <= negative_2 ? -(OFS_W'(magnitude) + OFS_W'(sticky)) : OFS_W'(magnitude);
        end
      end
      reduced_3 <= reduced_2;
      mode_3 <= mode_2;
      face_3 <= face_2;
      size_3 <= size_2;
      linear_3 <= linear_2;
    end
  end

  // Stage 4: probe coordinate reduced again
  logic signed [ FIX_W-1:0] probe_4;
  logic        [SIZE_W-1:0] size_4;
  logic                     linear_4;
  addr_mode_e               mode_4;
  logic                     face_4;

  always_ff @(posedge clk) begin
    logic        [     24:0] modular;
    logic signed [OFS_W-1:0] sum;
    if (advance[3]) begin
      modular = reduced_3[24:0] + offset_mod_3;
      sum = OFS_W'(reduced_3) + offset_sat_3;
      if (face_3) begin
        if (sum < 0) begin
          probe_4 <= '0;
        end else if (sum > OFS_W'(FACE_HIGH)) begin
          probe_4 <= FACE_HIGH;
        end else begin
          probe_4 <= FIX_W'(sum);
        end
      end else if (mode_3 == ADDR_WRAP) begin
        probe_4 <= FIX_W'({1'b0, modular[23:0]});
      end else if (mode_3 == ADDR_MIRROR) begin
        probe_4 <= FIX_W'(modular);
      end else if (sum < OFS_W'(CLAMP_LOW)) begin
        probe_4 <= CLAMP_LOW;
      end else if (sum > OFS_W'(CLAMP_HIGH)) begin
        probe_4 <= CLAMP_HIGH;
      end else begin
        probe_4 <= FIX_W'(sum);
      end
      size_4   <= size_3;
      linear_4 <= linear_3;
      mode_4   <= mode_3;
      face_4   <= face_3;
    end
  end

  // Stage 5: scale to texels, two partial products
  logic        [    SPLIT_W+SIZE_W-1:0] low_5;
  logic signed [FIX_W-SPLIT_W+SIZE_W:0] high_5;
  logic        [            SIZE_W-1:0] size_5;
  logic                                 linear_5;
  addr_mode_e                           mode_5;
  logic                                 face_5;

  always_ff @(posedge clk) begin
    if (advance[4]) begin
      low_5 <= (SPLIT_W + SIZE_W)'(probe_4[SPLIT_W-1:0]) * (SPLIT_W + SIZE_W)'(size_4);
      high_5 <= $signed(probe_4[FIX_W-1:SPLIT_W]) * $signed({1'b0, size_4});
      size_5 <= size_4;
      linear_5 <= linear_4;
      mode_5 <= mode_4;
      face_5 <= face_4;
    end
  end

  // Stage 6: texel position with 8 sub-texel bits, shifted by half a texel for linear
  logic signed [   INDEX_W-1:0] index_6;
  logic        [SUBTEXEL_W-1:0] frac_6;
  logic        [    SIZE_W-1:0] size_6;
  addr_mode_e                   mode_6;
  logic                         face_6;

  always_ff @(posedge clk) begin
    logic signed [SCALED_W-1:0] scaled;
    logic signed [SCALED_W-1:0] half;
    if (advance[5]) begin
      half   = linear_5 ? (SCALED_W'(1) <<< (FIX_FRAC_W - 1)) : '0;
      scaled = (SCALED_W'(high_5) <<< SPLIT_W) + SCALED_W'(low_5) - half;
      index_6 <= INDEX_W'(scaled >>> FIX_FRAC_W);
      frac_6  <= linear_5 ? scaled[FIX_FRAC_W-1-:SUBTEXEL_W] : '0;
      size_6  <= size_5;
      mode_6  <= mode_5;
      face_6  <= face_5;
    end
  end

  // Stage 7: indices mapped by the address mode
  always_ff @(posedge clk) begin
    if (advance[6]) begin
      {foot.high0, foot.outside0, foot.index0} <= map_index(index_6, mode_6, face_6, size_6);
      {foot.high1, foot.outside1, foot.index1} <= map_index(
          index_6 + INDEX_W'(1), mode_6, face_6, size_6
      );
      foot.frac <= frac_6;
    end
  end
endmodule
