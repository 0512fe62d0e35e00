// Footprint and line addresses of a pass. Texels one past a cube face edge are first moved
// to the neighbouring face, and a texel past two edges becomes a corner texel that the
// filter builds from the other three. Each texel is then placed in its tile, given the tag
// bank of its line and the data bank, word and half of its bytes, and the line virtual
// address is formed in 128-byte units.
module abt_addr_foot
  import abt_pkg::*;
  import abt_addr_pkg::*;
(
    input  logic                           clk,
    input  logic        [FOOT_ENABLES-1:0] advance,
    input  pass_mark_t                     mark,
    input  pass_info_t                     info,
    input  tile_shape_t                    shape,
    input  logic                           cube,
    input  logic        [ LEVEL_OFS_W-1:0] layer_stride,
    input  lane_line_t  [       LANES-1:0] line,
    input  axis_foot_t  [       LANES-1:0] foot_s,
    input  axis_foot_t  [       LANES-1:0] foot_t,
    output pass_foot_t                     pass
);
  localparam int unsigned IN_TILE_W = 4;
  localparam int unsigned STAGE_ENABLES = LANES + 1;
  localparam int unsigned CUBE_FACES = 6;
  localparam int unsigned FACE_OFS_W = LEVEL_OFS_W + FACE_W;

  typedef enum logic [1:0] {
    EDGE_LEFT   = 2'd0,
    EDGE_RIGHT  = 2'd1,
    EDGE_TOP    = 2'd2,
    EDGE_BOTTOM = 2'd3
  } edge_e;

  // Index on the neighbouring face: 0, W - 1, the kept index k, or W - 1 - k
  typedef enum logic [1:0] {
    POS_ZERO = 2'd0,
    POS_LAST = 2'd1,
    POS_KEEP = 2'd2,
    POS_FLIP = 2'd3
  } seam_pos_e;

  typedef struct packed {
    logic [FACE_W-1:0] face;
    seam_pos_e         column;
    seam_pos_e         row;
  } seam_t;

  typedef struct packed {
    logic [DIM_W-1:0]  column;
    logic [DIM_W-1:0]  row;
    logic              valid;
    logic              border;
    logic              corner;
    logic [FACE_W-1:0] face;
  } seam_texel_t;

  typedef struct packed {
    logic [TILE_W-1:0]    column;
    logic [IN_TILE_W-1:0] offset;
  } tile_pos_t;

  // Cube seam table, faces in layer order +X, -X, +Y, -Y, +Z, -Z
  function automatic seam_t seam(logic [FACE_W-1:0] face, edge_e side);
    seam_t              entry;
    logic  [FACE_W+1:0] key;
    key = {face, side};
    unique case (key)
      {3'd0, EDGE_LEFT} :   entry = '{face: 3'd4, column: POS_LAST, row: POS_KEEP};
      {3'd0, EDGE_RIGHT} :  entry = '{face: 3'd5, column: POS_ZERO, row: POS_KEEP};
      {3'd0, EDGE_TOP} :    entry = '{face: 3'd2, column: POS_LAST, row: POS_FLIP};
      {3'd0, EDGE_BOTTOM} : entry = '{face: 3'd3, column: POS_LAST, row: POS_KEEP};
      {3'd1, EDGE_LEFT} :   entry = '{face: 3'd5, column: POS_LAST, row: POS_KEEP};
      {3'd1, EDGE_RIGHT} :  entry = '{face: 3'd4, column: POS_ZERO, row: POS_KEEP};
      {3'd1, EDGE_TOP} :    entry = '{face: 3'd2, column: POS_ZERO, row: POS_KEEP};
      {3'd1, EDGE_BOTTOM} : entry = '{face: 3'd3, column: POS_ZERO, row: POS_FLIP};
      {3'd2, EDGE_LEFT} :   entry = '{face: 3'd1, column: POS_KEEP, row: POS_ZERO};
      {3'd2, EDGE_RIGHT} :  entry = '{face: 3'd0, column: POS_FLIP, row: POS_ZERO};
      {3'd2, EDGE_TOP} :    entry = '{face: 3'd5, column: POS_FLIP, row: POS_ZERO};
      {3'd2, EDGE_BOTTOM} : entry = '{face: 3'd4, column: POS_KEEP, row: POS_ZERO};
      {3'd3, EDGE_LEFT} :   entry = '{face: 3'd1, column: POS_FLIP, row: POS_LAST};
      {3'd3, EDGE_RIGHT} :  entry = '{face: 3'd0, column: POS_KEEP, row: POS_LAST};
      {3'd3, EDGE_TOP} :    entry = '{face: 3'd4, column: POS_KEEP, row: POS_LAST};
      {3'd3, EDGE_BOTTOM} : entry = '{face: 3'd5, column: POS_FLIP, row: POS_LAST};
      {3'd4, EDGE_LEFT} :   entry = '{face: 3'd1, column: POS_LAST, row: POS_KEEP};
      {3'd4, EDGE_RIGHT} :  entry = '{face: 3'd0, column: POS_ZERO, row: POS_KEEP};
      {3'd4, EDGE_TOP} :    entry = '{face: 3'd2, column: POS_KEEP, row: POS_LAST};
      {3'd4, EDGE_BOTTOM} : entry = '{face: 3'd3, column: POS_KEEP, row: POS_ZERO};
      {3'd5, EDGE_LEFT} :   entry = '{face: 3'd0, column: POS_LAST, row: POS_KEEP};
      {3'd5, EDGE_RIGHT} :  entry = '{face: 3'd1, column: POS_ZERO, row: POS_KEEP};
      {3'd5, EDGE_TOP} :    entry = '{face: 3'd2, column: POS_FLIP, row: POS_ZERO};
      {3'd5, EDGE_BOTTOM} : entry = '{face: 3'd3, column: POS_FLIP, row: POS_LAST};
      default:              entry = '{face: face, column: POS_KEEP, row: POS_KEEP};
    endcase
    return entry;
  endfunction

  function automatic logic [DIM_W-1:0] seam_index(seam_pos_e pos, logic [DIM_W-1:0] keep,
                                                  logic [DIM_W-1:0] last);
    unique case (pos)
      POS_ZERO: return '0;
      POS_LAST: return last;
      POS_KEEP: return keep;
      default:  return last - keep;
    endcase
  endfunction

  // Split a texel index into tile and position in the tile
  function automatic tile_pos_t tile_pos(logic [DIM_W-1:0] index, logic [SHIFT_W-1:0] shift);
    tile_pos_t                 pos;
    logic      [IN_TILE_W-1:0] mask;
    mask = (IN_TILE_W'(1) << shift) - IN_TILE_W'(1);
    pos.column = TILE_W'(index >> shift);
    pos.offset = index[IN_TILE_W-1:0] & mask;
    return pos;
  endfunction

  // Data store position of a texel from its place in the tile
  function automatic texel_ref_t place(tile_kind_e kind, logic [IN_TILE_W-1:0] x,
                                       logic [IN_TILE_W-1:0] y);
    texel_ref_t ref_out;
    ref_out = '0;
    unique case (kind)
      TILE_TEXEL64: begin
        ref_out.bank = {y[1:0], x[1]};
        ref_out.word = x[0];
      end
      TILE_BLOCK8: begin
        ref_out.bank = {y[3:2], x[3]};
        ref_out.word = x[2];
        ref_out.block_texel = {y[1:0], x[1:0]};
      end
      TILE_BLOCK16: begin
        ref_out.bank = {y[2], x[3:2]};
        ref_out.block_texel = {y[1:0], x[1:0]};
      end
      default: begin
        ref_out.bank = {y[1:0], x[2]};
        ref_out.word = x[1];
        ref_out.half = x[0];
      end
    endcase
    return ref_out;
  endfunction

  // Stage 0: seams, borders and corners
  pass_mark_t                                        mark_0;
  pass_info_t                                        info_0;
  tile_shape_t                                       shape_0;
  logic                                              cube_0;
  logic        [     CUBE_FACES-1:0][FACE_OFS_W-1:0] face_base_0;
  lane_line_t  [          LANES-1:0]                 line_0;
  seam_texel_t [TEXELS_PER_PASS-1:0]                 texel_0;

  always_ff @(posedge clk) begin
    pass_info_t              weighted;
    seam_texel_t             mapped;
    seam_t                   entry;
    logic        [DIM_W-1:0] index_x;
    logic        [DIM_W-1:0] index_y;
    logic                    out_x;
    logic                    out_y;
    logic                    high_x;
    logic                    high_y;
    int unsigned             k;
    begin
      if (advance[0]) begin
        mark_0  <= mark;
        shape_0 <= shape;
        cube_0  <= cube;
        for (int f = 0; f < CUBE_FACES; f++) begin
          face_base_0[f] <= FACE_OFS_W'(f) * FACE_OFS_W'(layer_stride);
        end
        line_0 <= line;
      end
      weighted = info;
      for (int l = 0; l < LANES; l++) begin
        weighted.weight[l].alpha = info.weight[l].active ? foot_s[l].frac : '0;
        weighted.weight[l].beta  = info.weight[l].active ? foot_t[l].frac : '0;

        // Texel 0 is (i0, j0), then (i1, j0), (i0, j1) and (i1, j1); nearest uses texel 0
        for (int c = 0; c < TEXELS_PER_LANE; c++) begin
          k = l * TEXELS_PER_LANE + c;
          index_x = (c % 2 == 0) ? foot_s[l].index0 : foot_s[l].index1;
          out_x = (c % 2 == 0) ? foot_s[l].outside0 : foot_s[l].outside1;
          high_x = (c % 2 == 0) ? foot_s[l].high0 : foot_s[l].high1;
          index_y = (c / 2 == 0) ? foot_t[l].index0 : foot_t[l].index1;
          out_y = (c / 2 == 0) ? foot_t[l].outside0 : foot_t[l].outside1;
          high_y = (c / 2 == 0) ? foot_t[l].high0 : foot_t[l].high1;

          mapped = '0;
          mapped.valid = info.weight[l].active && (info.weight[l].linear || (c == 0));
          mapped.column = index_x;
          mapped.row = index_y;
          mapped.face = line[l].face;
          if (!cube) begin
            mapped.border = out_x || out_y;
          end else if (out_x && out_y) begin
            mapped.corner = 1'b1;
          end else if (out_x || out_y) begin
            if (out_x) begin
              entry = seam(line[l].face, high_x ? EDGE_RIGHT : EDGE_LEFT);
              mapped.column = seam_index(entry.column, index_y, line[l].last);
              mapped.row = seam_index(entry.row, index_y, line[l].last);
            end else begin
              entry = seam(line[l].face, high_y ? EDGE_BOTTOM : EDGE_TOP);
              mapped.column = seam_index(entry.column, index_x, line[l].last);
              mapped.row = seam_index(entry.row, index_x, line[l].last);
            end
            mapped.face = entry.face;
          end
          if (advance[1+l]) begin
            texel_0[k] <= mapped;
          end
        end
      end
      if (advance[0]) begin
        info_0 <= weighted;
      end
    end
  end

  // Stage 1: tiles, row products, face bases and texel places. A cube lane's base leaves
  // out its face, which every texel adds back from its own face.
  pass_mark_t                                       mark_1;
  pass_info_t                                       info_1;
  logic       [TEXELS_PER_PASS-1:0][ LINE_VA_W-1:0] base_1;
  logic       [TEXELS_PER_PASS-1:0][TILE_ROW_W-1:0] row_1;
  logic       [TEXELS_PER_PASS-1:0][FACE_OFS_W-1:0] face_1;
  texel_ref_t [TEXELS_PER_PASS-1:0]                 texel_1;

  always_ff @(posedge clk) begin
    tile_pos_t   pos_x;
    tile_pos_t   pos_y;
    texel_ref_t  placed;
    int unsigned k;
    begin
      if (advance[STAGE_ENABLES]) begin
        mark_1 <= mark_0;
        info_1 <= info_0;
      end
      for (int l = 0; l < LANES; l++) begin
        for (int c = 0; c < TEXELS_PER_LANE; c++) begin
          k = l * TEXELS_PER_LANE + c;
          pos_x = tile_pos(texel_0[k].column, shape_0.shift_x);
          pos_y = tile_pos(texel_0[k].row, shape_0.shift_y);
          if (advance[STAGE_ENABLES+1+l]) begin
            base_1[k] <= line_0[l].lane_base + LINE_VA_W'(pos_x.column);
            row_1[k]  <= TILE_ROW_W'(pos_y.column) * TILE_ROW_W'(line_0[l].tiles_x);
            face_1[k] <= cube_0 ? face_base_0[texel_0[k].face] : '0;
          end

          // Border and corner texels need no line
          placed = '0;
          if (texel_0[k].valid) begin
            if (texel_0[k].border || texel_0[k].corner) begin
              placed.border = texel_0[k].border;
              placed.corner = texel_0[k].corner;
            end else begin
              placed = place(shape_0.kind, pos_x.offset, pos_y.offset);
              placed.line = {pos_y.column[0], pos_x.column[0]};
            end
            placed.valid = 1'b1;
          end
          if (advance[STAGE_ENABLES+1+l]) begin
            texel_1[k] <= placed;
          end
        end
      end
    end
  end

  // Stage 2: line addresses
  always_ff @(posedge clk) begin
    int unsigned k;
    if (advance[2*STAGE_ENABLES]) begin
      pass.mark <= mark_1;
      pass.info <= info_1;
    end
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < TEXELS_PER_LANE; c++) begin
        k = l * TEXELS_PER_LANE + c;
        if (advance[2*STAGE_ENABLES+1+l]) begin
          pass.texel[k] <= texel_1[k];
          pass.texel_va[k] <= base_1[k] + LINE_VA_W'(row_1[k]) + LINE_VA_W'(face_1[k]);
        end
      end
    end
  end
endmodule
