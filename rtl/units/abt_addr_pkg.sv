// Types and tile shapes shared by the addressing submodules
package abt_addr_pkg;
  import abt_pkg::*;
  import abt_addr_tables_pkg::*;

  // Reduced coordinate: signed, 24 fraction bits, range [-2, 3]
  localparam int unsigned FIX_W = 27;
  localparam int unsigned FIX_FRAC_W = COORD_FRAC_W;
  localparam int unsigned SIZE_W = DIM_W + 1;
  localparam int unsigned TILE_W = 12;
  localparam int unsigned TILES_W = 13;
  localparam int unsigned TILE_ROW_W = 24;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned TEXELS_PER_LANE = 4;
  localparam int unsigned COORD_STAGES = 7;
  localparam int unsigned FOOT_STAGES = 3;

  // Copies of the stall enable: every footprint stage takes one for its pass fields
  // and one per lane
  localparam int unsigned FOOT_ENABLES = FOOT_STAGES * (LANES + 1);

  // Texel position within a tile decides the data bank layout
  typedef enum logic [1:0] {
    TILE_TEXEL32 = 2'd0,
    TILE_TEXEL64 = 2'd1,
    TILE_BLOCK8  = 2'd2,
    TILE_BLOCK16 = 2'd3
  } tile_kind_e;

  typedef struct packed {
    tile_kind_e         kind;
    logic [SHIFT_W-1:0] shift_x;
    logic [SHIFT_W-1:0] shift_y;
  } tile_shape_t;

  // Tile size in texels as log2 per format
  function automatic tile_shape_t tile_shape(format_e format);
    tile_shape_t shape;
    unique case (format)
      FMT_RGBA16F: shape = '{kind: TILE_TEXEL64, shift_x: 3'd2, shift_y: 3'd2};
      FMT_BC1, FMT_BC4: shape = '{kind: TILE_BLOCK8, shift_x: 3'd4, shift_y: 3'd4};
      FMT_BC2, FMT_BC3, FMT_BC5, FMT_BC6H_UF16, FMT_BC6H_SF16, FMT_BC7: begin
        shape = '{kind: TILE_BLOCK16, shift_x: 3'd4, shift_y: 3'd3};
      end
      default: shape = '{kind: TILE_TEXEL32, shift_x: 3'd3, shift_y: 3'd2};
    endcase
    return shape;
  endfunction

  // One lane of a pass as the sequencer issues it
  typedef struct packed {
    logic [FP32_W-1:0]      s;
    logic [FP32_W-1:0]      t;
    logic [FP32_W-1:0]      step_s;
    logic [FP32_W-1:0]      step_t;
    logic [PROBE_POS_W-1:0] probe_pos;
    logic [SIZE_W-1:0]      width;
    logic [SIZE_W-1:0]      height;
    logic [LAYER_W-1:0]     layer;
    logic [LEVEL_OFS_W-1:0] level_offset;
  } lane_pass_t;

  typedef struct packed {
    pass_mark_t             mark;
    pass_info_t             info;
    logic [LINE_VA_W-1:0]   base_line;
    logic [LEVEL_OFS_W-1:0] layer_stride;
    logic                   cube;
    addr_mode_e             mode_u;
    addr_mode_e             mode_v;
    lane_pass_t [LANES-1:0] lane;
  } pass_token_t;

  // The sequencer takes one copy of the stall enable for its counters and one per group
  // of token bits
  localparam int unsigned TOKEN_GROUP_W = 256;
  localparam int unsigned TOKEN_GROUPS = ($bits(pass_token_t) + TOKEN_GROUP_W - 1) / TOKEN_GROUP_W;
  localparam int unsigned SEQ_ENABLES = 1 + TOKEN_GROUPS;

  localparam int unsigned FACE_W = 3;

  // Per lane address inputs of the footprint unit; face and last index serve cube seams
  typedef struct packed {
    logic [LINE_VA_W-1:0] lane_base;
    logic [TILES_W-1:0]   tiles_x;
    logic [FACE_W-1:0]    face;
    logic [DIM_W-1:0]     last;
  } lane_line_t;

  // One axis of a lane footprint after the address mode. Outside is a border texel, or on
  // a cube face an index of -1 (high clear) or W (high set).
  typedef struct packed {
    logic [DIM_W-1:0]      index0;
    logic [DIM_W-1:0]      index1;
    logic                  outside0;
    logic                  outside1;
    logic                  high0;
    logic                  high1;
    logic [SUBTEXEL_W-1:0] frac;
  } axis_foot_t;

  // A pass with every texel placed, before the sub-pass split
  typedef struct packed {
    pass_mark_t                                mark;
    pass_info_t                                info;
    logic [TEXELS_PER_PASS-1:0][LINE_VA_W-1:0] texel_va;
    texel_ref_t [TEXELS_PER_PASS-1:0]          texel;
  } pass_foot_t;

  // The splitter loads its pass in groups of bits, one copy of its load enable each
  localparam int unsigned SPLIT_GROUP_W = 192;
  localparam int unsigned SPLIT_GROUPS = ($bits(pass_foot_t) + SPLIT_GROUP_W - 1) / SPLIT_GROUP_W;

endpackage
