// Entry states and payload words of the descriptor and sampler cache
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

  // Fetches in flight per cache and their read IDs, first ID plus fetch number
  localparam int unsigned DSC_FETCHES = 4;
  localparam int unsigned FETCH_W = $clog2(DSC_FETCHES);
  localparam logic [AXI_ID_W-1:0] ARID_DESC_FIRST = ARID_DESC;
  localparam logic [AXI_ID_W-1:0] ARID_SAMP_FIRST = ARID_SAMP;

  // Quads held at the input so that their fetches can start early
  localparam int unsigned DSC_LOOKAHEAD = 3;

  // Returned block, reduced to the descriptor or sampler it carries
  typedef struct packed {
    logic               samp;
    logic [FETCH_W-1:0] slot;
    logic               good;
    logic [255:0]       data;
  } fetch_beat_t;

endpackage
