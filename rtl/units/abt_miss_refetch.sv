// Refetch entry of the miss table. It takes one slot from the data store, waits until no fill
// owns the slot and marks it PENDING, then reads the line again from the physical address
// recorded for the slot, or translates its line VA first when there is none. A request whose
// VA came from a bad tag is never translated, so without a recorded address it closes the line
// with the data flag. The slot, VA and address are kept with SECDED, and the slot once more in
// a word of its own. An unreadable request word drops the refetch, and the entry then closes
// the line with the data flag through the second slot, after any fill that owns the slot has
// ended, so the data store head always sees the line leave READY.
module abt_miss_refetch
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request from the data store
    input  logic                 request_valid,
    output logic                 request_ready,
    input  logic [   SLOT_W-1:0] request_slot,
    input  logic [LINE_VA_W-1:0] request_va,
    input  logic                 request_va_bad,
    input  logic                 close_wait,

    // Slot owner and recorded address
    output logic [   SLOT_W-1:0] slot,
    input  logic                 slot_owned,
    input  logic                 pa_good,
    input  logic [LINE_PA_W-1:0] pa_lookup,

    // PENDING update, taken when no higher update is due
    output logic update_want,
    input  logic update_taken,

    // Translation
    output logic                 xlate_want,
    input  logic                 xlate_go,
    output logic [LINE_VA_W-1:0] line_va,
    input  logic                 rsp_valid,
    input  logic                 rsp_fault,
    input  logic [    PPN_W-1:0] rsp_ppn,

    // AR
    output logic                 ar_want,
    input  logic                 ar_go,
    output logic [LINE_PA_W-1:0] ar_line_pa,

    // R beats of the refetch burst
    output logic beat_wait,
    input  logic beat_valid,
    input  logic beat_error,
    output logic beat_second,
    output logic beat_drop,
    output logic beat_error_held,

    // Close
    output logic close_request,
    output logic close_bus,
    output logic close_xlate,
    output logic close_slot_good,
    output logic close_va_good,
    input  logic close_done,

    output logic lost
);
  localparam int unsigned PAGE_LINE_W = 12 - LINE_OFS_W;
  localparam int unsigned ECC_DATA_W = 64;
  localparam int unsigned ECC_CHECK_W = ECC_WORD_W - ECC_DATA_W;

  typedef enum logic [2:0] {
    REFETCH_FREE       = 3'd0,
    REFETCH_OWNER      = 3'd1,
    REFETCH_LOOKUP     = 3'd2,
    REFETCH_XLATE      = 3'd3,
    REFETCH_XLATE_WAIT = 3'd4,
    REFETCH_AR         = 3'd5,
    REFETCH_DATA       = 3'd6,
    REFETCH_CLOSE      = 3'd7
  } refetch_state_e;

  typedef enum logic [1:0] {
    KIND_XLATE = 2'd0,
    KIND_BUS   = 2'd1,
    KIND_META  = 2'd2
  } kind_e;

  typedef struct packed {
    logic                 va_bad;
    logic [SLOT_W-1:0]    slot;
    logic [LINE_VA_W-1:0] line_va;
  } request_word_t;

  localparam int unsigned REQUEST_W = $bits(request_word_t);
  localparam int unsigned STORED_REQUEST_W = ECC_CHECK_W + REQUEST_W;
  localparam int unsigned STORED_PA_W = ECC_CHECK_W + LINE_PA_W;
  localparam int unsigned STORED_SLOT_W = ECC_CHECK_W + SLOT_W;

  refetch_state_e                        state_q;
  kind_e                                 kind_q;
  logic                                  drop_q;
  logic                                  beat_q;
  logic                                  error_q;
  logic           [STORED_REQUEST_W-1:0] word_q;
  logic           [     STORED_PA_W-1:0] pa_q;
  logic           [   STORED_SLOT_W-1:0] slot_copy_q;

  logic           [      ECC_WORD_W-1:0] word_code;
  logic           [      ECC_DATA_W-1:0] word_data;
  logic                                  word_corrected;
  logic                                  word_bad;
  request_word_t                         fields;
  logic           [      ECC_WORD_W-1:0] slot_code;
  logic           [      ECC_DATA_W-1:0] slot_data;
  logic                                  slot_corrected;
  logic                                  slot_bad;
  logic                                  slot_known;
  logic                                  pa_load;
  logic           [       LINE_PA_W-1:0] pa_next;
  logic           [      ECC_WORD_W-1:0] pa_code;
  logic           [      ECC_DATA_W-1:0] pa_data;
  logic                                  pa_corrected;
  logic                                  pa_bad;
  logic                                  stop;
  logic                                  beat_last;

  // A free entry waits while its last close is still held in the update unit
  assign request_ready = (state_q == REFETCH_FREE) && !close_wait;

  // Request word and address with SECDED
  abt_secded_enc u_word_enc (
      .data(ECC_DATA_W'({request_va_bad, request_slot, request_va})),
      .code(word_code)
  );

  abt_secded_dec u_word_dec (
      .code({
        word_q[STORED_REQUEST_W-1:REQUEST_W], (ECC_DATA_W - REQUEST_W)'(0), word_q[REQUEST_W-1:0]
      }),
      .data(word_data),
      .single_error(word_corrected),
      .double_error(word_bad)
  );

  abt_secded_enc u_slot_enc (
      .data(ECC_DATA_W'(request_slot)),
      .code(slot_code)
  );

  abt_secded_dec u_slot_dec (
      .code({
        slot_copy_q[STORED_SLOT_W-1:SLOT_W], (ECC_DATA_W - SLOT_W)'(0), slot_copy_q[SLOT_W-1:0]
      }),
      .data(slot_data),
      .single_error(slot_corrected),
      .double_error(slot_bad)
  );

  assign fields = word_data[REQUEST_W-1:0];
  assign slot = word_bad ? slot_data[SLOT_W-1:0] : fields.slot;
  assign slot_known = !word_bad || !slot_bad;
  assign line_va = fields.line_va;
  assign lost = (state_q != REFETCH_FREE) && word_bad && !drop_q;
  assign stop = lost || drop_q;

  assign pa_load = ((state_q == REFETCH_LOOKUP) && pa_good) || (state_q == REFETCH_XLATE_WAIT && rsp_valid);
  assign pa_next = (state_q == REFETCH_LOOKUP) ? pa_lookup
                                               : {rsp_ppn, fields.line_va[PAGE_LINE_W-1:0]};

  abt_secded_enc u_pa_enc (
      .data(ECC_DATA_W'(pa_next)),
      .code(pa_code)
  );

  abt_secded_dec u_pa_dec (
      .code({pa_q[STORED_PA_W-1:LINE_PA_W], (ECC_DATA_W - LINE_PA_W)'(0), pa_q[LINE_PA_W-1:0]}),
      .data(pa_data),
      .single_error(pa_corrected),
      .double_error(pa_bad)
  );

  assign ar_line_pa = pa_data[LINE_PA_W-1:0];

  always_ff @(posedge clk) begin
    if (request_valid && request_ready) begin
      word_q <= {word_code[ECC_WORD_W-1:ECC_DATA_W], word_code[REQUEST_W-1:0]};
      slot_copy_q <= {slot_code[ECC_WORD_W-1:ECC_DATA_W], slot_code[SLOT_W-1:0]};
    end
    if (pa_load) begin
      pa_q <= {pa_code[ECC_WORD_W-1:ECC_DATA_W], pa_code[LINE_PA_W-1:0]};
    end
  end

  // Requests to the rest of the table
  assign update_want = (state_q == REFETCH_OWNER) && !slot_owned && !lost && !drop_q;
  // A request word that fails its check closes the entry, so it sends no translation or AR in
  // that cycle. A translation sent then would come back after the close, to the next refetch.
  assign xlate_want = (state_q == REFETCH_XLATE) && !stop;
  assign ar_want = (state_q == REFETCH_AR) && !pa_bad && !stop;

  assign beat_wait = (state_q == REFETCH_DATA);
  assign beat_second = beat_q;
  assign beat_drop = drop_q || word_bad;
  assign beat_error_held = error_q;
  assign beat_last = beat_valid && beat_q;

  assign close_request = (state_q == REFETCH_CLOSE);
  assign close_bus = (kind_q == KIND_BUS);
  assign close_xlate = (kind_q == KIND_XLATE);
  assign close_slot_good = slot_known;
  assign close_va_good = !word_bad && !fields.va_bad;

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= REFETCH_FREE;
      kind_q  <= KIND_XLATE;
      beat_q  <= 1'b0;
      error_q <= 1'b0;
      drop_q  <= 1'b0;
    end else begin
      // A close under way keeps its kind, so a bus error still gets its record
      if (lost) begin
        drop_q <= 1'b1;
      end
      if (lost && state_q != REFETCH_CLOSE) begin
        kind_q <= KIND_META;
      end

      unique case (state_q)
        REFETCH_FREE: begin
          drop_q <= 1'b0;
          if (request_valid && request_ready) begin
            state_q <= REFETCH_OWNER;
          end
        end
        REFETCH_OWNER: begin
          if (stop && (!slot_owned || !slot_known)) begin
            state_q <= REFETCH_CLOSE;
          end else if (update_taken) begin
            state_q <= REFETCH_LOOKUP;
          end
        end
        REFETCH_LOOKUP: begin
          if (pa_good) begin
            state_q <= REFETCH_AR;
          end else if (fields.va_bad) begin
            state_q <= REFETCH_CLOSE;
            kind_q  <= KIND_META;
          end else begin
            state_q <= REFETCH_XLATE;
          end
        end
        REFETCH_XLATE: begin
          if (stop) begin
            state_q <= REFETCH_CLOSE;
          end else if (xlate_go) begin
            state_q <= REFETCH_XLATE_WAIT;
          end
        end
        REFETCH_XLATE_WAIT: begin
          if (rsp_valid) begin
            if (stop) begin
              state_q <= REFETCH_CLOSE;
            end else if (rsp_fault) begin
              state_q <= REFETCH_CLOSE;
              kind_q  <= KIND_XLATE;
            end else begin
              state_q <= REFETCH_AR;
            end
          end
        end
        REFETCH_AR: begin
          if (stop) begin
            state_q <= REFETCH_CLOSE;
          end else if (pa_bad && fields.va_bad) begin
            state_q <= REFETCH_CLOSE;
            kind_q  <= KIND_META;
          end else if (pa_bad) begin
            state_q <= REFETCH_XLATE;
          end else if (ar_go) begin
            beat_q  <= 1'b0;
            error_q <= 1'b0;
            state_q <= REFETCH_DATA;
          end
        end
        REFETCH_DATA: begin
          if (beat_valid) begin
            beat_q  <= 1'b1;
            error_q <= error_q || beat_error;
            if (beat_last) begin
              if (beat_drop) begin
                state_q <= REFETCH_CLOSE;
              end else begin
                kind_q  <= KIND_BUS;
                state_q <= (beat_error || error_q) ? REFETCH_CLOSE : REFETCH_FREE;
              end
            end
          end
        end
        REFETCH_CLOSE: begin
          if (close_done) begin
            state_q <= REFETCH_FREE;
          end
        end
        default: state_q <= REFETCH_FREE;
      endcase
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Padding bits carry no information and corrections are silent
  logic unused_bits;
  assign unused_bits = ^{word_corrected, pa_corrected, slot_corrected,
                         slot_data[ECC_DATA_W-1:SLOT_W], slot_code[ECC_DATA_W-1:SLOT_W],
                         word_data[ECC_DATA_W-1:REQUEST_W],
                         pa_data[ECC_DATA_W-1:LINE_PA_W], word_code[ECC_DATA_W-1:REQUEST_W],
                         pa_code[ECC_DATA_W-1:LINE_PA_W]};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
