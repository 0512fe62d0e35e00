// Closes miss entries that end without a good fill. It takes one entry at a time, reads its
// word, sets the line ERROR unless a bus error already did, and sends the fault record of a
// bus error. A line closed for an uncorrectable entry carries the data flag, and the data store
// makes the DATA record of each quad that reads it. A burst that ends with a bus error puts its
// entry, a fill or the refetch, into a queue at its last beat, so that the LINE_BUS records
// leave in the order those beats arrived. A refetch closed for another reason goes first,
// because the data store head waits on it. Other fills are picked round-robin, and the queue
// head and that pick take turns, so entries that fault again at once cannot hold off an older
// one and neither side can hold off the other.
module abt_miss_close
  import abt_pkg::*;
#(
    parameter  int unsigned ENTRIES = 128,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned INDEX_W = $clog2(ENTRIES + 1)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                [    ENTRIES:0] request,
    input  logic                                bus_close,
    input  logic                [  INDEX_W-1:0] bus_close_entry,
    output logic                                word_read,
    output logic                [  ENTRY_W-1:0] word_entry,
    output logic                [  INDEX_W-1:0] entry,
    input  logic                                kind_bus,
    input  logic                                kind_xlate,
    input  logic                                slot_good,
    input  logic                [   SLOT_W-1:0] slot_flops,
    input  logic                                word_good,
    input  logic                [   SLOT_W-1:0] word_slot,
    input  logic                [LINE_VA_W-1:0] word_va,
    output logic                                update_valid,
    input  logic                                update_ready,
    output logic                [   SLOT_W-1:0] update_slot,
    output logic                                update_xlate,
    output logic                                update_data_error,
           abt_stream_if.source                 fault_out,
    output logic                                done,
    output logic                                meta_error
);
  localparam int unsigned QUEUE_DEPTH = ENTRIES + 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    CLOSE_IDLE   = 2'd0,
    CLOSE_DECODE = 2'd1,
    CLOSE_SEND   = 2'd2
  } close_state_e;

  close_state_e                     state_q;
  logic                             found;
  logic         [      INDEX_W-1:0] pick;
  logic         [      ENTRY_W-1:0] fill_pick;
  logic                             fill_found;
  logic         [        ENTRIES:0] queued_q;
  logic                             queue_push;
  logic                             queue_ready;
  logic                             queue_valid;
  logic         [      INDEX_W-1:0] queue_head;
  logic                             head_live;
  logic         [QUEUE_COUNT_W-1:0] queue_count;
  logic                             queue_turn_q;
  logic                             refetch_first;
  logic                             take_queue;
  logic                             take_fill;
  logic                             start;
  logic                             kind_meta;
  logic                             record_valid_q;
  fault_rec_t                       record_q;

  // Bus closes in the order their last beats arrived. The queue has a place for every
  // candidate, and an entry is queued only once, so it never refuses one.
  assign queue_push = bus_close && queue_ready;

  abt_fifo #(
      .payload_t(logic [INDEX_W-1:0]),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(bus_close),
      .in_ready(queue_ready),
      .in_data(bus_close_entry),
      .out_valid(queue_valid),
      .out_ready((state_q == CLOSE_IDLE) && take_queue),
      .out_data(queue_head),
      .count(queue_count)
  );

  // Candidates in the queue, from their push until the engine takes them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      for (int candidate = 0; candidate <= ENTRIES; candidate++) begin
        if (queue_push && (bus_close_entry == INDEX_W'(candidate))) begin
          queued_q[candidate] <= 1'b1;
        end else if (start && take_queue && (queue_head == INDEX_W'(candidate))) begin
          queued_q[candidate] <= 1'b0;
        end
      end
    end
  end

  // Other closing fills, round-robin
  abt_miss_pick #(
      .WIDTH (ENTRIES),
      .ROTATE(1'b1)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(request[ENTRIES-1:0] & ~queued_q[ENTRIES-1:0]),
      .take(start && take_fill),
      .found(fill_found),
      .index(fill_pick)
  );

  // The queue head and the other fills take turns while both wait; a dropped head counts as the
  // queue's turn
  assign refetch_first = request[ENTRIES] && !queued_q[ENTRIES];
  assign take_queue = !refetch_first && queue_valid && (!fill_found || !queue_turn_q);
  assign take_fill = !refetch_first && !take_queue && fill_found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_turn_q <= 1'b0;
    end else if ((state_q == CLOSE_IDLE) && (take_queue || take_fill)) begin
      queue_turn_q <= take_queue;
    end
  end

  // A queue head whose candidate is not marked queued is dropped without a close. That cannot
  // happen, because a candidate is queued once and unmarked only as it is taken, but it keeps
  // the engine from closing an entry on a queue word alone.
  assign head_live = (queue_head <= INDEX_W'(ENTRIES)) && queued_q[queue_head];
  assign found = refetch_first || (take_queue && head_live) || take_fill;
  assign pick = refetch_first ? INDEX_W'(ENTRIES) : take_queue ? queue_head : INDEX_W'(fill_pick);

  assign start = (state_q == CLOSE_IDLE) && found;
  assign word_read = start && !pick[ENTRY_W];
  assign word_entry = pick[ENTRY_W-1:0];
  assign kind_meta = !kind_bus && !kind_xlate;

  // The entry's word arrives in the decode cycle; an uncorrectable one is counted here
  // unless it is what closed the entry
  assign meta_error = (state_q == CLOSE_DECODE) && (!slot_good || !word_good) && !kind_meta;

  assign done = (state_q == CLOSE_SEND)
                && (!update_valid || update_ready)
                && (!record_valid_q || fault_out.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CLOSE_IDLE;
      entry <= '0;
      update_valid <= 1'b0;
      record_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        CLOSE_IDLE: begin
          if (start) begin
            entry   <= pick;
            state_q <= CLOSE_DECODE;
          end
        end
        CLOSE_DECODE: begin
          update_valid <= !kind_bus && (slot_good || word_good);
          record_valid_q <= kind_bus;
          state_q <= CLOSE_SEND;
        end
        CLOSE_SEND: begin
          if (update_ready) begin
            update_valid <= 1'b0;
          end
          if (fault_out.ready) begin
            record_valid_q <= 1'b0;
          end
          if (done) begin
            state_q <= CLOSE_IDLE;
          end
        end
        default: state_q <= CLOSE_IDLE;
      endcase
    end
  end

  // The slot comes from the flop copy, or from the entry word when the flops cannot be corrected
  always_ff @(posedge clk) begin
    if (state_q == CLOSE_DECODE) begin
      update_slot <= slot_good ? slot_flops : word_slot;
      update_xlate <= kind_xlate;
      update_data_error <= kind_meta;
      record_q <= '0;
      record_q.kind <= FAULT_LINE_BUS;
      record_q.status <= STATUS_BUS_ERROR;
      record_q.address <= {word_good ? word_va : LINE_VA_W'(0), LINE_OFS_W'(0)};
    end
  end

  assign fault_out.valid = record_valid_q;
  assign fault_out.data  = record_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The count is read by the checker and the proofs only
  logic unused_count;
  assign unused_count = ^queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
