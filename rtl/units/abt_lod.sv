// Level of detail: per lane level, fraction, filter, probe count and probe step.
// Four lane pipelines run side by side and the quad fields travel beside them. A lane is
// active only when its mask bit is set in an OK quad that is not null, and the quad's
// probe count is the largest over its active lanes, at least one. The pipeline stalls
// as a whole and a skid buffer registers the output handshake.
module abt_lod
  import abt_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          abt_stream_if.sink   quad_in,
          abt_stream_if.source quad_out
);
  localparam int unsigned STAGES = 5;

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

  quad_face_t               in_quad;
  logic                     advance;
  logic                     skid_ready;
  logic       [ STAGES-1:0] stage_valid;
  carry_t     [ STAGES-1:0] carry;
  logic       [  LANES-1:0] lane_active;
  lane_lod_t  [  LANES-1:0] lane_result;
  logic       [PROBE_W-1:0] max_probes;
  quad_lod_t                exit_quad;

  assign in_quad = quad_in.data;
  assign advance = skid_ready;
  assign quad_in.ready = advance;

  // Lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_active[lane] = in_quad.id.lane_mask[lane] && !in_quad.null_quad && (in_quad.status == STATUS_OK);

    abt_lod_lane u_lane (
        .clk(clk),
        .enable(advance),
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
    end else if (advance) begin
      stage_valid <= {stage_valid[STAGES-2:0], quad_in.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      carry[0] <= '{
          id: in_quad.id,
          null_quad: in_quad.null_quad,
          status: in_quad.status,
          desc_entry: in_quad.desc_entry,
          samp_entry: in_quad.samp_entry,
          tex: in_quad.tex,
          samp: in_quad.samp
      };
      for (int stage = 1; stage < STAGES; stage++) begin
        carry[stage] <= carry[stage-1];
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

  abt_skid #(
      .payload_t(quad_lod_t)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_valid[STAGES-1]),
      .in_ready(skid_ready),
      .in_data(exit_quad),
      .out_valid(quad_out.valid),
      .out_ready(quad_out.ready),
      .out_data(quad_out.data)
  );
endmodule
