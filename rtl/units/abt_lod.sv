// Level of detail: per lane level, fraction, filter, probe count and probe step.
// Four lane pipelines run side by side and the quad fields travel beside them. A lane is
// active only when its mask bit is set in an OK quad that is not null, and the quad's
// probe count is the largest over its active lanes, at least one. The pipeline stalls
// as a whole on the output skid buffer's registered ready, which is copied once per
// lane stage and quad field stage.
module abt_lod
  import abt_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          abt_stream_if.sink   quad_in,
          abt_stream_if.source quad_out
);
  localparam int unsigned STAGES = 5;
  localparam int unsigned CARRY_GROUP_W = 256;

  // Quad fields that pass through unchanged
  typedef struct packed {
    quad_id_t               id;
    logic                   null_quad;
    status_e                status;
    logic [DSC_ENTRY_W-1:0] desc_entry;
    logic [DSC_ENTRY_W-1:0] samp_entry;
    tex_t                   tex;
    samp_state_t            samp;
  } carry_t;

  // Copies of the stall enable: one per lane stage, one per group of quad field bits
  // in each stage, and one for the valid flags
  localparam int unsigned CARRY_W = $bits(carry_t);
  localparam int unsigned CARRY_GROUPS = (CARRY_W + CARRY_GROUP_W - 1) / CARRY_GROUP_W;
  localparam int unsigned CARRY_COPY = LANES * STAGES;
  localparam int unsigned CONTROL_COPY = CARRY_COPY + STAGES * CARRY_GROUPS;
  localparam int unsigned COPIES = CONTROL_COPY + 1;

  quad_face_t               in_quad;
  logic       [ COPIES-1:0] advance;
  logic       [ STAGES-1:0] stage_valid;
  carry_t                   carry_in;
  carry_t     [ STAGES-1:0] carry;
  logic       [  LANES-1:0] lane_active;
  lane_lod_t  [  LANES-1:0] lane_result;
  logic       [PROBE_W-1:0] max_probes;
  quad_lod_t                exit_quad;

  assign in_quad = quad_in.data;
  assign quad_in.ready = advance[CONTROL_COPY];

  // Lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_active[lane] = in_quad.id.lane_mask[lane] && !in_quad.null_quad && (in_quad.status == STATUS_OK);

    abt_lod_lane #(
        .STAGES(STAGES)
    ) u_lane (
        .clk(clk),
        .enable(advance[lane*STAGES+:STAGES]),
        .lane_in(in_quad.lane[lane]),
        .active_in(lane_active[lane]),
        .op(in_quad.op),
        .width_m1(in_quad.tex.width_m1),
        .height_m1(in_quad.tex.height_m1),
        .levels_m1(in_quad.tex.levels_m1),
        .samp(in_quad.samp),
        .lane_out(lane_result[lane])
    );
  end

  // Quad fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (advance[CONTROL_COPY]) begin
      stage_valid <= {stage_valid[STAGES-2:0], quad_in.valid};
    end
  end

  assign carry_in = '{
          id: in_quad.id,
          null_quad: in_quad.null_quad,
          status: in_quad.status,
          desc_entry: in_quad.desc_entry,
          samp_entry: in_quad.samp_entry,
          tex: in_quad.tex,
          samp: in_quad.samp
      };

  for (genvar group = 0; group < CARRY_GROUPS; group++) begin : g_carry
    localparam int unsigned LOW = group * CARRY_GROUP_W;
    localparam int unsigned BITS = (CARRY_W - LOW < CARRY_GROUP_W) ? CARRY_W - LOW : CARRY_GROUP_W;

    always_ff @(posedge clk) begin
      if (advance[CARRY_COPY+group]) begin
        carry[0][LOW+:BITS] <= carry_in[LOW+:BITS];
      end
      for (int stage = 1; stage < STAGES; stage++) begin
        if (advance[CARRY_COPY+stage*CARRY_GROUPS+group]) begin
          carry[stage][LOW+:BITS] <= carry[stage-1][LOW+:BITS];
        end
      end
    end
  end

  // Probe count of the quad; inactive lanes report zero
  always_comb begin
    max_probes = PROBE_W'(1);
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_result[lane].probes > max_probes) begin
        max_probes = lane_result[lane].probes;
      end
    end
  end

  always_comb begin
    exit_quad.id = carry[STAGES-1].id;
    exit_quad.null_quad = carry[STAGES-1].null_quad;
    exit_quad.status = carry[STAGES-1].status;
    exit_quad.desc_entry = carry[STAGES-1].desc_entry;
    exit_quad.samp_entry = carry[STAGES-1].samp_entry;
    exit_quad.tex = carry[STAGES-1].tex;
    exit_quad.samp = carry[STAGES-1].samp;
    exit_quad.max_probes = max_probes;
    exit_quad.lane = lane_result;
  end

  abt_skid_wide #(
      .payload_t(quad_lod_t),
      .READY_COPIES(COPIES)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_valid[STAGES-1]),
      .in_ready(advance),
      .in_data(exit_quad),
      .out_valid(quad_out.valid),
      .out_ready(quad_out.ready),
      .out_data(quad_out.data)
  );
endmodule
