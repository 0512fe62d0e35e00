// Types shared by the parts of the data store
package abt_data_pkg;
  import abt_pkg::*;

  localparam int unsigned RETRIES = 2;
  localparam int unsigned RETRY_W = 2;

  // Head entry with the state of its lines, as it moves through the read and check stages
  typedef struct packed {
    fp_entry_t                             entry;
    logic                                  payload_bad;
    logic                                  side_repaired;
    logic [TAG_BANKS-1:0]                  line_error;
    logic [TAG_BANKS-1:0]                  line_xlate;
    logic [TAG_BANKS-1:0]                  line_bad;
    logic [TAG_BANKS-1:0]                  line_data_error;
    logic [TAG_BANKS-1:0]                  line_tag_bad;
    logic [TAG_BANKS-1:0][LINE_VA_W-1:0]   line_va;
    logic [DATA_BANKS-1:0]                 bank_read;
    logic [DATA_BANKS-1:0][TAG_BANK_W-1:0] bank_line;
  } head_t;

  // What the check stage does with its entry
  typedef enum logic [2:0] {
    ACT_PASS       = 3'd0,
    ACT_SKIP       = 3'd1,
    ACT_FIFO_ERROR = 3'd2,
    ACT_REFETCH    = 3'd3,
    ACT_DATA_ERROR = 3'd4
  } action_e;
endpackage
