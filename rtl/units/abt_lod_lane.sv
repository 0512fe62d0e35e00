// Level of detail for one lane, five register stages, each with its own enable.
// Every step runs in the log2 domain with 8 fraction bits, so scaling by the texture
// size is an add and the anisotropy ratio is a subtract. A zero derivative enters as
// the most negative Q8.8 value and takes part in the arithmetic like any other.
module abt_lod_lane
  import abt_pkg::*;
  import abt_lod_tables_pkg::*;
#(
    parameter int unsigned STAGES = 5
) (
    input  logic                      clk,
    input  logic        [ STAGES-1:0] enable,
    input  lane_face_t                lane_in,
    input  logic                      active_in,
    input  op_e                       op,
    input  logic        [  DIM_W-1:0] width_m1,
    input  logic        [  DIM_W-1:0] height_m1,
    input  logic        [LEVEL_W-1:0] levels_m1,
    // Address modes are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  samp_state_t               samp,
    /* verilator lint_on UNUSEDSIGNAL */
    output lane_lod_t                 lane_out
);
  localparam int unsigned SIZE_LOG_W = 12;
  localparam int unsigned ETA_W = LOG_W + 1;
  localparam int unsigned LAMBDA_W = LOG_W + 2;
  localparam int unsigned CLAMP_W = 12;
  localparam int unsigned DERIVS = 4;
  localparam int unsigned EXP_BIAS = 127;
  localparam logic [FP32_W-1:0] FP32_ZERO = '0;
  localparam logic signed [LOG_W-1:0] FIXED_MAX = 16'sh7FFF;
  localparam logic signed [LOG_W-1:0] FIXED_MIN = 16'sh8000;
  localparam logic [LOD_FRAC_W-1:0] NEAREST_ROUND = 8'd127;

  // Sampler fields read after the first stage
  typedef struct packed {
    logic               mag_linear;
    logic               min_linear;
    mip_mode_e          mip_mode;
    logic [4:0]         max_aniso;
    logic [CLAMP_W-1:0] min_lod;
    logic [CLAMP_W-1:0] max_lod;
  } lod_samp_t;

  typedef enum int unsigned {
    DERIV_DSDX = 0,
    DERIV_DTDX = 1,
    DERIV_DSDY = 2,
    DERIV_DTDY = 3
  } deriv_e;

  // FP32 to signed Q8.8, rounded toward minus infinity and saturated; NaN and denormals are zero
  function automatic logic signed [LOG_W-1:0] to_fixed(input logic [FP32_W-1:0] value);
    logic [ 7:0] exponent;
    logic [23:0] mantissa;
    logic [ 4:0] shift;
    logic [23:0] magnitude;
    logic        sticky;
    exponent = value[30:23];
    mantissa = {1'b1, value[22:0]};
    shift = 5'(8'(EXP_BIAS + 15) - exponent);
    if (exponent == 8'hFF && value[22:0] != '0) begin
      to_fixed = '0;
    end else if (exponent == '0) begin
      to_fixed = '0;
    end else if (exponent >= 8'(EXP_BIAS + 7)) begin
      to_fixed = value[31] ? FIXED_MIN : FIXED_MAX;
    end else begin
      if (exponent < 8'(EXP_BIAS - 8)) begin
        magnitude = '0;
        sticky = 1'b1;
      end else begin
        magnitude = mantissa >> shift;
        sticky = ((magnitude << shift) != mantissa);
      end
      if (value[31]) begin
        to_fixed = LOG_W'(~magnitude) + LOG_W'(!sticky);
      end else begin
        to_fixed = LOG_W'(magnitude);
      end
    end
  endfunction

  // log2 of a texture size 1 to 16384 through the same mantissa table
  function automatic logic [SIZE_LOG_W-1:0] size_log(input logic [DIM_W-1:0] size_m1);
    logic [DIM_W:0] size;
    // Only the table index below the leading one is read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DIM_W:0] normal;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [    3:0] msb;
    size = {1'b0, size_m1} + 1'b1;
    msb  = '0;
    for (int bit_index = 0; bit_index <= DIM_W; bit_index++) begin
      if (size[bit_index]) begin
        msb = 4'(bit_index);
      end
    end
    normal   = size << (4'(DIM_W) - msb);
    size_log = {msb, LOG2_MANT[normal[DIM_W-1:DIM_W-LOG_MANT_INDEX_W]]};
  endfunction

  // log2 of a derivative plus log2 of the texture size, saturated to Q8.8
  function automatic logic signed [LOG_W-1:0] add_size(input logic [LOG_W-1:0] deriv_log,
                                                       input logic [SIZE_LOG_W-1:0] size);
    logic signed [LOG_W:0] sum;
    sum = (LOG_W + 1)'($signed(deriv_log)) + $signed((LOG_W + 1)'(size));
    if (sum > $signed((LOG_W + 1)'(FIXED_MAX))) begin
      add_size = FIXED_MAX;
    end else begin
      add_size = sum[LOG_W-1:0];
    end
  endfunction

  // Flush a denormal to zero and a NaN to +0 so that the probe step is a plain number
  function automatic logic [FP32_W-1:0] step_value(input logic [FP32_W-1:0] value);
    if (value[30:23] == 8'hFF && value[22:0] != '0) begin
      step_value = FP32_ZERO;
    end else if (value[30:23] == '0) begin
      step_value = {value[31], 31'd0};
    end else begin
      step_value = value;
    end
  endfunction

  // Stage 0: logs of the derivatives and of the texture size, LOD input in fixed point
  logic [DERIVS-1:0][FP32_W-1:0] deriv;
  logic [DERIVS-1:0][ LOG_W-1:0] deriv_log;

  assign deriv[DERIV_DSDX] = lane_in.dsdx;
  assign deriv[DERIV_DTDX] = lane_in.dtdx;
  assign deriv[DERIV_DSDY] = lane_in.dsdy;
  assign deriv[DERIV_DTDY] = lane_in.dtdy;

  for (genvar index = 0; index < DERIVS; index++) begin : g_log
    abt_lod_log2 u_log2 (
        .value(deriv[index]),
        .log  (deriv_log[index])
    );
  end

  logic                                     s1_active;
  logic        [    FP32_W-1:0]             s1_s;
  logic        [    FP32_W-1:0]             s1_t;
  logic        [   LAYER_W-1:0]             s1_layer;
  logic                                     s1_explicit;
  logic                                     s1_shader_bias;
  logic        [    DERIVS-1:0][ LOG_W-1:0] s1_log;
  logic        [    DERIVS-1:0][FP32_W-1:0] s1_step;
  logic        [SIZE_LOG_W-1:0]             s1_width_log;
  logic        [SIZE_LOG_W-1:0]             s1_height_log;
  logic signed [     LOG_W-1:0]             s1_lod;
  logic        [   LEVEL_W-1:0]             s1_levels_m1;
  logic signed [     LOG_W-1:0]             s1_sampler_bias;
  lod_samp_t                                s1_samp;

  always_ff @(posedge clk) begin
    if (enable[0]) begin
      s1_active <= active_in;
      s1_s <= lane_in.s;
      s1_t <= lane_in.t;
      s1_layer <= lane_in.layer;
      s1_explicit <= (op == OP_SAMPLE_LOD);
      s1_shader_bias <= (op == OP_SAMPLE_BIAS);
      s1_log <= deriv_log;
      for (int index = 0; index < DERIVS; index++) begin
        s1_step[index] <= step_value(deriv[index]);
      end
      s1_width_log <= size_log(width_m1);
      s1_height_log <= size_log(height_m1);
      s1_lod <= to_fixed(lane_in.lod);
      s1_levels_m1 <= levels_m1;
      s1_sampler_bias <= samp.lod_bias;
      s1_samp <= '{
          mag_linear: samp.mag_linear,
          min_linear: samp.min_linear,
          mip_mode: samp.mip_mode,
          max_aniso: samp.max_aniso,
          min_lod: samp.min_lod,
          max_lod: samp.max_lod
      };
    end
  end

  // Stage 1: scale to texels with saturation, rho per screen axis by the larger component, total bias
  logic signed [LOG_W-1:0] scaled[DERIVS];
  logic signed [LOG_W-1:0] rho_x;
  logic signed [LOG_W-1:0] rho_y;
  logic signed [LOG_W:0] bias_sum;

  always_comb begin
    for (int index = 0; index < DERIVS; index++) begin
      scaled[index] = add_size(s1_log[index], (index == DERIV_DSDX || index == DERIV_DSDY) ?
                               s1_width_log : s1_height_log);
    end
    rho_x = (scaled[DERIV_DSDX] >= scaled[DERIV_DTDX]) ? scaled[DERIV_DSDX] : scaled[DERIV_DTDX];
    rho_y = (scaled[DERIV_DSDY] >= scaled[DERIV_DTDY]) ? scaled[DERIV_DSDY] : scaled[DERIV_DTDY];
    bias_sum = (LOG_W + 1)'(s1_sampler_bias) + (s1_shader_bias ? (LOG_W + 1)'(s1_lod) : '0);
  end

  logic                                  s2_active;
  logic        [ FP32_W-1:0]             s2_s;
  logic        [ FP32_W-1:0]             s2_t;
  logic        [LAYER_W-1:0]             s2_layer;
  logic                                  s2_explicit;
  logic        [ DERIVS-1:0][FP32_W-1:0] s2_step;
  logic signed [  LOG_W-1:0]             s2_rho_x;
  logic signed [  LOG_W-1:0]             s2_rho_y;
  logic signed [  LOG_W-1:0]             s2_lod;
  logic signed [    LOG_W:0]             s2_bias;
  logic        [LEVEL_W-1:0]             s2_levels_m1;
  lod_samp_t                             s2_samp;

  always_ff @(posedge clk) begin
    if (enable[1]) begin
      s2_active <= s1_active;
      s2_s <= s1_s;
      s2_t <= s1_t;
      s2_layer <= s1_layer;
      s2_explicit <= s1_explicit;
      s2_step <= s1_step;
      s2_rho_x <= rho_x;
      s2_rho_y <= rho_y;
      s2_lod <= s1_lod;
      s2_bias <= bias_sum;
      s2_levels_m1 <= s1_levels_m1;
      s2_samp <= s1_samp;
    end
  end

  // Stage 2: major axis and the anisotropy ratio
  logic                    x_major;
  logic signed [LOG_W-1:0] rho_max;
  logic signed [LOG_W-1:0] rho_min;
  logic        [ETA_W-1:0] eta;

  always_comb begin
    x_major = (s2_rho_x >= s2_rho_y);
    rho_max = x_major ? s2_rho_x : s2_rho_y;
    rho_min = x_major ? s2_rho_y : s2_rho_x;
    eta = ETA_W'(ETA_W'(rho_max) - ETA_W'(rho_min));
  end

  logic                      s3_active;
  logic        [ FP32_W-1:0] s3_s;
  logic        [ FP32_W-1:0] s3_t;
  logic        [LAYER_W-1:0] s3_layer;
  logic                      s3_explicit;
  logic        [ FP32_W-1:0] s3_step_s;
  logic        [ FP32_W-1:0] s3_step_t;
  logic signed [  LOG_W-1:0] s3_rho_max;
  logic        [  ETA_W-1:0] s3_eta;
  logic signed [  LOG_W-1:0] s3_lod;
  logic signed [    LOG_W:0] s3_bias;
  logic        [LEVEL_W-1:0] s3_levels_m1;
  lod_samp_t                 s3_samp;

  always_ff @(posedge clk) begin
    if (enable[2]) begin
      s3_active <= s2_active;
      s3_s <= s2_s;
      s3_t <= s2_t;
      s3_layer <= s2_layer;
      s3_explicit <= s2_explicit;
      s3_step_s <= x_major ? s2_step[DERIV_DSDX] : s2_step[DERIV_DSDY];
      s3_step_t <= x_major ? s2_step[DERIV_DTDX] : s2_step[DERIV_DTDY];
      s3_rho_max <= rho_max;
      s3_eta <= eta;
      s3_lod <= s2_lod;
      s3_bias <= s2_bias;
      s3_levels_m1 <= s2_levels_m1;
      s3_samp <= s2_samp;
    end
  end

  // Stage 3: clamp the ratio, probe count by table compare, base lambda
  logic        [       11:0] aniso_log;
  logic                      eta_over;
  logic        [       11:0] eta_clamped;
  logic        [PROBE_W-1:0] probes_below;
  logic        [PROBE_W-1:0] probes;
  logic signed [  LOG_W-1:0] lambda_diff;
  logic signed [  LOG_W-1:0] lambda_base;

  always_comb begin
    // max_aniso 16 is 5'b10000, so the low four bits minus one index every valid value
    aniso_log = LOG2_PROBES[4'(s3_samp.max_aniso[3:0]-4'd1)];
    eta_over = (s3_eta > ETA_W'(aniso_log));
    eta_clamped = eta_over ? aniso_log : s3_eta[11:0];

    probes_below = '0;
    for (int index = 0; index < LOG_PROBES; index++) begin
      if (ETA_W'(LOG2_PROBES[index]) < s3_eta) begin
        probes_below = probes_below + 1'b1;
      end
    end
    if (s3_explicit) begin
      probes = PROBE_W'(1);
    end else if (eta_over) begin
      probes = s3_samp.max_aniso;
    end else begin
      probes = probes_below + 1'b1;
    end

    // The clamped ratio never exceeds rho_max - rho_min, so the difference stays in range
    lambda_diff = s3_rho_max - $signed(LOG_W'(eta_clamped));
    lambda_base = s3_explicit ? s3_lod : lambda_diff;
  end

  logic                      s4_active;
  logic        [ FP32_W-1:0] s4_s;
  logic        [ FP32_W-1:0] s4_t;
  logic        [LAYER_W-1:0] s4_layer;
  logic        [ FP32_W-1:0] s4_step_s;
  logic        [ FP32_W-1:0] s4_step_t;
  logic        [PROBE_W-1:0] s4_probes;
  logic signed [  LOG_W-1:0] s4_lambda_base;
  logic signed [    LOG_W:0] s4_bias;
  logic        [LEVEL_W-1:0] s4_levels_m1;
  logic        [CLAMP_W-1:0] s4_min_lod;
  logic        [CLAMP_W-1:0] s4_max_lod;
  logic                      s4_mag_linear;
  logic                      s4_min_linear;
  mip_mode_e                 s4_mip_mode;

  always_ff @(posedge clk) begin
    if (enable[3]) begin
      s4_active <= s3_active;
      s4_s <= s3_s;
      s4_t <= s3_t;
      s4_layer <= s3_layer;
      s4_step_s <= s3_step_s;
      s4_step_t <= s3_step_t;
      s4_probes <= probes;
      s4_lambda_base <= lambda_base;
      s4_bias <= s3_bias;
      s4_levels_m1 <= s3_levels_m1;
      s4_min_lod <= s3_samp.min_lod;
      s4_max_lod <= s3_samp.max_lod;
      s4_mag_linear <= s3_samp.mag_linear;
      s4_min_linear <= s3_samp.min_linear;
      s4_mip_mode <= s3_samp.mip_mode;
    end
  end

  // Stage 4: bias and clamp to the sampler's LOD range; the 16-bit saturation of the
  // biased value cannot move it across the clamp range, so it is not applied
  logic signed [LAMBDA_W-1:0] lambda;
  logic        [ CLAMP_W-1:0] lambda_clamped;

  always_comb begin
    lambda = LAMBDA_W'(s4_lambda_base) + LAMBDA_W'(s4_bias);
    if (lambda < $signed({{(LAMBDA_W - CLAMP_W) {1'b0}}, s4_min_lod})) begin
      lambda_clamped = s4_min_lod;
    end else if (lambda > $signed({{(LAMBDA_W - CLAMP_W) {1'b0}}, s4_max_lod})) begin
      lambda_clamped = s4_max_lod;
    end else begin
      lambda_clamped = lambda[CLAMP_W-1:0];
    end
  end

  logic                    s5_active;
  logic      [ FP32_W-1:0] s5_s;
  logic      [ FP32_W-1:0] s5_t;
  logic      [LAYER_W-1:0] s5_layer;
  logic      [ FP32_W-1:0] s5_step_s;
  logic      [ FP32_W-1:0] s5_step_t;
  logic      [PROBE_W-1:0] s5_probes;
  logic      [CLAMP_W-1:0] s5_lambda;
  logic      [LEVEL_W-1:0] s5_levels_m1;
  logic                    s5_mag_linear;
  logic                    s5_min_linear;
  mip_mode_e               s5_mip_mode;

  always_ff @(posedge clk) begin
    if (enable[4]) begin
      s5_active <= s4_active;
      s5_s <= s4_s;
      s5_t <= s4_t;
      s5_layer <= s4_layer;
      s5_step_s <= s4_step_s;
      s5_step_t <= s4_step_t;
      s5_probes <= s4_probes;
      s5_lambda <= lambda_clamped;
      s5_levels_m1 <= s4_levels_m1;
      s5_mag_linear <= s4_mag_linear;
      s5_min_linear <= s4_min_linear;
      s5_mip_mode <= s4_mip_mode;
    end
  end

  // Stage 5: filter within a level and level selection
  logic [     LEVEL_W:0] nearest_level;
  logic [   LEVEL_W-1:0] floor_level;
  logic [   LEVEL_W-1:0] level;
  logic [LOD_FRAC_W-1:0] level_frac;

  assign nearest_level = (LEVEL_W + 1)'(({1'b0, s5_lambda} + (CLAMP_W + 1)'(NEAREST_ROUND)) >> LOD_FRAC_W);
  assign floor_level = s5_lambda[CLAMP_W-1:LOD_FRAC_W];

  always_comb begin
    level = '0;
    level_frac = '0;
    case (s5_mip_mode)
      MIP_NEAREST: begin
        level = (nearest_level > {1'b0, s5_levels_m1}) ? s5_levels_m1 : nearest_level[LEVEL_W-1:0];
      end
      MIP_LINEAR: begin
        if (floor_level >= s5_levels_m1) begin
          level = s5_levels_m1;
        end else begin
          level = floor_level;
          level_frac = s5_lambda[LOD_FRAC_W-1:0];
        end
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    lane_out = '0;
    if (s5_active) begin
      lane_out.active = 1'b1;
      lane_out.s = s5_s;
      lane_out.t = s5_t;
      lane_out.layer = s5_layer;
      lane_out.linear = (s5_lambda == '0) ? s5_mag_linear : s5_min_linear;
      lane_out.level = level;
      lane_out.blend = (level_frac != '0);
      lane_out.level_frac = level_frac;
      lane_out.probes = s5_probes;
      if (s5_probes != PROBE_W'(1)) begin
        lane_out.probe_ds = s5_step_s;
        lane_out.probe_dt = s5_step_t;
      end
    end
  end
endmodule
