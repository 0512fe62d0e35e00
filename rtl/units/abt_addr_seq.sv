// Pass sequencer of the addressing unit. A quad runs its probes in order, and when any
// active lane blends two levels each probe is issued twice, finer level first. The quad
// is read in place on quad_in and only accepted with its last pass, so the upstream
// register holds it while its passes go out.
module abt_addr_seq
  import abt_pkg::*;
  import abt_addr_pkg::*;
  import abt_addr_tables_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          quad_valid,
    output logic                          quad_ready,
    input  quad_lod_t                     quad,
    input  logic        [SEQ_ENABLES-1:0] advance,
    output logic                          token_valid,
    output pass_token_t                   token
);
  logic        [PROBE_W-1:0] probe;
  logic                      coarse;
  logic                      any_active;
  logic                      two_levels;
  logic                      null_quad;
  logic        [PROBE_W-1:0] probe_count;
  logic                      last_pass;
  pass_token_t               next_token;

  // Quad shape
  always_comb begin
    any_active = 1'b0;
    two_levels = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (quad.lane[l].active) begin
        any_active = 1'b1;
        if (quad.lane[l].blend) begin
          two_levels = 1'b1;
        end
      end
    end
    null_quad   = quad.null_quad || (quad.status != STATUS_OK) || !any_active;
    probe_count = (quad.max_probes == '0) ? PROBE_W'(1) : quad.max_probes;
    last_pass   = null_quad || ((probe >= probe_count) && (coarse || !two_levels));
  end

  // Ready while no quad is valid too, so that it never follows the stale data upstream
  assign quad_ready = advance[0] && (last_pass || !quad_valid);

  // Pass counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe <= PROBE_W'(1);
      coarse <= 1'b0;
      token_valid <= 1'b0;
    end else if (advance[0]) begin
      token_valid <= quad_valid;
      if (quad_valid) begin
        if (last_pass) begin
          probe  <= PROBE_W'(1);
          coarse <= 1'b0;
        end else if (two_levels && !coarse) begin
          coarse <= 1'b1;
        end else begin
          coarse <= 1'b0;
          probe  <= probe + PROBE_W'(1);
        end
      end
    end
  end

  // Pass token
  always_comb begin
    logic               in_pass;
    logic [  LEVEL_W:0] level_wide;
    logic [LEVEL_W-1:0] level;
    logic [ SIZE_W-1:0] width;
    logic [ SIZE_W-1:0] height;

    next_token = '0;
    next_token.mark.last_pass = last_pass;
    next_token.mark.null_pass = null_quad;
    next_token.info.id = quad.id;
    next_token.info.status = quad.status;
    next_token.info.desc_entry = quad.desc_entry;
    next_token.info.samp_entry = quad.samp_entry;
    next_token.info.format = quad.tex.format;
    next_token.info.srgb = quad.tex.srgb;
    next_token.base_line = quad.tex.base_line;
    next_token.layer_stride = quad.tex.layer_stride;

    next_token.cube = quad.tex.view == VIEW_CUBE;
    next_token.mode_u = quad.samp.address_u;
    next_token.mode_v = quad.samp.address_v;

    width = SIZE_W'(quad.tex.width_m1) + SIZE_W'(1);
    height = SIZE_W'(quad.tex.height_m1) + SIZE_W'(1);
    for (int l = 0; l < LANES; l++) begin
      in_pass = !null_quad && quad.lane[l].active && (probe <= quad.lane[l].probes)
          && (!coarse || quad.lane[l].blend);
      level_wide = {1'b0, quad.lane[l].level} + {{LEVEL_W{1'b0}}, coarse};
      if (level_wide > {1'b0, quad.tex.levels_m1}) begin
        level = quad.tex.levels_m1;
      end else begin
        level = level_wide[LEVEL_W-1:0];
      end

      // A lane that sits out this pass carries an all-zero weight
      if (in_pass) begin
        next_token.info.weight[l].active = 1'b1;
        next_token.info.weight[l].linear = quad.lane[l].linear;
        next_token.info.weight[l].coarse = coarse;
        next_token.info.weight[l].blend = quad.lane[l].blend;
        next_token.info.weight[l].level_frac = quad.lane[l].level_frac;
        next_token.info.weight[l].probes = quad.lane[l].probes;
      end

      next_token.lane[l].s = quad.lane[l].s;
      next_token.lane[l].t = quad.lane[l].t;
      next_token.lane[l].step_s = quad.lane[l].probe_ds;
      next_token.lane[l].step_t = quad.lane[l].probe_dt;
      if ((quad.lane[l].probes != '0) && (quad.lane[l].probes <= PROBE_W'(MAX_ANISO))
          && (probe <= PROBE_W'(MAX_ANISO))) begin
        next_token.lane[l].probe_pos = PROBE_POS[quad.lane[l].probes-1][probe-1];
      end
      next_token.lane[l].width  = ((width >> level) == '0) ? SIZE_W'(1) : (width >> level);
      next_token.lane[l].height = ((height >> level) == '0) ? SIZE_W'(1) : (height >> level);
      if (quad.tex.view != VIEW_2D) begin
        next_token.lane[l].layer = quad.lane[l].layer;
      end
      next_token.lane[l].level_offset = quad.tex.level_offset[level];
    end
  end

  abt_stage_reg #(
      .payload_t(pass_token_t),
      .GROUP_W  (TOKEN_GROUP_W)
  ) u_token (
      .clk   (clk),
      .enable(advance[SEQ_ENABLES-1:1]),
      .d     (next_token),
      .q     (token)
  );
endmodule
