// Texture filter. Each texel's weight is the exact product of its bilinear and
// level weights, with a cube corner folded into the other three taps, and every
// texel channel is multiplied by it exactly. The products of a lane and channel
// are summed without loss over the passes of the quad, and on the last pass the
// sum is divided by 3 N D with one table constant and rounded once to FP16.
// The result goes to result return, and the quad's descriptor and sampler
// entries are unpinned. The pipeline stalls as a whole on the registered ready of
// the output skid buffer, copied once per register block or group of bits.
module abt_filter
  import abt_pkg::*;
  import abt_filter_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          abt_stream_if.sink     pass_in,
          abt_stream_if.source   result_out,
          abt_dsc_side_if.filter side
);

  localparam int unsigned TEXELS_PER_LANE = TEXELS_PER_PASS / LANES;
  localparam int unsigned TERMS = TEXELS_PER_LANE + 1;
  localparam int unsigned WEIGHT_ONE = 1 << SUBTEXEL_W;
  localparam int unsigned LEVEL_ONE = 1 << LOD_FRAC_W;
  localparam int unsigned BILINEAR_ONE = WEIGHT_ONE * WEIGHT_ONE;

  // Pass stages after the input register: folded weights at 0, weights at 1,
  // products at 2 and 3 (tap), aligned products at 4 and the pass sum at 5
  // (sum). The quad total follows at 6, then three end stages (round).
  localparam int unsigned STAGE_WEIGHT = 1;
  localparam int unsigned STAGE_PRODUCT = 3;
  localparam int unsigned STAGE_PASS_SUM = 5;
  localparam int unsigned STAGES = STAGE_PASS_SUM + 1;
  localparam int unsigned END_STAGES = 4;

  typedef texel_term_t [CHANNELS-1:0] rgba_term_t;
  typedef rgba_term_t [TEXELS_PER_PASS-1:0] pass_terms_t;

  // Copies of the stall enable, each for a few hundred flops at most: the valid flags,
  // groups of the input pass, the pass fields of each stage, two blocks and groups of
  // terms at the weight stages, and the tap, sum, round and end registers
  localparam int unsigned COPY_GROUP_W = 256;
  localparam int unsigned HELD_GROUPS = ($bits(pass_texel_t) + COPY_GROUP_W - 1) / COPY_GROUP_W;
  localparam int unsigned TERM_GROUPS = ($bits(pass_terms_t) + COPY_GROUP_W - 1) / COPY_GROUP_W;
  localparam int unsigned TAPS = TEXELS_PER_PASS + LANES;
  localparam int unsigned SUMS = LANES * CHANNELS;
  localparam int unsigned CONTROL_COPY = 0;
  localparam int unsigned HELD_COPY = CONTROL_COPY + 1;
  localparam int unsigned META_COPY = HELD_COPY + HELD_GROUPS;
  localparam int unsigned FOLD_COPY = META_COPY + STAGES;
  localparam int unsigned FOLD_TERM_COPY = FOLD_COPY + 2;
  localparam int unsigned WEIGHT_COPY = FOLD_TERM_COPY + TERM_GROUPS;
  localparam int unsigned WEIGHT_TERM_COPY = WEIGHT_COPY + 3;
  localparam int unsigned TAP_COPY = WEIGHT_TERM_COPY + TERM_GROUPS;
  localparam int unsigned SUM_COPY = TAP_COPY + TAPS * TAP_ENABLES;
  localparam int unsigned ROUND_COPY = SUM_COPY + SUMS * SUM_ENABLES;
  localparam int unsigned END_COPY = ROUND_COPY + SUMS * ROUND_ENABLES;
  localparam int unsigned COPIES = END_COPY + END_STAGES;
  typedef special_t [LANES-1:0][CHANNELS-1:0] quad_special_t;

  typedef struct packed {
    pass_mark_t      mark;
    pass_info_t      info;
    logic            xlate_fault;
    logic [VA_W-1:0] fault_va;
    logic            border_bad;
    logic            data_error;
  } pass_meta_t;

  typedef struct packed {
    quad_id_t                             id;
    status_e                              status;
    logic                                 xlate_fault;
    logic [VA_W-1:0]                      fault_va;
    logic [LANES-1:0]                     has;
    logic [LANES-1:0][PROBE_W-1:0]        probes;
    logic [CHANNELS-1:0][DENOM_SEL_W-1:0] denom;
    logic                                 border_bad;
    logic                                 data_error;
    logic [DSC_ENTRY_W-1:0]               desc_entry;
    logic [DSC_ENTRY_W-1:0]               samp_entry;
  } quad_meta_t;

  // Result with the entries it unpins, held in the output skid buffer
  typedef struct packed {
    result_t                result;
    logic                   border_bad;
    logic                   data_error;
    logic [DSC_ENTRY_W-1:0] desc_entry;
    logic [DSC_ENTRY_W-1:0] samp_entry;
  } exit_t;

  logic [COPIES-1:0] advance;

  pass_texel_t held;
  logic held_valid;

  logic [STAGES-1:0] stage_valid;
  pass_meta_t stage_meta[STAGES];

  // Border colour copy with even parity
  logic [64:0] border_word;
  logic border_used;
  logic border_bad;
  rgba_term_t border_term;

  // Folded weights
  logic [TEXELS_PER_PASS-1:0][FOLDED_W-1:0] fold_next;
  logic [TEXELS_PER_PASS-1:0] footprint_next;
  logic [LANES-1:0][LEVEL_WEIGHT_W-1:0] level_next;

  logic [TEXELS_PER_PASS-1:0][FOLDED_W-1:0] fold;
  logic [TEXELS_PER_PASS-1:0] fold_footprint;
  logic [TEXELS_PER_PASS-1:0] fold_border;
  logic [LANES-1:0][LEVEL_WEIGHT_W-1:0] fold_level;
  pass_terms_t fold_term;
  rgba_term_t fold_border_term;

  // Weights and flags
  logic [TEXELS_PER_PASS-1:0][WEIGHT_W-1:0] weight_next;
  logic [LANES-1:0][WEIGHT_W-1:0] border_weight_next;
  quad_special_t special_next;

  logic [TEXELS_PER_PASS-1:0][WEIGHT_W-1:0] weight;
  logic [LANES-1:0][WEIGHT_W-1:0] border_weight;
  pass_terms_t weight_term;
  rgba_term_t weight_border_term;
  quad_special_t special[STAGE_WEIGHT:STAGE_PRODUCT];
  logic merge;
  logic [CHANNELS-1:0][SCALE_SHIFT_W-1:0] border_scale;

  // Products and sums
  product_t [TEXELS_PER_PASS-1:0][CHANNELS-1:0] product;
  product_t [LANES-1:0][CHANNELS-1:0] border_product;
  logic signed [ACC_W-1:0] total[LANES][CHANNELS];
  quad_special_t total_special;
  logic [LANES-1:0][CHANNELS-1:0][FP16_W-1:0] half;

  // Quad status while its passes arrive
  logic [LANES-1:0] acc_has;
  logic [LANES-1:0][PROBE_W-1:0] acc_probes;
  status_e acc_status;
  logic acc_border_bad;
  logic acc_data_error;
  logic acc_xlate;
  logic [VA_W-1:0] acc_fault_va;

  logic [LANES-1:0] has_next;
  logic [LANES-1:0][PROBE_W-1:0] probes_next;
  status_e status_next;
  logic border_bad_next;
  logic data_error_next;
  logic xlate_next;
  logic [VA_W-1:0] fault_va_next;

  // Finished quads: total at 0, then the round stages
  logic [END_STAGES-1:0] end_valid;
  quad_meta_t end_meta[END_STAGES];

  result_t result_next;
  exit_t exit_next;
  exit_t exit_out;
  logic out_border_bad;
  logic out_data_error;
  logic [DSC_ENTRY_W-1:0] out_desc_entry;
  logic [DSC_ENTRY_W-1:0] out_samp_entry;

  // Pipeline control; every stage moves together
  assign pass_in.ready = advance[CONTROL_COPY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid  <= 1'b0;
      stage_valid <= '0;
    end else if (advance[CONTROL_COPY]) begin
      held_valid  <= pass_in.valid;
      stage_valid <= {stage_valid[STAGES-2:0], held_valid};
    end
  end

  abt_stage_reg #(
      .payload_t(pass_texel_t),
      .GROUP_W  (COPY_GROUP_W)
  ) u_held (
      .clk   (clk),
      .enable(advance[HELD_COPY+:HELD_GROUPS] & {HELD_GROUPS{pass_in.valid}}),
      .d     (pass_in.data),
      .q     (held)
  );

  always_ff @(posedge clk) begin
    if (advance[META_COPY]) begin
      stage_meta[0].mark <= held.mark;
      stage_meta[0].info <= held.info;
      stage_meta[0].xlate_fault <= held.xlate_fault;
      stage_meta[0].fault_va <= held.fault_va;
      stage_meta[0].border_bad <= border_bad;
      stage_meta[0].data_error <= (held.info.status == STATUS_DATA_ERROR);
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (advance[META_COPY+stage]) begin
        stage_meta[stage] <= stage_meta[stage-1];
      end
    end
  end

  // Border colour copy, read as a pass with a border texel enters; a sampler entry
  // is never rewritten while a quad that uses it is in flight. A null pass names
  // sampler entry 0 whether or not it was ever written, so it reads nothing.
  logic border_read;

  always_comb begin
    border_read = 1'b0;
    for (int texel = 0; texel < TEXELS_PER_PASS; texel++) begin
      border_read = border_read || pass_in.data.texel[texel].border;
    end
    border_read = border_read && advance[CONTROL_COPY] && pass_in.valid
                  && !pass_in.data.mark.null_pass;
  end

  abt_ram_1r1w #(
      .DEPTH(DSC_ENTRIES),
      .WIDTH(65)
  ) u_border_ram (
      .clk  (clk),
      .read (border_read),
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
    for (int channel = 0; channel < CHANNELS; channel++) begin
      border_term[channel] = fp16_term(border_word[FP16_W*channel+:FP16_W]);
    end
  end

  // Bilinear weights, cube corner fold and level weight
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic in_pass;
      logic [SUBTEXEL_W:0] alpha_low;
      logic [SUBTEXEL_W:0] beta_low;
      logic [SUBTEXEL_W:0] alpha_high;
      logic [SUBTEXEL_W:0] beta_high;
      logic [TEXELS_PER_LANE-1:0][BILINEAR_W-1:0] bilinear;
      logic corner;
      logic [1:0] corner_tap;
      in_pass = held_valid && !held.mark.null_pass && held.info.weight[lane].active;
      alpha_low = (SUBTEXEL_W + 1)'(WEIGHT_ONE) - {1'b0, held.info.weight[lane].alpha};
      beta_low = (SUBTEXEL_W + 1)'(WEIGHT_ONE) - {1'b0, held.info.weight[lane].beta};
      alpha_high = {1'b0, held.info.weight[lane].alpha};
      beta_high = {1'b0, held.info.weight[lane].beta};
      bilinear[0] = alpha_low * beta_low;
      bilinear[1] = alpha_high * beta_low;
      bilinear[2] = alpha_low * beta_high;
      bilinear[3] = alpha_high * beta_high;
      if (!held.info.weight[lane].linear) begin
        bilinear = '0;
        bilinear[0] = BILINEAR_W'(BILINEAR_ONE);
      end

      corner = 1'b0;
      corner_tap = '0;
      for (int j = 0; j < TEXELS_PER_LANE; j++) begin
        if (held.texel[lane*TEXELS_PER_LANE+j].corner && held.info.weight[lane].linear) begin
          corner = 1'b1;
          corner_tap = 2'(j);
        end
      end

      // The corner's third goes to each of the other three taps, so all weights carry a factor 3
      for (int j = 0; j < TEXELS_PER_LANE; j++) begin
        logic [FOLDED_W-1:0] folded;
        folded = FOLDED_W'(3 * bilinear[j]);
        if (corner) begin
          folded = folded + FOLDED_W'(bilinear[corner_tap]);
        end
        footprint_next[lane*TEXELS_PER_LANE+j] = in_pass && (held.info.weight[lane].linear
            ? !(corner && corner_tap == 2'(j)) : (j == 0));
        fold_next[lane*TEXELS_PER_LANE+j] = footprint_next[lane*TEXELS_PER_LANE+j] ? folded : '0;
      end

      level_next[lane] = LEVEL_WEIGHT_W'(LEVEL_ONE);
      if (held.info.weight[lane].blend) begin
        level_next[lane] = held.info.weight[lane].coarse
            ? {1'b0, held.info.weight[lane].level_frac}
            : LEVEL_WEIGHT_W'(LEVEL_ONE) - {1'b0, held.info.weight[lane].level_frac};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance[FOLD_COPY]) begin
      fold <= fold_next;
      fold_footprint <= footprint_next;
      for (int texel = 0; texel < TEXELS_PER_PASS; texel++) begin
        fold_border[texel] <= held.texel[texel].border;
      end
    end
    if (advance[FOLD_COPY+1]) begin
      fold_level <= level_next;
      fold_border_term <= border_term;
    end
  end

  abt_stage_reg #(
      .payload_t(pass_terms_t),
      .GROUP_W  (COPY_GROUP_W)
  ) u_fold_term (
      .clk   (clk),
      .enable(advance[FOLD_TERM_COPY+:TERM_GROUPS]),
      .d     (held.color),
      .q     (fold_term)
  );

  // Weights; border taps are weighed together against the one border colour
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [FOLDED_W+1:0] border_fold;
      border_fold = '0;
      for (int j = 0; j < TEXELS_PER_LANE; j++) begin
        int texel;
        texel = lane * TEXELS_PER_LANE + j;
        weight_next[texel] = WEIGHT_W'(fold[texel] * fold_level[lane]);
        if (fold_border[texel]) begin
          weight_next[texel] = '0;
          border_fold = border_fold + (FOLDED_W + 2)'(fold[texel]);
        end
      end
      border_weight_next[lane] = WEIGHT_W'(border_fold * fold_level[lane]);
    end
  end

  // Infinity and NaN flags of the pass; an infinity times a zero weight is a NaN
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        special_next[lane][channel] = '0;
        for (int j = 0; j < TEXELS_PER_LANE; j++) begin
          int   texel;
          logic is_nan;
          logic is_inf;
          logic sign;
          logic zero_weight;
          texel  = lane * TEXELS_PER_LANE + j;
          is_nan = fold_term[texel][channel].is_nan;
          is_inf = fold_term[texel][channel].is_inf;
          sign   = fold_term[texel][channel].sign;
          if (fold_border[texel]) begin
            is_nan = fold_border_term[channel].is_nan;
            is_inf = fold_border_term[channel].is_inf;
            sign   = fold_border_term[channel].sign;
          end
          zero_weight = (fold[texel] == '0) || (fold_level[lane] == '0);
          if (fold_footprint[texel]) begin
            if (is_nan || (is_inf && zero_weight)) begin
              special_next[lane][channel].nan = 1'b1;
            end else if (is_inf && !sign) begin
              special_next[lane][channel].pos_inf = 1'b1;
            end else if (is_inf) begin
              special_next[lane][channel].neg_inf = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int texel = 0; texel < TEXELS_PER_PASS; texel++) begin
      if (advance[WEIGHT_COPY+int'(texel>=TEXELS_PER_PASS/2)]) begin
        weight[texel] <= weight_next[texel];
      end
    end
    if (advance[WEIGHT_COPY+2]) begin
      border_weight <= border_weight_next;
      weight_border_term <= fold_border_term;
      special[STAGE_WEIGHT] <= special_next;
      for (int stage = STAGE_WEIGHT + 1; stage <= STAGE_PRODUCT; stage++) begin
        special[stage] <= special[stage-1];
      end
    end
  end

  abt_stage_reg #(
      .payload_t(pass_terms_t),
      .GROUP_W  (COPY_GROUP_W)
  ) u_weight_term (
      .clk   (clk),
      .enable(advance[WEIGHT_TERM_COPY+:TERM_GROUPS]),
      .d     (fold_term),
      .q     (weight_term)
  );

  // Channel denominators of the format
  function automatic logic [DENOM_SEL_W-1:0] denom_select(input format_e format, input logic srgb,
                                                          input int channel);
    case (format)
      FMT_RGB10A2: return (channel == CHANNELS - 1) ? DENOM_UNORM2 : DENOM_UNORM10;
      FMT_RG16F, FMT_RGBA16F, FMT_R32F, FMT_BC6H_UF16, FMT_BC6H_SF16: return DENOM_ONE;
      default: return (srgb && channel < CHANNELS - 1) ? DENOM_ONE : DENOM_UNORM8;
    endcase
  endfunction

  always_comb begin
    merge = stage_meta[STAGE_WEIGHT].info.format == FMT_R32F;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      border_scale[channel] =
          SCALE_SHIFT_W'(DENOM_SHIFT[denom_select(stage_meta[STAGE_WEIGHT].info.format,
                                                  stage_meta[STAGE_WEIGHT].info.srgb, channel)]);
    end
  end

  // Texel and border products
  for (genvar texel = 0; texel < TEXELS_PER_PASS; texel++) begin : g_tap
    abt_filter_tap u_tap (
        .clk        (clk),
        .enable     (advance[TAP_COPY+texel*TAP_ENABLES+:TAP_ENABLES]),
        .weight     (weight[texel]),
        .term       (weight_term[texel]),
        .merge      (merge),
        .scale_shift('0),
        .product    (product[texel])
    );
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    abt_filter_tap u_border_tap (
        .clk        (clk),
        .enable     (advance[TAP_COPY+(TEXELS_PER_PASS+lane)*TAP_ENABLES+:TAP_ENABLES]),
        .weight     (border_weight[lane]),
        .term       (weight_border_term),
        .merge      (1'b0),
        .scale_shift(border_scale),
        .product    (border_product[lane])
    );

    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      product_t terms[TERMS];

      always_comb begin
        for (int j = 0; j < TEXELS_PER_LANE; j++) begin
          terms[j] = product[lane*TEXELS_PER_LANE+j][channel];
        end
        terms[TEXELS_PER_LANE] = border_product[lane][channel];
      end

      abt_filter_sum #(
          .TERMS(TERMS)
      ) u_sum (
          .clk          (clk),
          .rst_n        (rst_n),
          .enable       (advance[SUM_COPY+(lane*CHANNELS+channel)*SUM_ENABLES+:SUM_ENABLES]),
          .valid        (stage_valid[STAGE_PRODUCT]),
          .product      (terms),
          .special      (special[STAGE_PRODUCT][lane][channel]),
          .last         (stage_valid[STAGE_PRODUCT] && stage_meta[STAGE_PRODUCT].mark.last_pass),
          .total        (total[lane][channel]),
          .total_special(total_special[lane][channel])
      );

      abt_filter_round u_round (
          .clk    (clk),
          .enable (advance[ROUND_COPY+(lane*CHANNELS+channel)*ROUND_ENABLES+:ROUND_ENABLES]),
          .total  (total[lane][channel]),
          .special(total_special[lane][channel]),
          .probes (end_meta[0].probes[lane]),
          .denom  (end_meta[0].denom[channel]),
          .half   (half[lane][channel])
      );
    end
  end

  // Quad status and lanes, gathered as each pass reaches the pass sum
  always_comb begin
    pass_meta_t meta;
    meta = stage_meta[STAGE_PASS_SUM];
    has_next = acc_has;
    probes_next = acc_probes;
    status_next = acc_status;
    border_bad_next = acc_border_bad || meta.border_bad;
    data_error_next = acc_data_error || meta.data_error;
    xlate_next = acc_xlate;
    fault_va_next = acc_fault_va;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!meta.mark.null_pass && meta.info.weight[lane].active) begin
        has_next[lane] = 1'b1;
        probes_next[lane] = meta.info.weight[lane].probes;
      end
    end
    if (meta.xlate_fault && !acc_xlate) begin
      xlate_next = 1'b1;
      fault_va_next = meta.fault_va;
    end
    if (status_rank(meta.info.status) > status_rank(acc_status)) begin
      status_next = meta.info.status;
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
      acc_status <= STATUS_OK;
      acc_border_bad <= 1'b0;
      acc_data_error <= 1'b0;
      acc_xlate <= 1'b0;
    end else if (advance[CONTROL_COPY] && stage_valid[STAGE_PASS_SUM]) begin
      if (stage_meta[STAGE_PASS_SUM].mark.last_pass) begin
        acc_has <= '0;
        acc_status <= STATUS_OK;
        acc_border_bad <= 1'b0;
        acc_data_error <= 1'b0;
        acc_xlate <= 1'b0;
      end else begin
        acc_has <= has_next;
        acc_status <= status_next;
        acc_border_bad <= border_bad_next;
        acc_data_error <= data_error_next;
        acc_xlate <= xlate_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance[CONTROL_COPY] && stage_valid[STAGE_PASS_SUM]) begin
      acc_probes   <= probes_next;
      acc_fault_va <= fault_va_next;
    end
  end

  // Finished quads; the total sits in the sum units at end stage 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_valid <= '0;
    end else if (advance[CONTROL_COPY]) begin
      end_valid <= {
        end_valid[END_STAGES-2:0],
        stage_valid[STAGE_PASS_SUM] && stage_meta[STAGE_PASS_SUM].mark.last_pass
      };
    end
  end

  always_ff @(posedge clk) begin
    if (advance[END_COPY]) begin
      if (stage_valid[STAGE_PASS_SUM] && stage_meta[STAGE_PASS_SUM].mark.last_pass) begin
        end_meta[0].id <= stage_meta[STAGE_PASS_SUM].info.id;
        end_meta[0].status <= status_next;
        end_meta[0].xlate_fault <= xlate_next;
        end_meta[0].fault_va <= fault_va_next;
        end_meta[0].has <= has_next;
        end_meta[0].probes <= probes_next;
        end_meta[0].border_bad <= border_bad_next;
        end_meta[0].data_error <= data_error_next;
        end_meta[0].desc_entry <= stage_meta[STAGE_PASS_SUM].info.desc_entry;
        end_meta[0].samp_entry <= stage_meta[STAGE_PASS_SUM].info.samp_entry;
        for (int channel = 0; channel < CHANNELS; channel++) begin
          end_meta[0].denom[channel] <= denom_select(stage_meta[STAGE_PASS_SUM].info.format,
                                                     stage_meta[STAGE_PASS_SUM].info.srgb, channel);
        end
      end
    end
    for (int stage = 1; stage < END_STAGES; stage++) begin
      if (advance[END_COPY+stage]) begin
        end_meta[stage] <= end_meta[stage-1];
      end
    end
  end

  // Result
  always_comb begin
    result_next.id = end_meta[END_STAGES-1].id;
    result_next.status = end_meta[END_STAGES-1].status;
    result_next.xlate_fault = end_meta[END_STAGES-1].xlate_fault;
    result_next.fault_va = end_meta[END_STAGES-1].xlate_fault ? end_meta[END_STAGES-1].fault_va : '0;
    result_next.data = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (end_meta[END_STAGES-1].status == STATUS_OK && end_meta[END_STAGES-1].has[lane]
          && end_meta[END_STAGES-1].id.lane_mask[lane]) begin
        result_next.data[lane*CHANNELS*FP16_W+:CHANNELS*FP16_W] = half[lane];
      end
    end
  end

  assign exit_next = '{
          result: result_next,
          border_bad: end_meta[END_STAGES-1].border_bad,
          data_error: end_meta[END_STAGES-1].data_error,
          desc_entry: end_meta[END_STAGES-1].desc_entry,
          samp_entry: end_meta[END_STAGES-1].samp_entry
      };

  abt_skid_wide #(
      .payload_t(exit_t),
      .READY_COPIES(COPIES)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(end_valid[END_STAGES-1]),
      .in_ready(advance),
      .in_data(exit_next),
      .out_valid(result_out.valid),
      .out_ready(result_out.ready),
      .out_data(exit_out)
  );

  assign result_out.data = exit_out.result;
  assign out_border_bad  = exit_out.border_bad;
  assign out_data_error  = exit_out.data_error;
  assign out_desc_entry  = exit_out.desc_entry;
  assign out_samp_entry  = exit_out.samp_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side.unpin_valid <= 1'b0;
      side.border_error_valid <= 1'b0;
    end else begin
      side.unpin_valid <= result_out.valid && result_out.ready;
      side.border_error_valid <= result_out.valid && result_out.ready && out_border_bad;
    end
  end

  always_ff @(posedge clk) begin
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
