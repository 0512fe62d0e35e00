// Addressing unit. The sequencer turns each quad into passes, one probe at one level for
// every lane. Eight axis units place the lanes' footprints in their levels while a side
// pipeline forms each lane's layer and level base, the footprint unit gives every texel
// its line and bank, and the splitter sends each pass as one or more sub-passes.
// The pipeline stalls as a whole on the registered ready of the skid buffer before the
// splitter, copied once per register stage and lane so that no copy drives more than a
// few hundred flops. A second skid buffer at the output keeps TAG's ready off the splitter.
module abt_addr
  import abt_pkg::*;
  import abt_addr_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          abt_stream_if.sink   quad_in,
          abt_stream_if.source sub_out
);
  localparam int unsigned STRIDE_HALF_W = LEVEL_OFS_W / 2;
  localparam int unsigned STRIDE_PART_W = LAYER_W + STRIDE_HALF_W;

  // Copies of the stall enable: sequencer, axis units, side stages, footprint stages
  localparam int unsigned AXES = 2 * LANES;
  localparam int unsigned COORD_COPY = SEQ_ENABLES;
  localparam int unsigned SIDE_COPY = COORD_COPY + AXES * COORD_STAGES;
  localparam int unsigned SIDE_LINE_COPY = SIDE_COPY + COORD_STAGES + 1;
  localparam int unsigned FOOT_COPY = SIDE_LINE_COPY + 1;
  localparam int unsigned FOOT_VALID_COPY = FOOT_COPY + FOOT_ENABLES;
  localparam int unsigned COPIES = FOOT_VALID_COPY + 1;
  localparam int unsigned SPLIT_COPIES = SPLIT_GROUPS + 1;

  typedef struct packed {
    pass_mark_t             mark;
    pass_info_t             info;
    tile_shape_t            shape;
    logic                   cube;
    logic [LEVEL_OFS_W-1:0] layer_stride;
    lane_line_t [LANES-1:0] line;
  } side_t;

  logic        [      COPIES-1:0]                    advance;
  logic                                              token_valid;
  pass_token_t                                       token;
  axis_foot_t  [       LANES-1:0]                    foot_s;
  axis_foot_t  [       LANES-1:0]                    foot_t;
  logic        [  COORD_STAGES:1]                    side_valid;
  side_t                                             side           [COORD_STAGES:1];
  logic        [       LANES-1:0][STRIDE_PART_W-1:0] stride_low;
  logic        [       LANES-1:0][STRIDE_PART_W-1:0] stride_high;
  logic        [   FOOT_STAGES:1]                    foot_valid;
  pass_foot_t                                        foot_pass;
  logic                                              split_in_valid;
  logic                                              split_in_ready;
  pass_foot_t                                        split_in_pass;
  logic                                              split_valid;
  logic        [SPLIT_COPIES-1:0]                    split_ready;
  subpass_t                                          split_sub;

  // Pass sequencer
  abt_addr_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .quad_valid(quad_in.valid),
      .quad_ready(quad_in.ready),
      .quad(quad_in.data),
      .advance(advance[SEQ_ENABLES-1:0]),
      .token_valid(token_valid),
      .token(token)
  );

  // Axis units
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    abt_addr_coord u_coord_s (
        .clk(clk),
        .advance(advance[COORD_COPY+2*l*COORD_STAGES+:COORD_STAGES]),
        .coord(token.lane[l].s),
        .step(token.lane[l].step_s),
        .probe_pos(token.lane[l].probe_pos),
        .mode(token.mode_u),
        .cube(token.cube),
        .size(token.lane[l].width),
        .linear(token.info.weight[l].linear),
        .foot(foot_s[l])
    );

    abt_addr_coord u_coord_t (
        .clk(clk),
        .advance(advance[COORD_COPY+(2*l+1)*COORD_STAGES+:COORD_STAGES]),
        .coord(token.lane[l].t),
        .step(token.lane[l].step_t),
        .probe_pos(token.lane[l].probe_pos),
        .mode(token.mode_v),
        .cube(token.cube),
        .size(token.lane[l].height),
        .linear(token.info.weight[l].linear),
        .foot(foot_t[l])
    );
  end

  // Side pipeline: layer times stride in two halves, then the lane base, then delay to the
  // axis units
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_valid <= '0;
    end else if (advance[SIDE_COPY]) begin
      side_valid <= {side_valid[COORD_STAGES-1:1], token_valid};
    end
  end

  always_ff @(posedge clk) begin
    tile_shape_t               shape;
    side_t                     based;
    logic        [LAYER_W-1:0] layer;
    shape = tile_shape(token.info.format);
    if (advance[SIDE_COPY+1]) begin
      side[1].mark <= token.mark;
      side[1].info <= token.info;
      side[1].shape <= shape;
      side[1].cube <= token.cube;
      side[1].layer_stride <= token.layer_stride;
    end
    if (advance[SIDE_LINE_COPY]) begin
      for (int l = 0; l < LANES; l++) begin
        // The footprint unit adds each cube texel's own face, which a seam can change
        layer = token.cube ? '0 : token.lane[l].layer;
        stride_low[l] <= STRIDE_PART_W'(layer)
            * STRIDE_PART_W'(token.layer_stride[STRIDE_HALF_W-1:0]);
        stride_high[l] <= STRIDE_PART_W'(layer)
            * STRIDE_PART_W'(token.layer_stride[LEVEL_OFS_W-1:STRIDE_HALF_W]);
        side[1].line[l].lane_base <= token.base_line + LINE_VA_W'(token.lane[l].level_offset);
        side[1].line[l].tiles_x <= TILES_W'((token.lane[l].width - SIZE_W'(1)) >> shape.shift_x) + TILES_W'(1);
        side[1].line[l].face <= FACE_W'(token.lane[l].layer);
        side[1].line[l].last <= DIM_W'(token.lane[l].width - SIZE_W'(1));
      end
    end

    based = side[1];
    for (int l = 0; l < LANES; l++) begin
      based.line[l].lane_base = side[1].line[l].lane_base + LINE_VA_W'(stride_low[l])
          + (LINE_VA_W'(stride_high[l]) << STRIDE_HALF_W);
    end
    if (advance[SIDE_COPY+2]) begin
      side[2] <= based;
    end

    for (int n = 3; n <= COORD_STAGES; n++) begin
      if (advance[SIDE_COPY+n]) begin
        side[n] <= side[n-1];
      end
    end
  end

  // Footprint and line addresses
  abt_addr_foot u_foot (
      .clk(clk),
      .advance(advance[FOOT_COPY+:FOOT_ENABLES]),
      .mark(side[COORD_STAGES].mark),
      .info(side[COORD_STAGES].info),
      .shape(side[COORD_STAGES].shape),
      .cube(side[COORD_STAGES].cube),
      .layer_stride(side[COORD_STAGES].layer_stride),
      .line(side[COORD_STAGES].line),
      .foot_s(foot_s),
      .foot_t(foot_t),
      .pass(foot_pass)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foot_valid <= '0;
    end else if (advance[FOOT_VALID_COPY]) begin
      foot_valid <= {foot_valid[FOOT_STAGES-1:1], side_valid[COORD_STAGES]};
    end
  end

  // Sub-pass split
  abt_skid_wide #(
      .payload_t(pass_foot_t),
      .READY_COPIES(COPIES)
  ) u_pass_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(foot_valid[FOOT_STAGES]),
      .in_ready(advance),
      .in_data(foot_pass),
      .out_valid(split_in_valid),
      .out_ready(split_in_ready),
      .out_data(split_in_pass)
  );

  abt_addr_split u_split (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(split_in_valid),
      .in_ready(split_in_ready),
      .in_pass(split_in_pass),
      .out_valid(split_valid),
      .out_ready(split_ready),
      .out_sub(split_sub)
  );

  abt_skid_wide #(
      .payload_t(subpass_t),
      .READY_COPIES(SPLIT_COPIES)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(split_valid),
      .in_ready(split_ready),
      .in_data(split_sub),
      .out_valid(sub_out.valid),
      .out_ready(sub_out.ready),
      .out_data(sub_out.data)
  );
endmodule
