// One BC7 texel per clock, decoded from its whole block. The first stage finds
// the mode, looks up the texel's subset and anchors, and extracts that subset's
// endpoints and the texel's indices at the bit positions of the mode. The second
// stage interpolates and rotates the channels, and the third holds the result
// for decode, so that every format spends the same stages here.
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
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned INDEX_BITS_W = 3;
  localparam int unsigned WEIGHT_W = 7;
  localparam int unsigned ROTATION_W = 2;
  localparam int unsigned MODE_W = 3;
  localparam int unsigned SHAPE_W = 6;
  localparam int unsigned POS_W = 8;
  // The widest primary window reaches 3 bits past the block for an anchor in texel 15
  localparam int unsigned PAD_W = 4;
  localparam int unsigned WINDOW_W = INDEX_W + 2;
  localparam int unsigned SECONDARY_W = 3;

  typedef logic [CHANNELS-1:0][CHANNEL_W-1:0] color_t;

  typedef struct packed {
    color_t [1:0]            ends;
    logic [INDEX_W-1:0]      color_index;
    logic [INDEX_BITS_W-1:0] color_bits;
    logic [INDEX_W-1:0]      alpha_index;
    logic [INDEX_BITS_W-1:0] alpha_bits;
    logic [ROTATION_W-1:0]   rotation;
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

  // Base of the primary window of texel n: indices of `bits` bits from `start`,
  // texel 0 one bit short, less the two bits the window holds below the index
  function automatic logic [POS_W-1:0] primary_base(input logic [POS_W-1:0] start,
                                                    input logic [POS_W-1:0] bits,
                                                    input logic [BLOCK_TEXEL_W-1:0] n);
    return start - POS_W'(2) + bits * POS_W'(n) - POS_W'(n != '0);
  endfunction

  function automatic logic [POS_W-1:0] secondary_base(input logic [POS_W-1:0] start,
                                                      input logic [POS_W-1:0] bits,
                                                      input logic [BLOCK_TEXEL_W-1:0] n);
    return start + bits * POS_W'(n) - POS_W'(n != '0);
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
  logic [              1:0] subsets;
  logic [      SHAPE_W-1:0] shape;
  logic [              1:0] subset;
  logic [BLOCK_TEXEL_W-1:0] second_anchor;
  logic [BLOCK_TEXEL_W-1:0] third_anchor;
  logic                     at_anchor;
  logic [              1:0] anchors_before;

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

  // Index positions
  logic [        POS_W-1:0] primary_pos;
  logic [ INDEX_BITS_W-1:0] primary_bits;
  logic [        POS_W-1:0] secondary_pos;
  logic [BLOCK_W+PAD_W-1:0] padded;
  logic [     WINDOW_W-1:0] primary_window;
  logic [              2:0] window_offset;
  logic [      INDEX_W-1:0] primary;
  logic [  SECONDARY_W-1:0] secondary;

  always_comb begin
    secondary_pos = '0;
    unique case (mode)
      3'd0: begin
        primary_bits = 3'd3;
        primary_pos  = primary_base(8'd83, 8'd3, texel);
      end
      3'd1: begin
        primary_bits = 3'd3;
        primary_pos  = primary_base(8'd82, 8'd3, texel);
      end
      3'd2: begin
        primary_bits = 3'd2;
        primary_pos  = primary_base(8'd99, 8'd2, texel);
      end
      3'd4: begin
        primary_bits  = 3'd2;
        primary_pos   = primary_base(8'd50, 8'd2, texel);
        secondary_pos = secondary_base(8'd81, 8'd3, texel);
      end
      3'd5: begin
        primary_bits  = 3'd2;
        primary_pos   = primary_base(8'd66, 8'd2, texel);
        secondary_pos = secondary_base(8'd97, 8'd2, texel);
      end
      3'd6: begin
        primary_bits = 3'd4;
        primary_pos  = primary_base(8'd65, 8'd4, texel);
      end
      default: begin
        primary_bits = 3'd2;
        primary_pos  = primary_base(8'd98, 8'd2, texel);
      end
    endcase
  end

  // The window is read before the anchor count is known and trimmed after it
  assign padded = {PAD_W'(0), block};
  assign primary_window = padded[primary_pos+:WINDOW_W];
  assign window_offset = 3'd2 - 3'(anchors_before);
  assign primary = primary_window[window_offset+:INDEX_W] & index_mask(primary_bits, at_anchor);

  // Mode 5 has no third secondary bit, which the mask below drops
  assign secondary = padded[secondary_pos+:SECONDARY_W] & SECONDARY_W'(index_mask(
      (mode == 3'd4) ? 3'd3 : 3'd2, texel == '0
  ));

  // Endpoints of the texel's subset and the indices it uses
  texel_fields_t fields;

  always_comb begin
    fields = '0;
    fields.ends = '1;
    fields.color_index = primary;
    fields.color_bits = primary_bits;
    fields.alpha_index = primary;
    fields.alpha_bits = primary_bits;
    for (int e = 0; e < 2; e++) begin
      unique case (mode)
        3'd0: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = widen5({block[5+4*(6*c+2*subset+e)+:4], block[77+2*subset+e]});
          end
        end
        3'd1: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = widen7({block[8+6*(4*c+2*subset+e)+:6], block[80+int'(subset)]});
          end
        end
        3'd2: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = widen5(block[9+5*(6*c+2*subset+e)+:5]);
          end
        end
        3'd3: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = {block[10+7*(4*c+2*subset+e)+:7], block[94+2*subset+e]};
          end
        end
        3'd4: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = widen5(block[8+5*(2*c+e)+:5]);
          end
          fields.ends[e][ALPHA] = widen6(block[38+6*e+:6]);
        end
        3'd5: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = widen7(block[8+7*(2*c+e)+:7]);
          end
          fields.ends[e][ALPHA] = block[50+8*e+:8];
        end
        3'd6: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = {block[7+7*(2*c+e)+:7], block[63+e]};
          end
          fields.ends[e][ALPHA] = {block[49+7*e+:7], block[63+e]};
        end
        default: begin
          for (int c = 0; c < 3; c++) begin
            fields.ends[e][c] = widen6({block[14+5*(4*c+2*subset+e)+:5], block[94+2*subset+e]});
          end
          fields.ends[e][ALPHA] = widen6({block[74+5*(2*subset+e)+:5], block[94+2*subset+e]});
        end
      endcase
    end

    // Rotation and the second index set
    unique case (mode)
      3'd4: begin
        fields.rotation = block[6:5];
        if (block[7]) begin
          fields.color_index = INDEX_W'(secondary);
          fields.color_bits  = 3'd3;
        end else begin
          fields.alpha_index = INDEX_W'(secondary);
          fields.alpha_bits  = 3'd3;
        end
      end
      3'd5: begin
        fields.rotation = block[7:6];
        fields.alpha_index = INDEX_W'(secondary);
      end
      default: ;
    endcase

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
  logic   [WEIGHT_W-1:0] color_weight;
  logic   [WEIGHT_W-1:0] alpha_weight;
  color_t                interpolated;
  color_t                rotated;

  assign color_weight = index_weight(fields_q.color_bits, fields_q.color_index);
  assign alpha_weight = index_weight(fields_q.alpha_bits, fields_q.alpha_index);

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      interpolated[c] = interpolate(fields_q.ends[0][c], fields_q.ends[1][c],
                                    (c == ALPHA) ? alpha_weight : color_weight);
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
