// Format decode. Each of the 16 texels of a pass has a texel unit that picks its
// bits out of the bank row that DAT delivered for it, runs BC7 and BC6H blocks
// through their decoders and the other formats through as many delay registers,
// and converts the word at the end to the exact channel terms of the filter.
// Every format takes the same number of stages, so passes never overtake each
// other. All registers move together on the output skid buffer's registered
// ready, copied once per group of bits, per texel stage and per lane.
module abt_decode
  import abt_pkg::*;
  import abt_filter_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          abt_stream_if.sink   pass_in,
          abt_stream_if.source pass_out
);

  // Pass fields that skip the texel units
  typedef struct packed {
    pass_mark_t                       mark;
    pass_info_t                       info;
    logic                             xlate_fault;
    logic [VA_W-1:0]                  fault_va;
    texel_ref_t [TEXELS_PER_PASS-1:0] texel;
  } record_t;

  // Registers of a pass: held on entry, one per decoder stage, then picked
  localparam int unsigned HELD = 0;
  localparam int unsigned PICKED = BPTC_STAGES + 1;
  localparam int unsigned REGISTERS = PICKED + 1;

  // Copies of the stall enable: the valid flags and kinds, the groups of the
  // entry register and of each record register, one per texel and decoder
  // stage, then one per lane for the picked words
  localparam int unsigned COPY_GROUP_W = 256;
  localparam int unsigned HELD_GROUPS = ($bits(pass_raw_t) + COPY_GROUP_W - 1) / COPY_GROUP_W;
  localparam int unsigned RECORD_GROUPS = ($bits(record_t) + COPY_GROUP_W - 1) / COPY_GROUP_W;
  localparam int unsigned CONTROL_COPY = 0;
  localparam int unsigned HELD_COPY = CONTROL_COPY + 1;
  localparam int unsigned RECORD_COPY = HELD_COPY + HELD_GROUPS;
  localparam int unsigned STAGE_COPY = RECORD_COPY + (REGISTERS - 1) * RECORD_GROUPS;
  localparam int unsigned WORD_COPY = STAGE_COPY + TEXELS_PER_PASS * BPTC_STAGES;
  localparam int unsigned COPIES = WORD_COPY + LANES;

  // Format and sRGB flag of each register's pass, copied once per lane's
  // texels, because their decode selects in every texel's muxes
  localparam int unsigned TEXELS_PER_LANE = TEXELS_PER_PASS / LANES;
  localparam int unsigned KIND_W = $bits(format_e) + 1;

  pass_raw_t                                          held;
  record_t                                            held_record;
  record_t     [     PICKED:1]                        record;
  logic        [REGISTERS-1:0]                        valid;
  logic        [REGISTERS-1:0]                        arriving;
  logic        [REGISTERS-1:0][LANES-1:0][KIND_W-1:0] kind;
  logic        [   COPIES-1:0]                        advance;
  pass_texel_t                                        decoded;

  // Pipeline control
  assign pass_in.ready = advance[CONTROL_COPY];
  assign arriving = {valid[REGISTERS-2:0], pass_in.valid};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (advance[CONTROL_COPY]) begin
      valid <= arriving;
    end
  end

  for (genvar stage = 0; stage < REGISTERS; stage++) begin : g_kind
    logic [KIND_W-1:0] kind_in;

    if (stage == HELD) begin : g_entry
      assign kind_in = {pass_in.data.info.format, pass_in.data.info.srgb};
    end else begin : g_next
      assign kind_in = kind[stage-1][0];
    end

    abt_reg_copies #(
        .COPIES(LANES),
        .WIDTH (KIND_W)
    ) u_kind (
        .clk  (clk),
        .rst_n(rst_n),
        .next ((advance[CONTROL_COPY] && arriving[stage]) ? kind_in : kind[stage][0]),
        .copy (kind[stage])
    );
  end

  // Pass registers
  abt_stage_reg #(
      .payload_t(pass_raw_t),
      .GROUP_W  (COPY_GROUP_W)
  ) u_held (
      .clk   (clk),
      .enable(advance[HELD_COPY+:HELD_GROUPS] & {HELD_GROUPS{arriving[HELD]}}),
      .d     (pass_in.data),
      .q     (held)
  );

  always_comb begin
    held_record.mark = held.mark;
    held_record.info = held.info;
    held_record.xlate_fault = held.xlate_fault;
    held_record.fault_va = held.fault_va;
    held_record.texel = held.texel;
  end

  for (genvar stage = 1; stage < REGISTERS; stage++) begin : g_record
    record_t record_in;

    if (stage == 1) begin : g_first
      assign record_in = held_record;
    end else begin : g_next
      assign record_in = record[stage-1];
    end

    abt_stage_reg #(
        .payload_t(record_t),
        .GROUP_W  (COPY_GROUP_W)
    ) u_record (
        .clk(clk),
        .enable(advance[RECORD_COPY+(stage-1)*RECORD_GROUPS+:RECORD_GROUPS]
            & {RECORD_GROUPS{arriving[stage]}}),
        .d(record_in),
        .q(record[stage])
    );
  end

  abt_skid_wide #(
      .payload_t(pass_texel_t),
      .READY_COPIES(COPIES)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[PICKED]),
      .in_ready(advance),
      .in_data(decoded),
      .out_valid(pass_out.valid),
      .out_ready(pass_out.ready),
      .out_data(pass_out.data)
  );

  // Texel units, each lane's four on the lane's copies of the kinds
  texel_term_t [TEXELS_PER_PASS-1:0][CHANNELS-1:0] terms;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    format_e [BPTC_STAGES:0] lane_format;

    for (genvar stage = 0; stage <= BPTC_STAGES; stage++) begin : g_format
      assign lane_format[stage] = format_e'(kind[stage][lane][KIND_W-1:1]);
    end

    for (genvar j = 0; j < TEXELS_PER_LANE; j++) begin : g_texel
      localparam int unsigned TEXEL = lane * TEXELS_PER_LANE + j;

      abt_decode_texel u_texel (
          .clk(clk),
          .stage_enable(advance[STAGE_COPY+TEXEL*BPTC_STAGES+:BPTC_STAGES] & arriving[PICKED-1:1]),
          .picked_enable(advance[WORD_COPY+lane] && arriving[PICKED]),
          .bank_row(held.raw[TEXEL]),
          .row_word(held.texel[TEXEL].word),
          .row_half(held.texel[TEXEL].half),
          .block_texel(held.texel[TEXEL].block_texel),
          .stage_format(lane_format),
          .picked_kind(kind[PICKED][lane]),
          .terms(terms[TEXEL])
      );
    end
  end

  always_comb begin
    decoded.mark = record[PICKED].mark;
    decoded.info = record[PICKED].info;
    decoded.xlate_fault = record[PICKED].xlate_fault;
    decoded.fault_va = record[PICKED].fault_va;
    decoded.texel = record[PICKED].texel;
    for (int texel = 0; texel < TEXELS_PER_PASS; texel++) begin
      decoded.color[texel] = terms[texel];
      if (!record[PICKED].texel[texel].valid || record[PICKED].texel[texel].border
          || record[PICKED].texel[texel].corner) begin
        decoded.color[texel] = '0;
      end
    end
  end

endmodule
