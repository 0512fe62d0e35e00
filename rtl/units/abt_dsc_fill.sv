// Fill sequencer of the descriptor cache. It takes one checked descriptor or
// sampler at a time, builds the level table of a good descriptor and then
// offers the entry for writing.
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

  typedef enum logic [1:0] {
    FETCH_IDLE   = 2'd0,
    FETCH_LEVELS = 2'd1,
    FETCH_WRITE  = 2'd2
  } fetch_e;

  fetch_e                                         fetch;
  logic                                           beat_taken;
  desc_word_t                                     beat_desc;
  samp_fill_t                                     beat_samp;
  desc_word_t                                     fill_desc;
  samp_state_t                                    fill_samp_state;
  logic                                           level_start;
  logic                                           level_done;
  logic        [ MAX_LEVELS-1:0][LEVEL_OFS_W-1:0] level_offset;
  logic        [LEVEL_OFS_W-1:0]                  layer_stride;

  // Beat checks
  assign beat_ready = (fetch == FETCH_IDLE);
  assign beat_taken = beat_valid && beat_ready;
  assign beat_desc = desc_word_t'(beat.data[$bits(desc_word_t)-1:0]);
  assign beat_samp = samp_fill_t'(beat.data[$bits(samp_fill_t)-1:0]);
  assign level_start = beat_taken && !beat.samp && beat.good && beat.valid;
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
      fill_desc <= beat_desc;
      fill_samp_state <= beat_samp.state;
      fill_border <= beat_samp.border;
      if (!beat.good) begin
        fill_result <= ENTRY_BUS;
      end else begin
        fill_result <= beat.valid ? ENTRY_GOOD : ENTRY_INVALID;
      end
    end
  end

  abt_dsc_level u_level (
      .clk(clk),
      .rst_n(rst_n),
      .start(level_start),
      .format(beat_desc.format),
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
