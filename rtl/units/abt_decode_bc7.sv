// One BC7 texel per clock, decoded from its whole block. The first stage finds
// the mode, looks up the texel's subset and anchors, and extracts that subset's
// endpoints and the texel's index weights at the bit positions of the mode. The
// second stage interpolates and rotates the channels, and the third holds the
// result for decode, so that every format spends the same stages here.
module abt_decode_bc7
  import abt_pkg::*;
  import abt_bptc_tables_pkg::*;
(
    input  logic                     clk,
    input  logic [  BPTC_STAGES-1:0] enable,
    input  logic [      BLOCK_W-1:0] block,
    input  logic [BLOCK_TEXEL_W-1:0] texel,
    output logic [             31:0] rgba
);

  localparam int unsigned CHANNEL_W = 8;
  localparam int unsigned ALPHA = 3;
  localparam int unsigned TEXELS = 16;
  localparam int unsigned MODES = 8;
  localparam int unsigned MODE_W = 3;
  localparam int unsigned SHAPE_W = 6;
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned INDEX_BITS_W = 3;
  localparam int unsigned WEIGHT_W = 7;
  localparam int unsigned ROTATION_W = 2;
  localparam int unsigned POS_W = 8;
  localparam int unsigned WINDOW_W = INDEX_W + 2;
  localparam int unsigned SECONDARY_W = 3;
  // An anchor in texel 15 has its window reach 3 bits past the block
  localparam int unsigned PAD_W = 4;

  // Primary index field of each mode, mode 7 first
  localparam logic [MODES-1:0][POS_W-1:0] PRIMARY_START = {
    8'd98, 8'd65, 8'd66, 8'd50, 8'd98, 8'd99, 8'd82, 8'd83
  };
  localparam logic [MODES-1:0][INDEX_BITS_W-1:0] PRIMARY_BITS = {
    3'd2, 3'd4, 3'd2, 3'd2, 3'd2, 3'd2, 3'd3, 3'd3
  };

  // Secondary index field of modes 4 and 5, mode 5 first
  localparam logic [1:0][POS_W-1:0] SECONDARY_START = {8'd97, 8'd81};
  localparam logic [1:0][INDEX_BITS_W-1:0] SECONDARY_BITS = {3'd2, 3'd3};

  typedef logic [CHANNELS-1:0][CHANNEL_W-1:0] color_t;

  typedef struct packed {
    color_t [1:0]          ends;
    logic [WEIGHT_W-1:0]   color_weight;
    logic [WEIGHT_W-1:0]   alpha_weight;
    logic [ROTATION_W-1:0] rotation;
  } texel_fields_t;

  // Endpoint bits, p-bit included, widened to 8 bits by repeating their top bits
  function automatic logic [CHANNEL_W-1:0] widen5(input logic [4:0] value);
    return {value, value[4:2]};
  endfunction

  function automatic logic [CHANNEL_W-1:0] widen6(input logic [5:0] value);
    return {value, value[5:4]};
  endfunction

  function automatic logic [CHANNEL_W-1:0] widen7(input logic [6:0] value);
    return {value, value[6]};
  endfunction

  // Base of the primary window of texel n, for indices of `bits` bits from
  // `start` with texel 0 one bit short. The window starts two bits low, so it
  // also holds the index when anchors of subsets 1 and 2 come before the texel.
  function automatic logic [POS_W-1:0] primary_base(input logic [POS_W-1:0] start,
                                                    input logic [INDEX_BITS_W-1:0] bits,
                                                    input logic [BLOCK_TEXEL_W-1:0] n);
    return start - POS_W'(2) + POS_W'(bits) * POS_W'(n) - POS_W'(n != '0);
  endfunction

  // The secondary set has its only anchor in texel 0
  function automatic logic [POS_W-1:0] secondary_base(input logic [POS_W-1:0] start,
                                                      input logic [INDEX_BITS_W-1:0] bits,
                                                      input logic [BLOCK_TEXEL_W-1:0] n);
    return start + POS_W'(bits) * POS_W'(n) - POS_W'(n != '0);
  endfunction

  // Index bits in use; an anchor index has its top bit implied as 0
  function automatic logic [INDEX_W-1:0] index_mask(input logic [INDEX_BITS_W-1:0] bits,
                                                    input logic anchor);
    case (bits)
      3'd2: return anchor ? 4'b0001 : 4'b0011;
      3'd3: return anchor ? 4'b0011 : 4'b0111;
      default: return anchor ? 4'b0111 : 4'b1111;
    endcase
  endfunction

  // ((64 - w) * low + w * high + 32) >> 6, with one product
  localparam int unsigned SCALED_W = CHANNEL_W + WEIGHT_W + 2;
  localparam logic signed [SCALED_W-1:0] HALF = SCALED_W'(32);

  function automatic logic [CHANNEL_W-1:0] interpolate(input logic [CHANNEL_W-1:0] low,
                                                       input logic [CHANNEL_W-1:0] high,
                                                       input logic [WEIGHT_W-1:0] weight);
    logic signed [ CHANNEL_W:0] difference;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the shifted sum is kept
    logic signed [SCALED_W-1:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */
    difference = $signed({1'b0, high}) - $signed({1'b0, low});
    scaled = difference * $signed({1'b0, weight}) + HALF;
    // low + (scaled >> 6) lies in 0..255, so the sum may wrap at 8 bits
    return low + scaled[CHANNEL_W+5:6];
  endfunction

  // Mode
  logic [MODE_W-1:0] mode;
  logic              reserved;

  always_comb begin
    reserved = 1'b0;
    unique casez (block[7:0])
      8'b???????1: mode = 3'd0;
      8'b??????10: mode = 3'd1;
      8'b?????100: mode = 3'd2;
      8'b????1000: mode = 3'd3;
      8'b???10000: mode = 3'd4;
      8'b??100000: mode = 3'd5;
      8'b?1000000: mode = 3'd6;
      8'b10000000: mode = 3'd7;
      default: begin
        mode = 3'd0;
        reserved = 1'b1;
      end
    endcase
  end

  // Partition
  logic [1:0] subsets;
  logic [SHAPE_W-1:0] shape;
  logic [1:0] subset;
  logic [BLOCK_TEXEL_W-1:0] second_anchor;
  logic [BLOCK_TEXEL_W-1:0] third_anchor;
  logic at_anchor;
  logic [1:0] anchors_before;

  always_comb begin
    unique case (mode)
      3'd0: begin
        subsets = 2'd3;
        shape   = {2'b00, block[4:1]};
      end
      3'd1: begin
        subsets = 2'd2;
        shape   = block[7:2];
      end
      3'd2: begin
        subsets = 2'd3;
        shape   = block[8:3];
      end
      3'd3: begin
        subsets = 2'd2;
        shape   = block[9:4];
      end
      3'd7: begin
        subsets = 2'd2;
        shape   = block[13:8];
      end
      default: begin
        subsets = 2'd1;
        shape   = '0;
      end
    endcase
  end

  assign subset = partition_subset(subsets, shape, texel);
  assign second_anchor = anchor_texel(subsets, shape, 2'd1);
  assign third_anchor = anchor_texel(subsets, shape, 2'd2);

  // Anchors of subsets 1 and 2 ahead of this texel each take one bit out of its position
  always_comb begin
    at_anchor = (texel == '0);
    anchors_before = 2'd0;
    if (subsets != 2'd1) begin
      at_anchor = at_anchor || (texel == second_anchor);
      anchors_before = 2'(second_anchor < texel);
    end
    if (subsets == 2'd3) begin
      at_anchor = at_anchor || (texel == third_anchor);
      anchors_before = anchors_before + 2'(third_anchor < texel);
    end
  end

  // Index windows of every texel at the fixed positions of each mode
  logic [BLOCK_W+PAD_W-1:0] padded;
  logic [MODES-1:0][TEXELS-1:0][WINDOW_W-1:0] primary_windows;
  logic [1:0][TEXELS-1:0][SECONDARY_W-1:0] secondary_windows;

  assign padded = {PAD_W'(0), block};

  always_comb begin
    for (int n = 0; n < TEXELS; n++) begin
      for (int m = 0; m < MODES; m++) begin
        primary_windows[m][n] =
            padded[primary_base(PRIMARY_START[m], PRIMARY_BITS[m], 4'(n))+:WINDOW_W];
      end
      for (int m = 0; m < 2; m++) begin
        secondary_windows[m][n] =
            padded[secondary_base(SECONDARY_START[m], SECONDARY_BITS[m], 4'(n))+:SECONDARY_W];
      end
    end
  end

  // The window is picked before the anchor count is known and trimmed after it
  logic [INDEX_BITS_W-1:0] primary_bits;
  logic [WINDOW_W-1:0] primary_window;
  logic [2:0] window_offset;
  logic [INDEX_W-1:0] primary;
  logic mode_5;
  logic [INDEX_BITS_W-1:0] secondary_bits;
  logic [INDEX_W-1:0] secondary;

  assign primary_bits = PRIMARY_BITS[mode];
  assign primary_window = primary_windows[mode][texel];
  assign window_offset = 3'd2 - 3'(anchors_before);
  assign primary = primary_window[window_offset+:INDEX_W] & index_mask(primary_bits, at_anchor);

  assign mode_5 = (mode == 3'd5);
  assign secondary_bits = SECONDARY_BITS[mode_5];
  assign secondary = INDEX_W'(secondary_windows[mode_5][texel]) & index_mask(
      secondary_bits, texel == '0
  );

  // Endpoints of the texel's subset and the weights it uses
  logic [INDEX_W-1:0] color_index;
  logic [INDEX_BITS_W-1:0] color_bits;
  logic [INDEX_W-1:0] alpha_index;
  logic [INDEX_BITS_W-1:0] alpha_bits;
  texel_fields_t fields;

  always_comb begin
    // Modes 0 to 3 are opaque
    fields = '0;
    fields.ends = '1;
    for (int e = 0; e < 2; e++) begin
      unique case (mode)
        // 3 subsets, RGB 4 bits, p-bit per endpoint
        3'd0: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = widen5({block[5+4*(6*c+2*subset+e)+:4], block[77+2*subset+e]});
          end
        end
        // 2 subsets, RGB 6 bits, p-bit per subset
        3'd1: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = widen7({block[8+6*(4*c+2*subset+e)+:6], block[80+int'(subset)]});
          end
        end
        // 3 subsets, RGB 5 bits
        3'd2: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = widen5(block[9+5*(6*c+2*subset+e)+:5]);
          end
        end
        // 2 subsets, RGB 7 bits, p-bit per endpoint
        3'd3: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = {block[10+7*(4*c+2*subset+e)+:7], block[94+2*subset+e]};
          end
        end
        // RGB 5 bits, A 6 bits
        3'd4: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = widen5(block[8+5*(2*c+e)+:5]);
          end
          fields.ends[e][ALPHA] = widen6(block[38+6*e+:6]);
        end
        // RGB 7 bits, A 8 bits
        3'd5: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = widen7(block[8+7*(2*c+e)+:7]);
          end
          fields.ends[e][ALPHA] = block[50+8*e+:8];
        end
        // RGBA 7 bits, p-bit per endpoint
        3'd6: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = {block[7+7*(2*c+e)+:7], block[63+e]};
          end
          fields.ends[e][ALPHA] = {block[49+7*e+:7], block[63+e]};
        end
        // Mode 7: 2 subsets, RGBA 5 bits, p-bit per endpoint
        default: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = widen6({block[14+5*(4*c+2*subset+e)+:5], block[94+2*subset+e]});
          end
          fields.ends[e][ALPHA] = widen6({block[74+5*(2*subset+e)+:5], block[94+2*subset+e]});
        end
      endcase
    end

    // Rotation and the second index set
    color_index = primary;
    color_bits  = primary_bits;
    alpha_index = primary;
    alpha_bits  = primary_bits;
    unique case (mode)
      3'd4: begin
        fields.rotation = block[6:5];
        if (block[7]) begin
          color_index = secondary;
          color_bits  = secondary_bits;
        end else begin
          alpha_index = secondary;
          alpha_bits  = secondary_bits;
        end
      end
      3'd5: begin
        fields.rotation = block[7:6];
        alpha_index = secondary;
        alpha_bits = secondary_bits;
      end
      default: ;
    endcase
    fields.color_weight = index_weight(color_bits, color_index);
    fields.alpha_weight = index_weight(alpha_bits, alpha_index);

    if (reserved) begin
      fields.ends = '0;
    end
  end

  // Stage 1
  texel_fields_t fields_q;

  always_ff @(posedge clk) begin
    if (enable[0]) begin
      fields_q <= fields;
    end
  end

  // Interpolation and rotation
  color_t interpolated;
  color_t rotated;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      interpolated[c] = interpolate(
        fields_q.ends[0][c],
        fields_q.ends[1][c],
        (c == ALPHA) ? fields_q.alpha_weight : fields_q.color_weight
      );
    end
    rotated = interpolated;
    unique case (fields_q.rotation)
      2'd1: begin
        rotated[0] = interpolated[ALPHA];
        rotated[ALPHA] = interpolated[0];
      end
      2'd2: begin
        rotated[1] = interpolated[ALPHA];
        rotated[ALPHA] = interpolated[1];
      end
      2'd3: begin
        rotated[2] = interpolated[ALPHA];
        rotated[ALPHA] = interpolated[2];
      end
      default: ;
    endcase
  end

  // Stages 2 and 3
  color_t rotated_q;
  color_t held_q;

  always_ff @(posedge clk) begin
    if (enable[1]) begin
      rotated_q <= rotated;
    end
    if (enable[2]) begin
      held_q <= rotated_q;
    end
  end

  assign rgba = held_q;

endmodule
