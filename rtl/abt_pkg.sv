// Shared widths, codes and pipeline payloads of Abbeyleix-TMU
package abt_pkg;

  // Block sizes
  localparam int unsigned LANES = 4;
  localparam int unsigned BEATS = 8;
  localparam int unsigned BEAT_W = 3;
  localparam int unsigned WARP_SLOTS = 32;
  localparam int unsigned WARP_SLOT_W = 5;
  localparam int unsigned WARP_ID_W = 6;
  localparam int unsigned PARK_SLOTS = 16;
  localparam int unsigned PARK_SLOT_W = 4;
  localparam int unsigned FAULTQ_DEPTH = 64;

  localparam int unsigned DESC_INDEX_W = 16;
  localparam int unsigned SAMP_INDEX_W = 12;
  localparam int unsigned DSC_ENTRIES = 64;
  localparam int unsigned DSC_ENTRY_W = 6;

  localparam int unsigned MAX_LEVELS = 15;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned DIM_W = 14;
  localparam int unsigned LAYER_W = 11;
  localparam int unsigned LOD_FRAC_W = 8;
  localparam int unsigned SUBTEXEL_W = 8;
  localparam int unsigned MAX_ANISO = 16;
  localparam int unsigned PROBE_W = 5;

  // Fixed point: log2 values are signed Q8.8, coordinates carry 24 fraction bits
  localparam int unsigned LOG_W = 16;
  localparam int unsigned COORD_FRAC_W = 24;
  localparam logic signed [LOG_W-1:0] LOG_NEG_INF = 16'sh8000;

  // Memory side
  localparam int unsigned VA_W = 48;
  localparam int unsigned PA_W = 40;
  localparam int unsigned LINE_OFS_W = 7;
  localparam int unsigned LINE_VA_W = VA_W - LINE_OFS_W;
  localparam int unsigned LINE_PA_W = PA_W - LINE_OFS_W;
  localparam int unsigned VPN_W = 36;
  localparam int unsigned PPN_W = 28;
  localparam int unsigned LEVEL_OFS_W = 26;

  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned AXI_ADDR_W = PA_W;
  localparam int unsigned BEATS_PER_LINE = 2;

  localparam logic [AXI_ID_W-1:0] ARID_REFETCH = 8'h80;
  localparam logic [AXI_ID_W-1:0] ARID_DESC = 8'hC0;
  localparam logic [AXI_ID_W-1:0] ARID_SAMP = 8'hD0;

  localparam int unsigned WALKS = 8;
  localparam int unsigned WALK_ID_W = 3;
  localparam int unsigned UTLB_ENTRIES = 32;

  // Texel cache
  localparam int unsigned CACHE_LINES = 256;
  localparam int unsigned SLOT_W = 8;
  localparam int unsigned TAG_BANKS = 4;
  localparam int unsigned TAG_BANK_W = 2;
  localparam int unsigned TAG_INDEX_W = SLOT_W - TAG_BANK_W;
  localparam int unsigned TAG_SETS = 4;
  localparam int unsigned TAG_SET_W = 2;
  localparam int unsigned TAG_WAYS = 16;
  localparam int unsigned TAG_WAY_W = 4;
  localparam int unsigned REFCOUNT_W = 10;
  localparam int unsigned FILL_ENTRIES = 128;
  localparam int unsigned FPFIFO_DEPTH = 512;
  localparam int unsigned FPFIFO_PTR_W = 9;

  localparam int unsigned DATA_BANKS = 8;
  localparam int unsigned DATA_BANK_W = 3;
  localparam int unsigned DATA_ROWS = 256;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned ECC_WORD_W = 72;
  localparam int unsigned BANK_ROW_W = 2 * WORD_W;
  localparam int unsigned TEXELS_PER_PASS = 16;
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned BLOCK_TEXEL_W = 4;
  // Registers inside each BC6H and BC7 texel decoder, which every format's pass
  // goes through in decode
  localparam int unsigned BPTC_STAGES = 3;

  localparam int unsigned FP32_W = 32;
  localparam int unsigned FP16_W = 16;
  localparam int unsigned CHANNELS = 4;
  localparam int unsigned RESULT_W = LANES * CHANNELS * FP16_W;

  // Ops; 4 to 15 are held for gather4 and depth compare
  typedef enum logic [3:0] {
    OP_SAMPLE      = 4'd0,
    OP_SAMPLE_BIAS = 4'd1,
    OP_SAMPLE_LOD  = 4'd2,
    OP_SAMPLE_GRAD = 4'd3
  } op_e;

  typedef enum logic [2:0] {
    STATUS_OK          = 3'd0,
    STATUS_DESC_ERROR  = 3'd1,
    STATUS_BUS_ERROR   = 3'd2,
    STATUS_XLATE_FAULT = 3'd3,
    STATUS_DATA_ERROR  = 3'd4
  } status_e;

  // Texture formats; 13 to 15 are invalid
  typedef enum logic [3:0] {
    FMT_RGBA8     = 4'd0,
    FMT_RGB10A2   = 4'd1,
    FMT_RG16F     = 4'd2,
    FMT_RGBA16F   = 4'd3,
    FMT_R32F      = 4'd4,
    FMT_BC1       = 4'd5,
    FMT_BC2       = 4'd6,
    FMT_BC3       = 4'd7,
    FMT_BC4       = 4'd8,
    FMT_BC5       = 4'd9,
    FMT_BC6H_UF16 = 4'd10,
    FMT_BC6H_SF16 = 4'd11,
    FMT_BC7       = 4'd12
  } format_e;

  typedef enum logic [1:0] {
    VIEW_2D       = 2'd0,
    VIEW_2D_ARRAY = 2'd1,
    VIEW_CUBE     = 2'd2
  } view_e;

  typedef enum logic [1:0] {
    ADDR_WRAP   = 2'd0,
    ADDR_MIRROR = 2'd1,
    ADDR_CLAMP  = 2'd2,
    ADDR_BORDER = 2'd3
  } addr_mode_e;

  typedef enum logic [1:0] {
    MIP_NONE    = 2'd0,
    MIP_NEAREST = 2'd1,
    MIP_LINEAR  = 2'd2
  } mip_mode_e;

  typedef enum logic [1:0] {
    LINE_INVALID = 2'd0,
    LINE_PENDING = 2'd1,
    LINE_READY   = 2'd2,
    LINE_ERROR   = 2'd3
  } line_state_e;

  typedef enum logic [2:0] {
    FAULT_DESC_INDEX   = 3'd0,
    FAULT_DESC_INVALID = 3'd1,
    FAULT_DESC_BUS     = 3'd2,
    FAULT_SAMP_INDEX   = 3'd3,
    FAULT_SAMP_INVALID = 3'd4,
    FAULT_LINE_BUS     = 3'd5,
    FAULT_XLATE        = 3'd6,
    FAULT_DATA         = 3'd7
  } fault_type_e;

  typedef enum logic [1:0] {
    PARK_CMD_NONE   = 2'd0,
    PARK_CMD_REPLAY = 2'd1,
    PARK_CMD_CANCEL = 2'd2
  } park_cmd_e;

  // AXI response codes
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  // Texture descriptor, 256 bits in memory
  typedef struct packed {
    logic [156:0]       reserved;
    logic [LEVEL_W-1:0] levels_m1;
    logic [LAYER_W-1:0] layers_m1;
    logic [DIM_W-1:0]   height_m1;
    logic [DIM_W-1:0]   width_m1;
    logic               valid;
    logic [1:0]         view;
    logic               srgb;
    logic [3:0]         format;
    logic [VA_W-1:0]    base;
  } desc_t;

  // Sampler, 128 bits in memory
  typedef struct packed {
    logic [63:0]        border;
    logic [7:0]         reserved;
    logic [11:0]        max_lod;
    logic [11:0]        min_lod;
    logic signed [15:0] lod_bias;
    logic               valid;
    logic [4:0]         max_aniso;
    logic [1:0]         address_w;
    logic [1:0]         address_v;
    logic [1:0]         address_u;
    logic [1:0]         mip_mode;
    logic               min_linear;
    logic               mag_linear;
  } samp_t;

  // Validated texture as it travels with a quad; level offsets in 128-byte units
  typedef struct packed {
    logic [MAX_LEVELS-1:0][LEVEL_OFS_W-1:0] level_offset;
    logic [LEVEL_OFS_W-1:0]                 layer_stride;
    logic [LINE_VA_W-1:0]                   base_line;
    format_e                                format;
    logic                                   srgb;
    view_e                                  view;
    logic [DIM_W-1:0]                       width_m1;
    logic [DIM_W-1:0]                       height_m1;
    logic [LAYER_W-1:0]                     layers_m1;
    logic [LEVEL_W-1:0]                     levels_m1;
  } tex_t;

  // Sampler state that travels with a quad; the border colour stays in the filter's copy
  typedef struct packed {
    logic               mag_linear;
    logic               min_linear;
    mip_mode_e          mip_mode;
    addr_mode_e         address_u;
    addr_mode_e         address_v;
    logic [4:0]         max_aniso;
    logic signed [15:0] lod_bias;
    logic [11:0]        min_lod;
    logic [11:0]        max_lod;
  } samp_state_t;

  // Per-warp ordering tag
  typedef struct packed {
    logic [WARP_SLOT_W-1:0] slot;
    logic [BEAT_W-1:0]      beat;
  } quad_tag_t;

  // What RET needs to build a result beat
  typedef struct packed {
    quad_tag_t               tag;
    logic [WARP_ID_W-1:0]    warp_id;
    logic [LANES-1:0]        lane_mask;
    logic [DESC_INDEX_W-1:0] desc_index;
  } quad_id_t;

  typedef struct packed {
    logic [FP32_W-1:0]      s;
    logic [FP32_W-1:0]      t;
    logic [FP32_W-1:0]      r;
    logic [FP32_W-1:0]      lod;
    logic [5:0][FP32_W-1:0] grad;
  } lane_req_t;

  // FE to DSC; a quad that is null carries no work and only its status
  typedef struct packed {
    quad_id_t                id;
    op_e                     op;
    logic [DESC_INDEX_W-1:0] desc_index;
    logic [SAMP_INDEX_W-1:0] samp_index;
    logic                    null_quad;
    status_e                 status;
    lane_req_t [LANES-1:0]   lane;
  } quad_req_t;

  // DSC to CUBE
  typedef struct packed {
    quad_req_t              req;
    logic [DSC_ENTRY_W-1:0] desc_entry;
    logic [DSC_ENTRY_W-1:0] samp_entry;
    tex_t                   tex;
    samp_state_t            samp;
  } quad_dsc_t;

  // CUBE to LOD, per lane: face-space coordinates, derivatives and layer for every view
  typedef struct packed {
    logic [FP32_W-1:0]  s;
    logic [FP32_W-1:0]  t;
    logic [FP32_W-1:0]  dsdx;
    logic [FP32_W-1:0]  dtdx;
    logic [FP32_W-1:0]  dsdy;
    logic [FP32_W-1:0]  dtdy;
    logic [FP32_W-1:0]  lod;
    logic [LAYER_W-1:0] layer;
  } lane_face_t;

  typedef struct packed {
    quad_id_t               id;
    op_e                    op;
    logic                   null_quad;
    status_e                status;
    logic [DSC_ENTRY_W-1:0] desc_entry;
    logic [DSC_ENTRY_W-1:0] samp_entry;
    tex_t                   tex;
    samp_state_t            samp;
    lane_face_t [LANES-1:0] lane;
  } quad_face_t;

  // LOD to ADDR, per lane
  typedef struct packed {
    logic                  active;
    logic [FP32_W-1:0]     s;
    logic [FP32_W-1:0]     t;
    logic [LAYER_W-1:0]    layer;
    logic                  linear;
    logic [LEVEL_W-1:0]    level;
    logic                  blend;
    logic [LOD_FRAC_W-1:0] level_frac;
    logic [PROBE_W-1:0]    probes;
    logic [FP32_W-1:0]     probe_ds;
    logic [FP32_W-1:0]     probe_dt;
  } lane_lod_t;

  typedef struct packed {
    quad_id_t               id;
    logic                   null_quad;
    status_e                status;
    logic [DSC_ENTRY_W-1:0] desc_entry;
    logic [DSC_ENTRY_W-1:0] samp_entry;
    tex_t                   tex;
    samp_state_t            samp;
    logic [PROBE_W-1:0]     max_probes;
    lane_lod_t [LANES-1:0]  lane;
  } quad_lod_t;

  // Where one texel sits: the line by its tag bank, then the data bank row and the part of it
  typedef struct packed {
    logic                   valid;
    logic                   border;
    logic                   corner;
    logic [TAG_BANK_W-1:0]  line;
    logic [DATA_BANK_W-1:0] bank;
    logic                   word;
    logic                   half;
    logic [3:0]             block_texel;
  } texel_ref_t;

  // Per-lane weights of one pass
  typedef struct packed {
    logic                  active;
    logic                  linear;
    logic [SUBTEXEL_W-1:0] alpha;
    logic [SUBTEXEL_W-1:0] beta;
    logic                  coarse;
    logic                  blend;
    logic [LOD_FRAC_W-1:0] level_frac;
    logic [PROBE_W-1:0]    probes;
  } lane_weight_t;

  // Pass marks; every quad ends with exactly one pass that has last_pass set
  typedef struct packed {
    logic first_sub;
    logic last_sub;
    logic last_pass;
    logic null_pass;
  } pass_mark_t;

  // What the filter needs besides texels
  typedef struct packed {
    quad_id_t                 id;
    status_e                  status;
    logic [DSC_ENTRY_W-1:0]   desc_entry;
    logic [DSC_ENTRY_W-1:0]   samp_entry;
    format_e                  format;
    logic                     srgb;
    lane_weight_t [LANES-1:0] weight;
  } pass_info_t;

  // ADDR to TAG
  typedef struct packed {
    pass_mark_t                          mark;
    pass_info_t                          info;
    logic [TAG_BANKS-1:0]                line_valid;
    logic [TAG_BANKS-1:0][LINE_VA_W-1:0] line_va;
    texel_ref_t [TEXELS_PER_PASS-1:0]    texel;
  } subpass_t;

  // Footprint FIFO entry: side part (own protection) and payload
  typedef struct packed {
    pass_mark_t                       mark;
    quad_id_t                         id;
    logic [DSC_ENTRY_W-1:0]           desc_entry;
    logic [DSC_ENTRY_W-1:0]           samp_entry;
    logic [TAG_BANKS-1:0]             line_valid;
    logic [TAG_BANKS-1:0][SLOT_W-1:0] line_slot;
  } fp_side_t;

  typedef struct packed {
    pass_info_t                       info;
    texel_ref_t [TEXELS_PER_PASS-1:0] texel;
  } fp_payload_t;

  typedef struct packed {
    fp_side_t    side;
    fp_payload_t payload;
  } fp_entry_t;

  // DATA to DEC: a whole pass with each texel's bank row
  typedef struct packed {
    pass_mark_t                                 mark;
    pass_info_t                                 info;
    logic                                       xlate_fault;
    logic [VA_W-1:0]                            fault_va;
    texel_ref_t [TEXELS_PER_PASS-1:0]           texel;
    logic [TEXELS_PER_PASS-1:0][BANK_ROW_W-1:0] raw;
  } pass_raw_t;

  // One texel channel for the filter: the value is sign * significand * 2^exponent
  localparam int unsigned TERM_SIG_W = 13;
  localparam int unsigned TERM_EXP_W = 8;

  typedef struct packed {
    logic                         is_nan;
    logic                         is_inf;
    logic                         sign;
    logic signed [TERM_EXP_W-1:0] exponent;
    logic [TERM_SIG_W-1:0]        significand;
  } texel_term_t;

  // DEC to FLT: RGBA terms per texel
  typedef struct packed {
    pass_mark_t                                      mark;
    pass_info_t                                      info;
    logic                                            xlate_fault;
    logic [VA_W-1:0]                                 fault_va;
    texel_ref_t [TEXELS_PER_PASS-1:0]                texel;
    texel_term_t [TEXELS_PER_PASS-1:0][CHANNELS-1:0] color;
  } pass_texel_t;

  // FLT to RET
  typedef struct packed {
    quad_id_t            id;
    status_e             status;
    logic                xlate_fault;
    logic [VA_W-1:0]     fault_va;
    logic [RESULT_W-1:0] data;
  } result_t;

  // Fault record
  typedef struct packed {
    fault_type_e            kind;
    quad_id_t               id;
    status_e                status;
    logic                   parked;
    logic [PARK_SLOT_W-1:0] park_slot;
    logic [VA_W-1:0]        address;
  } fault_rec_t;

  // Error and event counters, one pulse bit each
  typedef enum int unsigned {
    CNT_DATA_SBE        = 0,
    CNT_DATA_DBE        = 1,
    CNT_TAG_PARITY      = 2,
    CNT_STATE_PARITY    = 3,
    CNT_TLB_PARITY      = 4,
    CNT_DESC_PARITY     = 5,
    CNT_FIFO_DBE        = 6,
    CNT_REQ_DBE         = 7,
    CNT_BUS_ERROR       = 8,
    CNT_XLATE_FAULT     = 9,
    CNT_DESC_ERROR      = 10,
    CNT_FAULTQ_OVERFLOW = 11,
    CNT_REFETCH         = 12,
    CNT_META_ERROR      = 13
  } counter_e;
  localparam int unsigned ERR_COUNTERS = 14;

  typedef enum int unsigned {
    PERF_CYCLES = 0,
    PERF_QUADS  = 1,
    PERF_HITS   = 2,
    PERF_MISSES = 3,
    PERF_RBEATS = 4
  } perf_e;
  localparam int unsigned PERF_COUNTERS = 5;

  // Each unit reports how many events of every counter it saw in a cycle
  localparam int unsigned EVENT_W = 5;
  localparam int unsigned EVENT_UNITS = 7;
  localparam int unsigned PERF_UNITS = 3;
  localparam int unsigned EVENT_SUM_W = EVENT_W + 3;
  typedef logic [EVENT_W-1:0] event_count_t;
  typedef event_count_t [ERR_COUNTERS-1:0] err_count_t;
  typedef event_count_t [PERF_COUNTERS-1:0] perf_count_t;

  // Static configuration from REG
  typedef struct packed {
    logic                  enable;
    logic [PA_W-1:0]       desc_base;
    logic [DESC_INDEX_W:0] desc_count;
    logic [PA_W-1:0]       samp_base;
    logic [SAMP_INDEX_W:0] samp_count;
  } cfg_t;

  // APB register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_DESC_BASE_LO = 12'h010;
  localparam logic [11:0] REG_DESC_BASE_HI = 12'h014;
  localparam logic [11:0] REG_DESC_COUNT = 12'h018;
  localparam logic [11:0] REG_SAMP_BASE_LO = 12'h020;
  localparam logic [11:0] REG_SAMP_BASE_HI = 12'h024;
  localparam logic [11:0] REG_SAMP_COUNT = 12'h028;
  localparam logic [11:0] REG_INVALIDATE = 12'h030;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] REG_IRQ_CLEAR = 12'h048;
  localparam logic [11:0] REG_FAULTQ_STATUS = 12'h050;
  localparam logic [11:0] REG_FAULTQ_POP = 12'h054;
  localparam logic [11:0] REG_FAULTQ_HEAD0 = 12'h058;
  localparam logic [11:0] REG_FAULTQ_HEAD1 = 12'h05C;
  localparam logic [11:0] REG_FAULTQ_HEAD2 = 12'h060;
  localparam logic [11:0] REG_PARK_CMD = 12'h080;
  localparam logic [11:0] REG_PARK_VALID = 12'h084;
  localparam logic [11:0] REG_PARK_BASE = 12'h100;
  localparam logic [11:0] REG_COUNTER_BASE = 12'h200;
  localparam logic [11:0] REG_COUNTER_IRQ_ENABLE = 12'h280;
  localparam logic [11:0] REG_PERF_BASE = 12'h300;
  localparam logic [31:0] BLOCK_ID = 32'h4142_5401;

endpackage
