// Cube front: gives LOD the same per-lane coordinates, derivatives and layer for every view.
// Inputs are cleaned, then 2D and 2D-array quads take s, t, the layer from r and the
// derivatives the op asks for, while cube lanes get their face, face coordinates and
// face-space derivatives. A cube quad takes the long path through the face units. Any
// other quad leaves from stage 3 when no quad is in the long path, or from stage 1 when
// it needs no differences and no quad is in a longer path, else it follows the long path.
// The pipeline stalls as a whole on the registered ready of the output skid buffer, copied
// once per register block, stage or group of bits so that no copy drives more than a few
// hundred flops.
module abt_cube
  import abt_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          abt_stream_if.sink   quad_in,
          abt_stream_if.source quad_out
);
  localparam int unsigned LATENCY = 20;
  localparam int unsigned DIFF_READY = 3;
  localparam int unsigned DELAY_STAGES = LATENCY - DIFF_READY;
  localparam int unsigned DELAY_DEPTH = 32;
  localparam int unsigned DELAY_PTR_W = $clog2(DELAY_DEPTH);
  localparam logic [FP32_W-1:0] FP32_ZERO = '0;

  // Copies of the stall enable: the valid flags, the delay RAM, the differences, the band
  // by stage and group of bits, the r derivatives by stage and each lane's face unit
  // (its ENABLES)
  localparam int unsigned FACE_ENABLES = 58;
  localparam int unsigned COPY_GROUP_W = 256;
  localparam int unsigned BAND_GROUPS = ($bits(quad_face_t) + COPY_GROUP_W - 1) / COPY_GROUP_W;
  localparam int unsigned CONTROL_COPY = 0;
  localparam int unsigned RAM_COPY = 1;
  localparam int unsigned DIFF_COPY = 2;
  localparam int unsigned BAND_COPY = DIFF_COPY + 6;
  localparam int unsigned GRAD_COPY = BAND_COPY + 3 * BAND_GROUPS;
  localparam int unsigned FACE_COPY = GRAD_COPY + 3;
  localparam int unsigned COPIES = FACE_COPY + 4 * FACE_ENABLES;

  // A delay RAM entry carries its quad's cube flag once per group of bits, so the exit
  // mux of every group has its own select
  typedef struct packed {
    logic [BAND_GROUPS-1:0] cube;
    quad_face_t             quad;
  } delay_t;

  // Coarse differences of the direction, lane 1 minus lane 0 along x and lane 2 minus lane 0 along y
  typedef enum int unsigned {
    DIFF_SX = 0,
    DIFF_TX = 1,
    DIFF_RX = 2,
    DIFF_SY = 3,
    DIFF_TY = 4,
    DIFF_RY = 5
  } diff_e;
  localparam int unsigned DIFFS = 6;

  typedef enum int unsigned {
    GRAD_DSDX = 0,
    GRAD_DTDX = 1,
    GRAD_DRDX = 2,
    GRAD_DSDY = 3,
    GRAD_DTDY = 4,
    GRAD_DRDY = 5
  } grad_e;

  typedef enum int unsigned {
    AXIS_S = 0,
    AXIS_T = 1,
    AXIS_R = 2
  } axis_e;

  quad_dsc_t                                                    in_quad;
  quad_face_t                                                   entry;
  logic                                                         entry_from_diff;
  logic       [            COPIES-1:0]                          advance;
  logic       [           LATENCY-1:0]                          stage_valid;
  logic       [        DIFF_READY-1:0]                          short_valid;
  logic                                                         entry_cube;
  logic                                                         long_busy;
  logic                                                         take_short;
  logic                                                         take_direct;
  logic                                                         direct_valid;
  logic                                                         exit_valid;
  quad_face_t [        DIFF_READY-1:0]                          band;
  quad_face_t                                                   band_merged;
  logic       [       DELAY_PTR_W-1:0]                          delay_write_ptr;
  logic                                                         delay_primed;
  quad_face_t                                                   delay_out;
  delay_t                                                       delay_in;
  delay_t                                                       delay_read;
  quad_face_t                                                   cube_quad;
  logic       [       BAND_GROUPS-1:0]                          direct_copy;
  logic       [       BAND_GROUPS-1:0]                          short_copy;
  logic       [$bits(quad_face_t)-1:0]                          exit_bits;
  logic       [        DIFF_READY-1:0]                          from_diff;
  logic       [             DIFFS-1:0][ FP32_W-1:0]             diff_a;
  logic       [             DIFFS-1:0][ FP32_W-1:0]             diff_b;
  logic       [             DIFFS-1:0][ FP32_W-1:0]             diff;
  logic       [             LANES-1:0][LAYER_W-1:0]             array_layer;
  logic       [             LANES-1:0][        1:0][FP32_W-1:0] entry_grad_r;
  logic       [             LANES-1:0][        1:0][FP32_W-1:0] grad_r          [DIFF_READY];
  logic       [            FP32_W-1:0]                          s3_diff_rx;
  logic       [            FP32_W-1:0]                          s3_diff_ry;
  quad_face_t                                                   exit_quad;

  assign in_quad = quad_in.data;
  assign quad_in.ready = advance[CONTROL_COPY];

  // NaN to +0.0 and denormal to zero of the same sign
  function automatic logic [FP32_W-1:0] clean(input logic [FP32_W-1:0] value);
    if (value[30:23] == 8'hFF && value[22:0] != '0) begin
      clean = FP32_ZERO;
    end else if (value[30:23] == '0) begin
      clean = {value[31], 31'd0};
    end else begin
      clean = value;
    end
  endfunction

  // A NaN difference such as inf - inf reads as +0.0
  function automatic logic [FP32_W-1:0] drop_nan(input logic [FP32_W-1:0] value);
    if (value[30:23] == 8'hFF && value[22:0] != '0) begin
      drop_nan = FP32_ZERO;
    end else begin
      drop_nan = value;
    end
  endfunction

  // Entry: copy the quad and choose each lane's derivatives
  always_comb begin
    entry = '0;
    entry.id = in_quad.req.id;
    entry.op = in_quad.req.op;
    entry.null_quad = in_quad.req.null_quad;
    entry.status = in_quad.req.status;
    entry.desc_entry = in_quad.desc_entry;
    entry.samp_entry = in_quad.samp_entry;
    entry.tex = in_quad.tex;
    entry.samp = in_quad.samp;
    entry_from_diff = (in_quad.req.op == OP_SAMPLE) || (in_quad.req.op == OP_SAMPLE_BIAS);
    entry_grad_r = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      entry.lane[lane].s = clean(in_quad.req.lane[lane].s);
      entry.lane[lane].t = clean(in_quad.req.lane[lane].t);
      entry.lane[lane].lod = clean(in_quad.req.lane[lane].lod);
      entry.lane[lane].layer = (in_quad.tex.view == VIEW_2D_ARRAY) ? array_layer[lane] : '0;
      if (in_quad.req.op == OP_SAMPLE_GRAD) begin
        entry.lane[lane].dsdx = clean(in_quad.req.lane[lane].grad[GRAD_DSDX]);
        entry.lane[lane].dtdx = clean(in_quad.req.lane[lane].grad[GRAD_DTDX]);
        entry.lane[lane].dsdy = clean(in_quad.req.lane[lane].grad[GRAD_DSDY]);
        entry.lane[lane].dtdy = clean(in_quad.req.lane[lane].grad[GRAD_DTDY]);
        entry_grad_r[lane][0] = clean(in_quad.req.lane[lane].grad[GRAD_DRDX]);
        entry_grad_r[lane][1] = clean(in_quad.req.lane[lane].grad[GRAD_DRDY]);
      end
    end
  end

  // Array layer per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_layer
    abt_cube_layer u_layer (
        .r(in_quad.req.lane[lane].r),
        .layers_m1(in_quad.tex.layers_m1),
        .layer(array_layer[lane])
    );
  end

  // Quad differences, ready at stage 3
  assign diff_a[DIFF_SX] = clean(in_quad.req.lane[1].s);
  assign diff_a[DIFF_TX] = clean(in_quad.req.lane[1].t);
  assign diff_a[DIFF_RX] = clean(in_quad.req.lane[1].r);
  assign diff_a[DIFF_SY] = clean(in_quad.req.lane[2].s);
  assign diff_a[DIFF_TY] = clean(in_quad.req.lane[2].t);
  assign diff_a[DIFF_RY] = clean(in_quad.req.lane[2].r);
  assign diff_b[DIFF_SX] = clean(in_quad.req.lane[0].s);
  assign diff_b[DIFF_TX] = clean(in_quad.req.lane[0].t);
  assign diff_b[DIFF_RX] = clean(in_quad.req.lane[0].r);
  assign diff_b[DIFF_SY] = clean(in_quad.req.lane[0].s);
  assign diff_b[DIFF_TY] = clean(in_quad.req.lane[0].t);
  assign diff_b[DIFF_RY] = clean(in_quad.req.lane[0].r);

  for (genvar index = 0; index < DIFFS; index++) begin : g_diff
    abt_fp32_add u_sub (
        .clk(clk),
        .enable(advance[DIFF_COPY+index]),
        .subtract(1'b1),
        .a(diff_a[index]),
        .b(diff_b[index]),
        .sum(diff[index])
    );
  end

  // Path choice
  // A quad takes a shorter path only while every longer path is empty. Every quad that
  // enters a longer path later leaves after it, so order is kept.
  assign entry_cube = (in_quad.tex.view == VIEW_CUBE) && !in_quad.req.null_quad && (in_quad.req.status == STATUS_OK);
  assign long_busy = (stage_valid != '0);
  assign take_direct = !entry_cube && !entry_from_diff && !long_busy && (short_valid == '0);
  assign take_short = !entry_cube && !long_busy && !take_direct;

  // Stage registers; the differences join the band at stage 3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= '0;
      short_valid  <= '0;
      direct_valid <= 1'b0;
    end else if (advance[CONTROL_COPY]) begin
      stage_valid  <= {stage_valid[LATENCY-2:0], quad_in.valid && !take_short && !take_direct};
      direct_valid <= quad_in.valid && take_direct;
      short_valid  <= {short_valid[DIFF_READY-2:0], quad_in.valid && take_short};
    end
  end

  always_ff @(posedge clk) begin
    if (advance[GRAD_COPY]) begin
      from_diff[0] <= entry_from_diff;
      grad_r[0] <= entry_grad_r;
    end
    for (int stage = 1; stage < DIFF_READY; stage++) begin
      if (advance[GRAD_COPY+stage]) begin
        from_diff[stage] <= from_diff[stage-1];
        grad_r[stage] <= grad_r[stage-1];
      end
    end
    if (advance[GRAD_COPY+DIFF_READY-1]) begin
      s3_diff_rx <= drop_nan(diff[DIFF_RX]);
      s3_diff_ry <= drop_nan(diff[DIFF_RY]);
    end
  end

  always_comb begin
    band_merged = band[DIFF_READY-2];
    if (from_diff[DIFF_READY-2]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        band_merged.lane[lane].dsdx = drop_nan(diff[DIFF_SX]);
        band_merged.lane[lane].dtdx = drop_nan(diff[DIFF_TX]);
        band_merged.lane[lane].dsdy = drop_nan(diff[DIFF_SY]);
        band_merged.lane[lane].dtdy = drop_nan(diff[DIFF_TY]);
      end
    end
  end

  for (genvar stage = 0; stage < DIFF_READY; stage++) begin : g_band
    quad_face_t band_in;

    if (stage == 0) begin : g_entry
      assign band_in = entry;
    end else if (stage == DIFF_READY - 1) begin : g_merged
      assign band_in = band_merged;
    end else begin : g_shift
      assign band_in = band[stage-1];
    end

    abt_stage_reg #(
        .payload_t(quad_face_t),
        .GROUP_W  (COPY_GROUP_W)
    ) u_band (
        .clk   (clk),
        .enable(advance[BAND_COPY+stage*BAND_GROUPS+:BAND_GROUPS]),
        .d     (band_in),
        .q     (band[stage])
    );
  end

  // The band waits for the cube lanes in a RAM from stage 3 to the exit. A read issued
  // with every advance returns the entry written DELAY_STAGES - 1 advances earlier, and
  // the read data holds while the pipeline stalls. Reads start only once that entry
  // exists, so the first advances after reset read no word that was never written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_write_ptr <= '0;
      delay_primed <= 1'b0;
    end else if (advance[CONTROL_COPY]) begin
      delay_write_ptr <= delay_write_ptr + 1'b1;
      if (delay_write_ptr == DELAY_PTR_W'(DELAY_STAGES - 2)) begin
        delay_primed <= 1'b1;
      end
    end
  end

  assign delay_in.quad = band[DIFF_READY-1];
  assign delay_in.cube = {BAND_GROUPS{(band[DIFF_READY-1].tex.view == VIEW_CUBE)
      && !band[DIFF_READY-1].null_quad && (band[DIFF_READY-1].status == STATUS_OK)}};

  abt_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH($bits(delay_t))
  ) u_delay (
      .clk  (clk),
      .read (advance[RAM_COPY] && delay_primed),
      .raddr(delay_write_ptr - DELAY_PTR_W'(DELAY_STAGES - 1)),
      .rdata(delay_read),
      .write(advance[RAM_COPY]),
      .waddr(delay_write_ptr),
      .wdata(delay_in)
  );

  assign delay_out = delay_read.quad;

  // Cube faces per lane
  logic [LANES-1:0][FP32_W-1:0] face_s;
  logic [LANES-1:0][FP32_W-1:0] face_t;
  logic [LANES-1:0][FP32_W-1:0] face_dsdx;
  logic [LANES-1:0][FP32_W-1:0] face_dtdx;
  logic [LANES-1:0][FP32_W-1:0] face_dsdy;
  logic [LANES-1:0][FP32_W-1:0] face_dtdy;
  logic [LANES-1:0][       2:0] face_index;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_face
    logic [2:0][FP32_W-1:0] direction;
    logic [2:0][FP32_W-1:0] deriv_x;
    logic [2:0][FP32_W-1:0] deriv_y;

    assign direction[AXIS_S] = entry.lane[lane].s;
    assign direction[AXIS_T] = entry.lane[lane].t;
    assign direction[AXIS_R] = clean(in_quad.req.lane[lane].r);
    assign deriv_x[AXIS_S]   = band[DIFF_READY-1].lane[lane].dsdx;
    assign deriv_x[AXIS_T]   = band[DIFF_READY-1].lane[lane].dtdx;
    assign deriv_x[AXIS_R]   = from_diff[DIFF_READY-1] ? s3_diff_rx : grad_r[DIFF_READY-1][lane][0];
    assign deriv_y[AXIS_S]   = band[DIFF_READY-1].lane[lane].dsdy;
    assign deriv_y[AXIS_T]   = band[DIFF_READY-1].lane[lane].dtdy;
    assign deriv_y[AXIS_R]   = from_diff[DIFF_READY-1] ? s3_diff_ry : grad_r[DIFF_READY-1][lane][1];

    abt_cube_face u_face (
        .clk(clk),
        .enable(advance[FACE_COPY+lane*FACE_ENABLES+:FACE_ENABLES]),
        .direction(direction),
        .deriv_x(deriv_x),
        .deriv_y(deriv_y),
        .s(face_s[lane]),
        .t(face_t[lane]),
        .dsdx(face_dsdx[lane]),
        .dtdx(face_dtdx[lane]),
        .dsdy(face_dsdy[lane]),
        .dtdy(face_dtdy[lane]),
        .face(face_index[lane])
    );
  end

  // Exit: a direct or short-path quad leaves from the band, cube lanes take the face results and
  // other long-path quads leave as they came. The direct and short flags are copied once per
  // group of bits for the exit mux.
  assign exit_valid = stage_valid[LATENCY-1] || short_valid[DIFF_READY-1] || direct_valid;

  abt_reg_copies #(
      .COPIES(BAND_GROUPS)
  ) u_direct_copies (
      .clk  (clk),
      .rst_n(rst_n),
      .next (advance[CONTROL_COPY] ? (quad_in.valid && take_direct) : direct_valid),
      .copy (direct_copy)
  );

  abt_reg_copies #(
      .COPIES(BAND_GROUPS)
  ) u_short_copies (
      .clk  (clk),
      .rst_n(rst_n),
      .next (advance[CONTROL_COPY] ? short_valid[DIFF_READY-2] : short_valid[DIFF_READY-1]),
      .copy (short_copy)
  );

  always_comb begin
    cube_quad = delay_out;
    for (int lane = 0; lane < LANES; lane++) begin
      cube_quad.lane[lane].s = face_s[lane];
      cube_quad.lane[lane].t = face_t[lane];
      cube_quad.lane[lane].dsdx = face_dsdx[lane];
      cube_quad.lane[lane].dtdx = face_dtdx[lane];
      cube_quad.lane[lane].dsdy = face_dsdy[lane];
      cube_quad.lane[lane].dtdy = face_dtdy[lane];
      cube_quad.lane[lane].layer = LAYER_W'(face_index[lane]);
    end
  end

  for (genvar group = 0; group < BAND_GROUPS; group++) begin : g_exit
    localparam int unsigned LOW = group * COPY_GROUP_W;
    localparam int unsigned BITS = ($bits(
        quad_face_t
    ) - LOW < COPY_GROUP_W) ? $bits(
        quad_face_t
    ) - LOW : COPY_GROUP_W;

    assign exit_bits[LOW+:BITS] = direct_copy[group] ? band[0][LOW+:BITS]
        : short_copy[group] ? band[DIFF_READY-1][LOW+:BITS]
        : delay_read.cube[group] ? cube_quad[LOW+:BITS] : delay_out[LOW+:BITS];
  end

  assign exit_quad = quad_face_t'(exit_bits);

  abt_skid_wide #(
      .payload_t(quad_face_t),
      .READY_COPIES(COPIES)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(exit_valid),
      .in_ready(advance),
      .in_data(exit_quad),
      .out_valid(quad_out.valid),
      .out_ready(quad_out.ready),
      .out_data(quad_out.data)
  );
endmodule
