// Level table of a descriptor fill: offset of every level and the layer stride
// in 128-byte lines, one level every three cycles
module abt_dsc_level
  import abt_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       start,
    input  format_e                                    format,
    input  logic    [      DIM_W-1:0]                  width_m1,
    input  logic    [      DIM_W-1:0]                  height_m1,
    input  logic    [    LEVEL_W-1:0]                  levels_m1,
    output logic                                       done,
    output logic    [ MAX_LEVELS-1:0][LEVEL_OFS_W-1:0] level_offset,
    output logic    [LEVEL_OFS_W-1:0]                  layer_stride
);

  localparam int unsigned SIZE_W = DIM_W + 1;
  localparam int unsigned TILES_X_W = SIZE_W - 2;
  localparam int unsigned TILES_Y_W = SIZE_W - 1;

  typedef enum logic [1:0] {
    STEP_IDLE  = 2'd0,
    STEP_TILES = 2'd1,
    STEP_SIZE  = 2'd2,
    STEP_SUM   = 2'd3
  } step_e;

  step_e                   step;
  logic  [    LEVEL_W-1:0] level;
  logic  [    LEVEL_W-1:0] last_level;
  logic  [     SIZE_W-1:0] width;
  logic  [     SIZE_W-1:0] height;
  logic  [            2:0] start_w_log2;
  logic  [            2:0] start_h_log2;
  logic  [            2:0] tile_w_log2;
  logic  [            2:0] tile_h_log2;
  logic  [  TILES_X_W-1:0] tiles_x;
  logic  [  TILES_Y_W-1:0] tiles_y;
  logic  [LEVEL_OFS_W-1:0] level_size;
  logic  [LEVEL_OFS_W-1:0] running;

  logic  [     SIZE_W-1:0] level_width;
  logic  [     SIZE_W-1:0] level_height;
  logic  [       SIZE_W:0] padded_width;
  logic  [       SIZE_W:0] padded_height;

  // Tile shape per format, in texels; the format is only valid with start
  always_comb begin
    case (format)
      FMT_RGBA16F: begin
        start_w_log2 = 3'd2;
        start_h_log2 = 3'd2;
      end
      FMT_BC1, FMT_BC4: begin
        start_w_log2 = 3'd4;
        start_h_log2 = 3'd4;
      end
      FMT_BC2, FMT_BC3, FMT_BC5, FMT_BC6H_UF16, FMT_BC6H_SF16, FMT_BC7: begin
        start_w_log2 = 3'd4;
        start_h_log2 = 3'd3;
      end
      default: begin
        start_w_log2 = 3'd3;
        start_h_log2 = 3'd2;
      end
    endcase
  end

  // Tiles of one level; tile sizes are powers of two, so the ceilings are shifts
  always_comb begin
    level_width  = width >> level;
    level_height = height >> level;
    if (level_width == '0) begin
      level_width = SIZE_W'(1);
    end
    if (level_height == '0) begin
      level_height = SIZE_W'(1);
    end
    padded_width  = {1'b0, level_width} + (SIZE_W + 1)'((1 << tile_w_log2) - 1);
    padded_height = {1'b0, level_height} + (SIZE_W + 1)'((1 << tile_h_log2) - 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= STEP_IDLE;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (step)
        STEP_IDLE: begin
          if (start) begin
            step <= STEP_TILES;
          end
        end
        STEP_TILES: step <= STEP_SIZE;
        STEP_SIZE:  step <= STEP_SUM;
        default: begin
          if (level == last_level) begin
            step <= STEP_IDLE;
            done <= 1'b1;
          end else begin
            step <= STEP_TILES;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (step)
      STEP_IDLE: begin
        if (start) begin
          level <= '0;
          last_level <= levels_m1;
          tile_w_log2 <= start_w_log2;
          tile_h_log2 <= start_h_log2;
          width <= SIZE_W'(width_m1) + SIZE_W'(1);
          height <= SIZE_W'(height_m1) + SIZE_W'(1);
          running <= '0;
          level_offset <= '0;
        end
      end
      STEP_TILES: begin
        tiles_x <= TILES_X_W'(padded_width >> tile_w_log2);
        tiles_y <= TILES_Y_W'(padded_height >> tile_h_log2);
      end
      STEP_SIZE: begin
        level_size <= LEVEL_OFS_W'(tiles_x * tiles_y);
      end
      default: begin
        level_offset[level] <= running;
        running <= running + level_size;
        level <= level + LEVEL_W'(1);
      end
    endcase
  end

  assign layer_stride = running;

endmodule
