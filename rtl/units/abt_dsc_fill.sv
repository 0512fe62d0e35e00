// Fill sequencer of the descriptor cache. It takes one returned descriptor or
// sampler at a time, validates it, builds the level table of a good descriptor
// and then offers the entry for writing.
module abt_dsc_fill
  import abt_pkg::*;
  import abt_dsc_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           beat_valid,
    output logic                           beat_ready,
    input  fetch_beat_t                    beat,
    input  logic                           write_allowed,
    output logic                           done,
    output logic                           fill_samp,
    output logic         [    FETCH_W-1:0] fill_slot,
    output entry_state_e                   fill_result,
    output logic         [ DESC_RAM_W-1:0] desc_wdata,
    output logic         [LEVEL_RAM_W-1:0] level_wdata,
    output logic         [ SAMP_RAM_W-1:0] samp_wdata,
    output logic         [           63:0] fill_border,
    output logic                           bus_error
);

  localparam int unsigned SAMP_BITS = 128;

  typedef enum logic [1:0] {
    FETCH_IDLE   = 2'd0,
    FETCH_LEVELS = 2'd1,
    FETCH_WRITE  = 2'd2
  } fetch_e;

  fetch_e                                         fetch;
  logic                                           beat_taken;
  desc_t                                          beat_desc;
  samp_t                                          beat_samp;
  desc_word_t                                     fill_desc;
  samp_state_t                                    fill_samp_state;
  logic                                           level_start;
  logic                                           level_done;
  logic        [ MAX_LEVELS-1:0][LEVEL_OFS_W-1:0] level_offset;
  logic        [LEVEL_OFS_W-1:0]                  layer_stride;

  // Validation reads only the fields it checks
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic desc_ok(input desc_t desc);
    logic [DIM_W:0] width;
    logic [DIM_W:0] height;
    logic [DIM_W:0] larger;
    logic ok;
    width = {1'b0, desc.width_m1} + (DIM_W + 1)'(1);
    height = {1'b0, desc.height_m1} + (DIM_W + 1)'(1);
    larger = (width > height) ? width : height;
    ok = desc.valid && (desc.reserved == '0);
    ok = ok && (desc.format <= 4'(FMT_BC5));
    if (desc.srgb) begin
      ok = ok && (desc.format == 4'(FMT_RGBA8) || desc.format == 4'(FMT_BC1)
                  || desc.format == 4'(FMT_BC2) || desc.format == 4'(FMT_BC3));
    end
    ok = ok && (desc.view != 2'd3);
    ok = ok && (desc.base[LINE_OFS_W-1:0] == '0);
    ok = ok && ((larger >> desc.levels_m1) != '0);
    if (desc.view == 2'(VIEW_2D)) begin
      ok = ok && (desc.layers_m1 == '0);
    end
    if (desc.view == 2'(VIEW_CUBE)) begin
      ok = ok && (desc.width_m1 == desc.height_m1) && (desc.layers_m1 == LAYER_W'(5));
    end
    return ok;
  endfunction

  function automatic logic samp_ok(input samp_t samp);
    logic ok;
    ok = samp.valid && (samp.reserved == '0);
    ok = ok && (samp.mip_mode != 2'd3);
    ok = ok && (samp.max_aniso != '0) && (samp.max_aniso <= 5'(MAX_ANISO));
    ok = ok && (samp.min_lod <= samp.max_lod);
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Beat checks
  assign beat_ready = (fetch == FETCH_IDLE);
  assign beat_taken = beat_valid && beat_ready;
  assign beat_desc = desc_t'(beat.data);
  assign beat_samp = samp_t'(beat.data[SAMP_BITS-1:0]);
  assign level_start = beat_taken && !beat.samp && beat.good && desc_ok(beat_desc);
  assign bus_error = beat_taken && !beat.good;
  assign done = (fetch == FETCH_WRITE) && write_allowed;

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch <= FETCH_IDLE;
    end else begin
      case (fetch)
        FETCH_IDLE: begin
          if (beat_taken) begin
            fetch <= level_start ? FETCH_LEVELS : FETCH_WRITE;
          end
        end
        FETCH_LEVELS: begin
          if (level_done) begin
            fetch <= FETCH_WRITE;
          end
        end
        default: begin
          if (done) begin
            fetch <= FETCH_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (beat_taken) begin
      fill_samp <= beat.samp;
      fill_slot <= beat.slot;
      fill_desc.base_line <= beat_desc.base[VA_W-1:LINE_OFS_W];
      fill_desc.format <= format_e'(beat_desc.format);
      fill_desc.srgb <= beat_desc.srgb;
      fill_desc.view <= view_e'(beat_desc.view);
      fill_desc.width_m1 <= beat_desc.width_m1;
      fill_desc.height_m1 <= beat_desc.height_m1;
      fill_desc.layers_m1 <= beat_desc.layers_m1;
      fill_desc.levels_m1 <= beat_desc.levels_m1;
      fill_samp_state.mag_linear <= beat_samp.mag_linear;
      fill_samp_state.min_linear <= beat_samp.min_linear;
      fill_samp_state.mip_mode <= mip_mode_e'(beat_samp.mip_mode);
      fill_samp_state.address_u <= addr_mode_e'(beat_samp.address_u);
      fill_samp_state.address_v <= addr_mode_e'(beat_samp.address_v);
      fill_samp_state.max_aniso <= beat_samp.max_aniso;
      fill_samp_state.lod_bias <= beat_samp.lod_bias;
      fill_samp_state.min_lod <= beat_samp.min_lod;
      fill_samp_state.max_lod <= beat_samp.max_lod;
      fill_border <= beat_samp.border;
      if (!beat.good) begin
        fill_result <= ENTRY_BUS;
      end else if (beat.samp) begin
        fill_result <= samp_ok(beat_samp) ? ENTRY_GOOD : ENTRY_INVALID;
      end else begin
        fill_result <= level_start ? ENTRY_GOOD : ENTRY_INVALID;
      end
    end
  end

  abt_dsc_level u_level (
      .clk(clk),
      .rst_n(rst_n),
      .start(level_start),
      .format(format_e'(beat_desc.format)),
      .width_m1(beat_desc.width_m1),
      .height_m1(beat_desc.height_m1),
      .levels_m1(beat_desc.levels_m1),
      .done(level_done),
      .level_offset(level_offset),
      .layer_stride(layer_stride)
  );

  // Fill words with even parity
  always_comb begin
    level_word_t fill_level;
    fill_level.level_offset = level_offset;
    fill_level.layer_stride = layer_stride;
    desc_wdata = {^fill_desc, fill_desc};
    level_wdata = {^fill_level, fill_level};
    samp_wdata = {^fill_samp_state, fill_samp_state};
  end

endmodule
