// Texture filter. Every lane weights the four texels of its footprint in FP32,
// scales the result by its level weight, adds the fine and coarse terms of a
// probe and sums the probes of its quad. A pass without a cube corner skips the
// corner stages when they are empty. On the last pass the sum is scaled by
// 1/N, rounded once to FP16 and sent to result return, and the quad's
// descriptor and sampler entries are unpinned.
module abt_filter
  import abt_pkg::*;
  import abt_filter_fp_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          abt_stream_if.sink     pass_in,
          abt_stream_if.source   result_out,
          abt_dsc_side_if.filter side
);

  localparam int unsigned TEXELS_PER_LANE = TEXELS_PER_PASS / LANES;
  localparam int unsigned WEIGHT_ONE = 1 << SUBTEXEL_W;
  localparam int unsigned LEVEL_ONE = 1 << LOD_FRAC_W;

  // Pass pipeline after the input register: weights at 0, cube corner values at
  // 6, products at 8, pair sums at 10, bilinear value at 12, level term at 14
  // and probe value at 16
  localparam int unsigned STAGE_WEIGHT = 0;
  localparam int unsigned STAGE_CORNER_SUM = 2;
  localparam int unsigned STAGE_CORNER = 6;
  localparam int unsigned STAGE_FILTERED = 12;
  localparam int unsigned STAGE_LEVEL = 14;
  localparam int unsigned STAGE_PROBE = 16;
  localparam int unsigned STAGES = STAGE_PROBE + 1;

  // Quad pipeline after the accumulator: the 1/N product takes two stages
  localparam int unsigned SCALE_STAGES = 2;

  // 1/N for N probes with 16 fraction bits, round to nearest
  localparam logic [MAX_ANISO:1][16:0] INV_PROBES = {
    17'd4096,
    17'd4369,
    17'd4681,
    17'd5041,
    17'd5461,
    17'd5958,
    17'd6554,
    17'd7282,
    17'd8192,
    17'd9362,
    17'd10923,
    17'd13107,
    17'd16384,
    17'd21845,
    17'd32768,
    17'd65536
  };

  localparam logic [31:0] FP32_NEG_ZERO = 32'h8000_0000;
  localparam logic [31:0] FP32_ONE_THIRD = 32'h3EAA_AAAB;

  typedef logic [LANES-1:0][CHANNELS-1:0][FP32_W-1:0] quad_rgba_t;

  typedef struct packed {
    pass_mark_t      mark;
    pass_info_t      info;
    logic            xlate_fault;
    logic [VA_W-1:0] fault_va;
    logic            border_bad;
    logic            data_error;
  } pass_meta_t;

  typedef struct packed {
    quad_id_t               id;
    status_e                status;
    logic                   xlate_fault;
    logic [VA_W-1:0]        fault_va;
    logic [LANES-1:0]       has;
    logic                   border_bad;
    logic                   data_error;
    logic [DSC_ENTRY_W-1:0] desc_entry;
    logic [DSC_ENTRY_W-1:0] samp_entry;
  } quad_meta_t;

  logic advance;
  logic move;
  logic hazard;
  logic corner_skip;

  pass_texel_t held;
  logic held_valid;

  logic [STAGES-1:0] stage_valid;
  pass_meta_t stage_meta[STAGES];

  logic [LANES-1:0][FP32_W-1:0] level_weight[STAGE_WEIGHT:STAGE_FILTERED];

  logic [LANES-1:0][FP32_W-1:0] level_weight_next;
  logic [TEXELS_PER_PASS-1:0][CHANNELS-1:0][FP32_W-1:0] tap_color_next;
  logic [TEXELS_PER_PASS-1:0][FP32_W-1:0] tap_weight_next;

  // Texels and weights wait for the cube corner average
  logic [TEXELS_PER_PASS-1:0][CHANNELS-1:0][FP32_W-1:0] tap_color[STAGE_WEIGHT:STAGE_CORNER];
  logic [TEXELS_PER_PASS-1:0][FP32_W-1:0] tap_weight[STAGE_WEIGHT:STAGE_CORNER];
  logic [LANES-1:0] corner_valid[STAGE_WEIGHT:STAGE_CORNER];
  logic [LANES-1:0][1:0] corner_tap[STAGE_WEIGHT:STAGE_CORNER];
  quad_rgba_t corner_own;
  quad_rgba_t corner_col;
  quad_rgba_t corner_row;
  quad_rgba_t corner_pair;
  quad_rgba_t corner_sum;
  quad_rgba_t corner_value;
  logic [TEXELS_PER_PASS-1:0][CHANNELS-1:0][FP32_W-1:0] mul_texel;
  logic [TEXELS_PER_PASS-1:0][CHANNELS-1:0][FP32_W-1:0] product;
  logic [LANES-1:0][1:0][CHANNELS-1:0][FP32_W-1:0] pair_sum;
  quad_rgba_t filtered;
  quad_rgba_t level_term;

  // Probe value: fine term held until its coarse partner arrives
  quad_rgba_t fine_term;
  quad_rgba_t probe_a;
  quad_rgba_t probe_b;
  quad_rgba_t probe_value;
  logic [LANES-1:0] probe_valid[STAGE_LEVEL+1:STAGE_PROBE];
  logic [LANES-1:0] probe_valid_next;
  logic [LANES-1:0] fine_hold;

  // Border colour copy with even parity
  logic [64:0] border_word;
  logic border_used;
  logic border_bad;

  // Accumulator of the quad in progress
  quad_rgba_t acc;
  logic [LANES-1:0] acc_has;
  logic [LANES-1:0][16:0] acc_inv_probes;
  status_e acc_status;
  logic acc_border_bad;
  logic acc_data_error;
  logic acc_xlate;
  logic [VA_W-1:0] acc_fault_va;

  add_part_t [LANES-1:0][CHANNELS-1:0] acc_part;
  add_part_t [LANES-1:0][CHANNELS-1:0] acc_part_next;
  quad_rgba_t acc_finished;
  logic [LANES-1:0] acc_fresh;
  logic [LANES-1:0] acc_has_next;
  logic [LANES-1:0][16:0] inv_probes_next;
  status_e status_next;
  logic border_bad_next;
  logic data_error_next;
  logic xlate_next;
  logic [VA_W-1:0] fault_va_next;

  // Quad scaled by 1/N, then rounded to FP16
  logic finish_valid;
  quad_meta_t finish_meta;
  logic [LANES-1:0][FP32_W-1:0] finish_factor;
  logic [SCALE_STAGES:0] scale_valid;
  quad_meta_t scale_meta[SCALE_STAGES+1];
  quad_rgba_t scale_sum;
  logic [LANES-1:0][FP32_W-1:0] scale_factor;
  quad_rgba_t scaled;

  result_t result_next;
  logic out_border_bad;
  logic out_data_error;
  logic [DSC_ENTRY_W-1:0] out_desc_entry;
  logic [DSC_ENTRY_W-1:0] out_samp_entry;

  // Pipeline control; every pass stage moves together, and the quad stages
  // after the accumulator keep moving while an add holds the passes
  assign move = !result_out.valid || result_out.ready;
  assign advance = move && !hazard;
  assign pass_in.ready = advance;

  // Corner skip
  // A pass without a cube corner has nothing to do until the products, so it moves from
  // the weight stage straight to the corner stage when no pass sits in between. Passes
  // behind it are at most at the weight stage, so order is kept.
  assign corner_skip = stage_valid[STAGE_WEIGHT] && (corner_valid[STAGE_WEIGHT] == '0)
      && (stage_valid[STAGE_CORNER-1:STAGE_WEIGHT+1] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid  <= 1'b0;
      stage_valid <= '0;
    end else if (advance) begin
      held_valid  <= pass_in.valid;
      stage_valid <= {stage_valid[STAGES-2:0], held_valid};
      if (corner_skip) begin
        stage_valid[STAGE_WEIGHT+1] <= 1'b0;
        stage_valid[STAGE_CORNER]   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      if (pass_in.valid) begin
        held <= pass_in.data;
      end
      stage_meta[0].mark <= held.mark;
      stage_meta[0].info <= held.info;
      stage_meta[0].xlate_fault <= held.xlate_fault;
      stage_meta[0].fault_va <= held.fault_va;
      stage_meta[0].border_bad <= border_bad;
      stage_meta[0].data_error <= (held.info.status == STATUS_DATA_ERROR);
      for (int stage = 1; stage < STAGES; stage++) begin
        stage_meta[stage] <= stage_meta[stage-1];
      end
      for (int stage = STAGE_WEIGHT + 1; stage <= STAGE_FILTERED; stage++) begin
        level_weight[stage] <= level_weight[stage-1];
      end
      for (int stage = STAGE_WEIGHT + 1; stage <= STAGE_CORNER; stage++) begin
        tap_color[stage] <= tap_color[stage-1];
        tap_weight[stage] <= tap_weight[stage-1];
        corner_valid[stage] <= corner_valid[stage-1];
        corner_tap[stage] <= corner_tap[stage-1];
      end
      if (corner_skip) begin
        stage_meta[STAGE_CORNER] <= stage_meta[STAGE_WEIGHT];
        level_weight[STAGE_CORNER] <= level_weight[STAGE_WEIGHT];
        tap_color[STAGE_CORNER] <= tap_color[STAGE_WEIGHT];
        tap_weight[STAGE_CORNER] <= tap_weight[STAGE_WEIGHT];
        corner_valid[STAGE_CORNER] <= corner_valid[STAGE_WEIGHT];
        corner_tap[STAGE_CORNER] <= corner_tap[STAGE_WEIGHT];
      end
    end
  end

  // Border colour copy, read as a pass enters; a sampler entry is never
  // rewritten while a quad that uses it is in flight
  abt_ram_1r1w #(
      .DEPTH(DSC_ENTRIES),
      .WIDTH(65)
  ) u_border_ram (
      .clk  (clk),
      .read (advance && pass_in.valid),
      .raddr(pass_in.data.info.samp_entry),
      .rdata(border_word),
      .write(side.border_valid),
      .waddr(side.border_entry),
      .wdata({^side.border_color, side.border_color})
  );

  always_comb begin
    border_used = 1'b0;
    for (int texel = 0; texel < TEXELS_PER_PASS; texel++) begin
      border_used = border_used || (held.texel[texel].valid && held.texel[texel].border);
    end
    border_bad = held_valid && !held.mark.null_pass && border_used && (^border_word);
  end

  // Texel selection, bilinear and level weights
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [SUBTEXEL_W:0] alpha_low;
      logic [SUBTEXEL_W:0] beta_low;
      logic [LOD_FRAC_W:0] level_fixed;
      alpha_low = (SUBTEXEL_W + 1)'(WEIGHT_ONE) - {1'b0, held.info.weight[lane].alpha};
      beta_low = (SUBTEXEL_W + 1)'(WEIGHT_ONE) - {1'b0, held.info.weight[lane].beta};
      level_fixed = (LOD_FRAC_W + 1)'(LEVEL_ONE);
      if (held.info.weight[lane].blend) begin
        level_fixed = held.info.weight[lane].coarse
            ? {1'b0, held.info.weight[lane].level_frac}
            : (LOD_FRAC_W + 1)'(LEVEL_ONE) - {1'b0, held.info.weight[lane].level_frac};
      end
      level_weight_next[lane] = uint_to_fp32(26'(level_fixed), 5'(LOD_FRAC_W));

      for (int j = 0; j < TEXELS_PER_LANE; j++) begin
        logic [2*SUBTEXEL_W+1:0] weight_fixed;
        tap_color_next[lane*TEXELS_PER_LANE+j] = held.color[lane*TEXELS_PER_LANE+j];
        if (held.texel[lane*TEXELS_PER_LANE+j].border) begin
          for (int channel = 0; channel < CHANNELS; channel++) begin
            tap_color_next[lane*TEXELS_PER_LANE+j][channel] =
                fp16_to_fp32(border_word[16*channel+:16]);
          end
        end
        case (j)
          0: weight_fixed = alpha_low * beta_low;
          1: weight_fixed = {1'b0, held.info.weight[lane].alpha} * beta_low;
          2: weight_fixed = alpha_low * {1'b0, held.info.weight[lane].beta};
          default:
          weight_fixed = {1'b0, held.info.weight[lane].alpha} * {1'b0, held.info.weight[lane].beta};
        endcase
        tap_weight_next[lane*TEXELS_PER_LANE+j] = uint_to_fp32(26'(weight_fixed), 5'd16);
        // Nearest takes texel 0 alone; the other products are -0 so the sums keep it exactly
        if (!held.info.weight[lane].linear) begin
          tap_weight_next[lane*TEXELS_PER_LANE+j] = (j == 0) ? FP32_ONE : 32'd0;
          if (j != 0) begin
            tap_color_next[lane*TEXELS_PER_LANE+j] = {CHANNELS{FP32_NEG_ZERO}};
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      level_weight[STAGE_WEIGHT] <= level_weight_next;
      tap_color[STAGE_WEIGHT] <= tap_color_next;
      tap_weight[STAGE_WEIGHT] <= tap_weight_next;
    end
  end

  // Cube corner: the texel off both edges is the mean of the three that meet there
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int lane = 0; lane < LANES; lane++) begin
        corner_valid[STAGE_WEIGHT][lane] <= 1'b0;
        corner_tap[STAGE_WEIGHT][lane]   <= '0;
        for (int j = 0; j < TEXELS_PER_LANE; j++) begin
          if (held.texel[lane*TEXELS_PER_LANE+j].corner && held.info.weight[lane].linear) begin
            corner_valid[STAGE_WEIGHT][lane] <= 1'b1;
            corner_tap[STAGE_WEIGHT][lane]   <= 2'(j);
          end
        end
      end
    end
  end

  // Taps by footprint position: own is diagonal, column neighbour shares the column
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [1:0] own;
      logic [1:0] col;
      logic [1:0] row;
      own = corner_tap[STAGE_WEIGHT][lane] ^ 2'd3;
      col = corner_tap[STAGE_WEIGHT][lane] ^ 2'd2;
      row = corner_tap[STAGE_CORNER_SUM][lane] ^ 2'd1;
      corner_own[lane] = tap_color[STAGE_WEIGHT][lane*TEXELS_PER_LANE+int'(own)];
      corner_col[lane] = tap_color[STAGE_WEIGHT][lane*TEXELS_PER_LANE+int'(col)];
      corner_row[lane] = tap_color[STAGE_CORNER_SUM][lane*TEXELS_PER_LANE+int'(row)];
    end
  end

  // Corner value replaces its texel before the products
  always_comb begin
    mul_texel = tap_color[STAGE_CORNER];
    for (int lane = 0; lane < LANES; lane++) begin
      if (corner_valid[STAGE_CORNER][lane]) begin
        mul_texel[lane*TEXELS_PER_LANE+int'(corner_tap[STAGE_CORNER][lane])] = corner_value[lane];
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_corner
    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      abt_filter_fadd u_pair_add (
          .clk(clk),
          .enable(advance),
          .a(corner_own[lane][channel]),
          .b(corner_col[lane][channel]),
          .sum(corner_pair[lane][channel])
      );

      abt_filter_fadd u_row_add (
          .clk(clk),
          .enable(advance),
          .a(corner_pair[lane][channel]),
          .b(corner_row[lane][channel]),
          .sum(corner_sum[lane][channel])
      );

      abt_filter_fmul u_third_mul (
          .clk(clk),
          .enable(advance),
          .a(corner_sum[lane][channel]),
          .b(FP32_ONE_THIRD),
          .product(corner_value[lane][channel])
      );
    end
  end

  // Bilinear products, pair sums and filtered value
  for (genvar texel = 0; texel < TEXELS_PER_PASS; texel++) begin : g_texel
    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      abt_filter_fmul u_weight_mul (
          .clk(clk),
          .enable(advance),
          .a(mul_texel[texel][channel]),
          .b(tap_weight[STAGE_CORNER][texel]),
          .product(product[texel][channel])
      );
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      for (genvar pair = 0; pair < 2; pair++) begin : g_pair
        abt_filter_fadd u_pair_add (
            .clk(clk),
            .enable(advance),
            .a(product[lane*TEXELS_PER_LANE+2*pair][channel]),
            .b(product[lane*TEXELS_PER_LANE+2*pair+1][channel]),
            .sum(pair_sum[lane][pair][channel])
        );
      end

      abt_filter_fadd u_final_add (
          .clk(clk),
          .enable(advance),
          .a(pair_sum[lane][0][channel]),
          .b(pair_sum[lane][1][channel]),
          .sum(filtered[lane][channel])
      );

      abt_filter_fmul u_level_mul (
          .clk(clk),
          .enable(advance),
          .a(filtered[lane][channel]),
          .b(level_weight[STAGE_FILTERED][lane]),
          .product(level_term[lane][channel])
      );

      abt_filter_fadd u_probe_add (
          .clk(clk),
          .enable(advance),
          .a(probe_a[lane][channel]),
          .b(probe_b[lane][channel]),
          .sum(probe_value[lane][channel])
      );

      abt_filter_fmul u_scale_mul (
          .clk(clk),
          .enable(move),
          .a(scale_sum[lane][channel]),
          .b(scale_factor[lane]),
          .product(scaled[lane][channel])
      );
    end
  end

  // Fine and coarse terms of a probe; a lane without blend adds -0 to keep its value
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (stage_meta[STAGE_LEVEL].info.weight[lane].blend) begin
          probe_a[lane][channel] = fine_term[lane][channel];
          probe_b[lane][channel] = level_term[lane][channel];
        end else begin
          probe_a[lane][channel] = level_term[lane][channel];
          probe_b[lane][channel] = FP32_NEG_ZERO;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic blend;
      logic coarse;
      blend = stage_meta[STAGE_LEVEL].info.weight[lane].blend;
      coarse = stage_meta[STAGE_LEVEL].info.weight[lane].coarse;
      probe_valid_next[lane] = stage_valid[STAGE_LEVEL] && !stage_meta[STAGE_LEVEL].mark.null_pass
          && stage_meta[STAGE_LEVEL].info.weight[lane].active && (!blend || coarse);
      fine_hold[lane] = stage_valid[STAGE_LEVEL] && blend && !coarse;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      probe_valid[STAGE_LEVEL+1] <= probe_valid_next;
      for (int stage = STAGE_LEVEL + 2; stage <= STAGE_PROBE; stage++) begin
        probe_valid[stage] <= probe_valid[stage-1];
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (fine_hold[lane]) begin
          fine_term[lane] <= level_term[lane];
        end
      end
    end
  end

  // Sum of the probes of a quad. The add takes two cycles, so a lane that adds
  // in two passes back to back holds the pass pipeline for one cycle.
  always_comb begin
    hazard = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      hazard = hazard || (stage_valid[STAGE_PROBE] && probe_valid[STAGE_PROBE][lane]
                          && acc_has[lane] && acc_fresh[lane]);
    end
  end

  always_comb begin
    acc_has_next = acc_has;
    inv_probes_next = acc_inv_probes;
    status_next = acc_status;
    border_bad_next = acc_border_bad || stage_meta[STAGE_PROBE].border_bad;
    data_error_next = acc_data_error || stage_meta[STAGE_PROBE].data_error;
    xlate_next = acc_xlate;
    fault_va_next = acc_fault_va;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        acc_part_next[lane][channel] = fadd_start(
            acc_has[lane] ? acc[lane][channel] : FP32_NEG_ZERO, probe_value[lane][channel]);
      end
      if (probe_valid[STAGE_PROBE][lane]) begin
        acc_has_next[lane] = 1'b1;
      end
      if (stage_meta[STAGE_PROBE].info.weight[lane].active) begin
        inv_probes_next[lane] = (stage_meta[STAGE_PROBE].info.weight[lane].probes == '0
            || stage_meta[STAGE_PROBE].info.weight[lane].probes > PROBE_W'(MAX_ANISO))
            ? INV_PROBES[1] : INV_PROBES[stage_meta[STAGE_PROBE].info.weight[lane].probes];
      end
    end
    if (stage_meta[STAGE_PROBE].xlate_fault && !acc_xlate) begin
      xlate_next = 1'b1;
      fault_va_next = stage_meta[STAGE_PROBE].fault_va;
    end
    if (status_rank(stage_meta[STAGE_PROBE].info.status) > status_rank(acc_status)) begin
      status_next = stage_meta[STAGE_PROBE].info.status;
    end
    if (border_bad_next && status_rank(STATUS_DATA_ERROR) > status_rank(status_next)) begin
      status_next = STATUS_DATA_ERROR;
    end
    if (xlate_next) begin
      status_next = STATUS_XLATE_FAULT;
    end
  end

  function automatic logic [2:0] status_rank(input status_e status);
    case (status)
      STATUS_XLATE_FAULT: return 3'd4;
      STATUS_BUS_ERROR: return 3'd3;
      STATUS_DATA_ERROR: return 3'd2;
      STATUS_DESC_ERROR: return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_has <= '0;
      acc_fresh <= '0;
      acc_status <= STATUS_OK;
      acc_border_bad <= 1'b0;
      acc_data_error <= 1'b0;
      acc_xlate <= 1'b0;
    end else begin
      acc_fresh <= '0;
      if (advance && stage_valid[STAGE_PROBE]) begin
        acc_fresh <= probe_valid[STAGE_PROBE];
        if (stage_meta[STAGE_PROBE].mark.last_pass) begin
          acc_has <= '0;
          acc_status <= STATUS_OK;
          acc_border_bad <= 1'b0;
          acc_data_error <= 1'b0;
          acc_xlate <= 1'b0;
        end else begin
          acc_has <= acc_has_next;
          acc_status <= status_next;
          acc_border_bad <= border_bad_next;
          acc_data_error <= data_error_next;
          acc_xlate <= xlate_next;
        end
      end
    end
  end

  // The sum is finished every cycle; it only changes after a new start
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        acc_finished[lane][channel] = fadd_finish(acc_part[lane][channel]);
      end
    end
  end

  always_ff @(posedge clk) begin
    acc <= acc_finished;
    if (advance && stage_valid[STAGE_PROBE]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (probe_valid[STAGE_PROBE][lane]) begin
          acc_part[lane] <= acc_part_next[lane];
        end
      end
      acc_inv_probes <= inv_probes_next;
      acc_fault_va   <= fault_va_next;
    end
  end

  // Quad end: finish the sum, then scale by 1/N
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_valid <= 1'b0;
      scale_valid  <= '0;
    end else if (move) begin
      finish_valid <= advance && stage_valid[STAGE_PROBE] && stage_meta[STAGE_PROBE].mark.last_pass;
      scale_valid <= {scale_valid[SCALE_STAGES-1:0], finish_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance && stage_valid[STAGE_PROBE] && stage_meta[STAGE_PROBE].mark.last_pass) begin
      for (int lane = 0; lane < LANES; lane++) begin
        finish_factor[lane] <= uint_to_fp32(26'(inv_probes_next[lane]), 5'd16);
      end
      finish_meta.id <= stage_meta[STAGE_PROBE].info.id;
      finish_meta.status <= status_next;
      finish_meta.xlate_fault <= xlate_next;
      finish_meta.fault_va <= fault_va_next;
      finish_meta.has <= acc_has_next;
      finish_meta.border_bad <= border_bad_next;
      finish_meta.data_error <= data_error_next;
      finish_meta.desc_entry <= stage_meta[STAGE_PROBE].info.desc_entry;
      finish_meta.samp_entry <= stage_meta[STAGE_PROBE].info.samp_entry;
    end
    if (move) begin
      if (finish_valid) begin
        scale_sum <= acc_finished;
        scale_factor <= finish_factor;
        scale_meta[0] <= finish_meta;
      end
      for (int stage = 1; stage <= SCALE_STAGES; stage++) begin
        scale_meta[stage] <= scale_meta[stage-1];
      end
    end
  end

  // FP16 rounding and result
  always_comb begin
    result_next.id = scale_meta[SCALE_STAGES].id;
    result_next.status = scale_meta[SCALE_STAGES].status;
    result_next.xlate_fault = scale_meta[SCALE_STAGES].xlate_fault;
    result_next.fault_va = '0;
    if (scale_meta[SCALE_STAGES].xlate_fault) begin
      result_next.fault_va = scale_meta[SCALE_STAGES].fault_va;
    end
    result_next.data = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (scale_meta[SCALE_STAGES].status == STATUS_OK && scale_meta[SCALE_STAGES].has[lane]
            && scale_meta[SCALE_STAGES].id.lane_mask[lane]) begin
          result_next.data[(lane*CHANNELS+channel)*FP16_W+:FP16_W] =
              fp32_to_fp16(scaled[lane][channel]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_out.valid <= 1'b0;
      side.unpin_valid <= 1'b0;
      side.border_error_valid <= 1'b0;
    end else begin
      if (move) begin
        result_out.valid <= scale_valid[SCALE_STAGES];
      end
      side.unpin_valid <= result_out.valid && result_out.ready;
      side.border_error_valid <= result_out.valid && result_out.ready && out_border_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (move && scale_valid[SCALE_STAGES]) begin
      result_out.data <= result_next;
      out_border_bad  <= scale_meta[SCALE_STAGES].border_bad;
      out_data_error  <= scale_meta[SCALE_STAGES].data_error;
      out_desc_entry  <= scale_meta[SCALE_STAGES].desc_entry;
      out_samp_entry  <= scale_meta[SCALE_STAGES].samp_entry;
    end
    // A border fault is recorded only when it decided the status and no other data error did
    if (result_out.valid && result_out.ready) begin
      side.unpin_desc_entry <= out_desc_entry;
      side.unpin_samp_entry <= out_samp_entry;
      side.border_error_desc_entry <= out_desc_entry;
      side.border_error_samp_entry <= out_samp_entry;
      side.border_error_id <= result_out.data.id;
      side.border_error_record <= (result_out.data.status == STATUS_DATA_ERROR) && !out_data_error;
    end
  end

endmodule
