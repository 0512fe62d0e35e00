// Format decode. Each of the 16 texels of a pass has a texel unit that picks its
// bits out of the bank row that DAT delivered for it, expanding BC blocks to
// 8-bit RGBA on the way, and in the second stage converts the texel word to the
// exact channel terms of the filter. The pass is registered on entry, after
// selection and in the output skid buffer, and the registers move together on
// the buffer's registered ready, copied once per group of bits.
module abt_decode
  import abt_pkg::*;
  import abt_filter_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          abt_stream_if.sink   pass_in,
          abt_stream_if.source pass_out
);

  typedef struct packed {
    pass_mark_t                       mark;
    pass_info_t                       info;
    logic                             xlate_fault;
    logic [VA_W-1:0]                  fault_va;
    texel_ref_t [TEXELS_PER_PASS-1:0] texel;
  } selected_t;

  // Copies of the stall enable: the valid flags, then the groups of each register,
  // then one per lane for the selected words of its texel units
  localparam int unsigned COPY_GROUP_W = 256;
  localparam int unsigned HELD_GROUPS = ($bits(pass_raw_t) + COPY_GROUP_W - 1) / COPY_GROUP_W;
  localparam int unsigned PICKED_GROUPS = ($bits(selected_t) + COPY_GROUP_W - 1) / COPY_GROUP_W;
  localparam int unsigned CONTROL_COPY = 0;
  localparam int unsigned HELD_COPY = CONTROL_COPY + 1;
  localparam int unsigned PICKED_COPY = HELD_COPY + HELD_GROUPS;
  localparam int unsigned WORD_COPY = PICKED_COPY + PICKED_GROUPS;
  localparam int unsigned COPIES = WORD_COPY + LANES;

  // Format and sRGB flag of the pass, copied once per lane's texels, because
  // their decode selects in every texel's muxes
  localparam int unsigned TEXELS_PER_LANE = TEXELS_PER_PASS / LANES;
  localparam int unsigned KIND_W = $bits(format_e) + 1;

  pass_raw_t                            held;
  logic                                 held_valid;
  selected_t                            selected;
  selected_t                            picked;
  logic                                 picked_valid;
  logic        [COPIES-1:0]             advance;
  pass_texel_t                          decoded;
  logic        [ LANES-1:0][KIND_W-1:0] held_kind;
  logic        [ LANES-1:0][KIND_W-1:0] picked_kind;

  // Pipeline control
  assign pass_in.ready = advance[CONTROL_COPY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid   <= 1'b0;
      picked_valid <= 1'b0;
    end else if (advance[CONTROL_COPY]) begin
      held_valid   <= pass_in.valid;
      picked_valid <= held_valid;
    end
  end

  abt_stage_reg #(
      .payload_t(pass_raw_t),
      .GROUP_W  (COPY_GROUP_W)
  ) u_held (
      .clk   (clk),
      .enable(advance[HELD_COPY+:HELD_GROUPS] & {HELD_GROUPS{pass_in.valid}}),
      .d     (pass_in.data),
      .q     (held)
  );

  abt_stage_reg #(
      .payload_t(selected_t),
      .GROUP_W  (COPY_GROUP_W)
  ) u_picked (
      .clk   (clk),
      .enable(advance[PICKED_COPY+:PICKED_GROUPS] & {PICKED_GROUPS{held_valid}}),
      .d     (selected),
      .q     (picked)
  );

  abt_reg_copies #(
      .COPIES(LANES),
      .WIDTH (KIND_W)
  ) u_held_kind (
      .clk(clk),
      .rst_n(rst_n),
      .next ((advance[CONTROL_COPY] && pass_in.valid)
          ? {pass_in.data.info.format, pass_in.data.info.srgb} : held_kind[0]),
      .copy(held_kind)
  );

  abt_reg_copies #(
      .COPIES(LANES),
      .WIDTH (KIND_W)
  ) u_picked_kind (
      .clk  (clk),
      .rst_n(rst_n),
      .next ((advance[CONTROL_COPY] && held_valid) ? held_kind[0] : picked_kind[0]),
      .copy (picked_kind)
  );

  abt_skid_wide #(
      .payload_t(pass_texel_t),
      .READY_COPIES(COPIES)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(picked_valid),
      .in_ready(advance),
      .in_data(decoded),
      .out_valid(pass_out.valid),
      .out_ready(pass_out.ready),
      .out_data(pass_out.data)
  );

  // Pass fields that skip the texel units
  always_comb begin
    selected.mark = held.mark;
    selected.info = held.info;
    selected.xlate_fault = held.xlate_fault;
    selected.fault_va = held.fault_va;
    selected.texel = held.texel;
  end

  // Texel units, each lane's four on the lane's copies of the kind and the enable
  texel_term_t [TEXELS_PER_PASS-1:0][CHANNELS-1:0] terms;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar j = 0; j < TEXELS_PER_LANE; j++) begin : g_texel
      localparam int unsigned TEXEL = lane * TEXELS_PER_LANE + j;

      abt_decode_texel u_texel (
          .clk(clk),
          .enable(advance[WORD_COPY+lane] && held_valid),
          .bank_row(held.raw[TEXEL]),
          .row_word(held.texel[TEXEL].word),
          .row_half(held.texel[TEXEL].half),
          .block_texel(held.texel[TEXEL].block_texel),
          .held_format(format_e'(held_kind[lane][KIND_W-1:1])),
          .picked_kind(picked_kind[lane]),
          .terms(terms[TEXEL])
      );
    end
  end

  always_comb begin
    decoded.mark = picked.mark;
    decoded.info = picked.info;
    decoded.xlate_fault = picked.xlate_fault;
    decoded.fault_va = picked.fault_va;
    decoded.texel = picked.texel;
    for (int texel = 0; texel < TEXELS_PER_PASS; texel++) begin
      decoded.color[texel] = terms[texel];
      if (!picked.texel[texel].valid || picked.texel[texel].border
          || picked.texel[texel].corner) begin
        decoded.color[texel] = '0;
      end
    end
  end

endmodule
