// Entry states, payload words and fetch sizes of the descriptor and sampler cache
package abt_dsc_pkg;
  import abt_pkg::*;

  typedef enum logic [1:0] {
    ENTRY_GOOD    = 2'd0,
    ENTRY_INVALID = 2'd1,
    ENTRY_BUS     = 2'd2
  } entry_state_e;

  // Payload words; each RAM word carries an even-parity bit on top
  typedef struct packed {
    logic [LINE_VA_W-1:0] base_line;
    format_e              format;
    logic                 srgb;
    view_e                view;
    logic [DIM_W-1:0]     width_m1;
    logic [DIM_W-1:0]     height_m1;
    logic [LAYER_W-1:0]   layers_m1;
    logic [LEVEL_W-1:0]   levels_m1;
  } desc_word_t;

  typedef struct packed {
    logic [MAX_LEVELS-1:0][LEVEL_OFS_W-1:0] level_offset;
    logic [LEVEL_OFS_W-1:0]                 layer_stride;
  } level_word_t;

  localparam int unsigned DESC_RAM_W = $bits(desc_word_t) + 1;
  localparam int unsigned LEVEL_RAM_W = $bits(level_word_t) + 1;
  localparam int unsigned SAMP_RAM_W = $bits(samp_state_t) + 1;

  // Descriptor and sampler table geometry
  localparam int unsigned DESC_BYTES_LOG2 = 5;
  localparam int unsigned SAMP_BYTES_LOG2 = 4;
  localparam int unsigned BLOCK_LOG2 = 6;

  // Fetches in flight per cache and their read IDs, first ID plus fetch number;
  // the sampler IDs follow the descriptor IDs
  localparam int unsigned DSC_FETCHES = 16;
  localparam int unsigned FETCH_W = $clog2(DSC_FETCHES);
  localparam logic [AXI_ID_W-1:0] ARID_DESC_FIRST = ARID_DESC;
  localparam logic [AXI_ID_W-1:0] ARID_SAMP_FIRST = ARID_SAMP;

  // Quads held at the input, and prefetch hints held per cache
  localparam int unsigned DSC_LOOKAHEAD = 3;
  localparam int unsigned HINT_DEPTH = 4;

  // Pin counts: 9 bits cover every quad that can be in flight, and each count is
  // kept as the low data bits and the 8 check bits of the shared (72,64) code
  localparam int unsigned PIN_W = 9;
  localparam int unsigned PIN_CHECK_W = 8;
  localparam int unsigned PIN_CODE_W = PIN_W + PIN_CHECK_W;
  localparam int unsigned HOLDERS_W = PIN_W + 1;

  // Sampler fields a fill needs: the travelling state and the border colour
  typedef struct packed {
    logic [63:0] border;
    samp_state_t state;
  } samp_fill_t;

  localparam int unsigned FILL_DATA_W = ($bits(
      samp_fill_t
  ) > $bits(
      desc_word_t
  )) ? $bits(
      samp_fill_t
  ) : $bits(
      desc_word_t
  );

  // Returned block, already checked and reduced to the fields that are kept
  typedef struct packed {
    logic                   samp;
    logic [FETCH_W-1:0]     slot;
    logic                   good;
    logic                   valid;
    logic [FILL_DATA_W-1:0] data;
  } fetch_beat_t;

endpackage
