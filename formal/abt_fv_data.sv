// Data store behind the real footprint FIFO, with every other input free
module abt_fv_data
  import abt_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          push_valid,
    input line_state_e [ TAG_BANKS-1:0]                  head_state,
    input logic        [ TAG_BANKS-1:0]                  head_state_bad,
    input logic        [ TAG_BANKS-1:0]                  head_xlate,
    input logic        [ TAG_BANKS-1:0][  LINE_VA_W-1:0] head_line_va,
    input logic        [ TAG_BANKS-1:0]                  head_data_error,
    input logic        [ TAG_BANKS-1:0]                  head_tag_bad,
    input logic        [ TAG_BANKS-1:0]                  update_valid,
    input logic        [ TAG_BANKS-1:0][TAG_INDEX_W-1:0] update_index,
    input line_state_e [ TAG_BANKS-1:0]                  update_state,
    input logic        [ TAG_BANKS-1:0]                  update_data_error,
    input logic                                          refetch_ready,
    input logic                                          fill_valid,
    input logic        [    SLOT_W-1:0]                  fill_slot,
    input logic                                          fill_half,
    input logic        [AXI_DATA_W-1:0]                  fill_data,
    input logic                                          pass_ready,
    input logic                                          fault_ready
);

  abt_stream_if #(
      .payload_t(fp_entry_t)
  ) entry_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_fpfifo_if rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_line_if line (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(pass_raw_t)
  ) pass_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fault_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  logic       empty;
  err_count_t err_event;

  abt_fpfifo u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .entry_in(entry_in.sink),
      .rd(rd.fifo),
      .empty(empty)
  );

  abt_data dut (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd.data),
      .line(line.data),
      .pass_out(pass_out.source),
      .fault_out(fault_out.source),
      .err_event(err_event)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The RAM stand-in ignores what is written, so the pushed entries carry no data
  always_comb begin
    entry_in.valid = push_valid;
    entry_in.data  = '0;
  end

  always_comb begin
    line.head_state = head_state;
    line.head_state_bad = head_state_bad;
    line.head_xlate = head_xlate;
    line.head_line_va = head_line_va;
    line.head_data_error = head_data_error;
    line.head_tag_bad = head_tag_bad;
    line.update_valid = update_valid;
    line.update_index = update_index;
    line.update_state = update_state;
    line.update_data_error = update_data_error;
    line.refetch_ready = refetch_ready;
    line.fill_valid = fill_valid;
    line.fill_slot = fill_slot;
    line.fill_half = fill_half;
    line.fill_data = fill_data;
    pass_out.ready = pass_ready;
    fault_out.ready = fault_ready;
  end

  // A refetch waits from its request until the head shows the refetched slot PENDING, or
  // until the refetch's own closing update. That is the first READY or ERROR for the slot after
  // its PENDING update, or, with no PENDING, an ERROR with the data flag once the refetch entry
  // has been free for a cycle. This copies the data store's own watch from its ports.
  logic              watch_valid;
  logic [SLOT_W-1:0] watch_slot;
  logic              watch_marked;
  logic              watch_free;
  logic              watch_seen;
  logic              watch_pending;
  logic              watch_closed;
  logic              watch_lost;
  logic              refetch_wait;

  always_comb begin
    watch_seen = 1'b0;
    for (int index = 0; index < TAG_BANKS; index++) begin
      if (rd.rd_valid && rd.rd_entry.side.line_valid[index]
          && rd.rd_entry.side.line_slot[index] == watch_slot && !head_state_bad[index]
          && head_state[index] == LINE_PENDING) begin
        watch_seen = 1'b1;
      end
    end
    watch_pending = 1'b0;
    watch_closed = 1'b0;
    watch_lost = 1'b0;
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      if (update_valid[bank] && {TAG_BANK_W'(bank), update_index[bank]} == watch_slot) begin
        watch_pending = update_state[bank] == LINE_PENDING;
        watch_closed = update_state[bank] == LINE_READY || update_state[bank] == LINE_ERROR;
        watch_lost = update_state[bank] == LINE_ERROR && update_data_error[bank];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_valid <= 1'b0;
    end else if (line.refetch_valid && line.refetch_ready) begin
      watch_valid <= 1'b1;
    end else if (watch_seen || (watch_marked && watch_closed)
                 || (!watch_marked && watch_free && watch_lost)) begin
      watch_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_marked <= 1'b0;
      watch_free   <= 1'b0;
    end else if (line.refetch_valid && line.refetch_ready) begin
      watch_marked <= 1'b0;
      watch_free   <= 1'b0;
    end else begin
      if (watch_valid && watch_pending) begin
        watch_marked <= 1'b1;
      end
      if (watch_valid && line.refetch_ready) begin
        watch_free <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line.refetch_valid && line.refetch_ready) begin
      watch_slot <= line.refetch_slot;
    end
  end

  assign refetch_wait = line.refetch_valid || watch_valid;

  // Head whose lines are settled, and whose outputs are free. An update in flight for a line
  // decides alone: READY settles it, anything else waits for the tag state.
  logic [TAG_BANKS-1:0] line_settled;
  logic                 head_free;

  always_comb begin
    for (int index = 0; index < TAG_BANKS; index++) begin
      if (update_valid[index]
          && update_index[index] == rd.rd_entry.side.line_slot[index][TAG_INDEX_W-1:0]) begin
        line_settled[index] = !rd.rd_entry.side.line_valid[index]
                              || update_state[index] == LINE_READY;
      end else begin
        line_settled[index] = !rd.rd_entry.side.line_valid[index] || head_state_bad[index]
                              || head_state[index] == LINE_READY
                              || head_state[index] == LINE_ERROR;
      end
    end
  end

  assign head_free = rd.rd_valid && (rd.rd_payload_bad || (&line_settled)) && !refetch_wait
                     && pass_ready && fault_ready;

  // Head left in place
  logic head_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_kept <= 1'b0;
    end else begin
      head_kept <= rd.rd_valid && !rd.rd_advance && !rd.rewind;
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      if (head_free) begin
        assert (rd.rd_advance || rd.rewind);
      end
      if (head_kept) begin
        assert (rd.rd_valid);
      end
      assert (dut.watch_valid == watch_valid);
    end
  end

  // Rewind seen
  logic rewound;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rewound <= 1'b0;
    end else if (rd.rewind) begin
      rewound <= 1'b1;
    end
  end

  // Watch ended by the refetch's closing update while the tag state of the slot was bad
  logic closed_by_update;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_by_update <= 1'b0;
    end else if (line.refetch_valid && line.refetch_ready) begin
      closed_by_update <= 1'b0;
    end else if (watch_valid && !watch_seen
                 && ((watch_marked && watch_closed) || (!watch_marked && watch_free && watch_lost))) begin
      closed_by_update <= 1'b1;
    end
  end

  // Watch ended by the close of a refetch that lost its request word
  logic closed_by_lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_by_lost <= 1'b0;
    end else if (line.refetch_valid && line.refetch_ready) begin
      closed_by_lost <= 1'b0;
    end else if (watch_valid && !watch_seen && !watch_marked && watch_free && watch_lost) begin
      closed_by_lost <= 1'b1;
    end
  end

  // Heads taken with each kind of line, after a rewind, and on a READY update in flight
  always_comb begin
    if (rst_n) begin
      cover (rd.rd_advance && (&rd.rd_entry.side.line_valid) && !rd.rd_payload_bad
             && (head_state == {TAG_BANKS{LINE_READY}}) && !(|head_state_bad));
      cover (rd.rd_advance && rd.rd_entry.side.line_valid[0] && !rd.rd_payload_bad
             && (head_state[0] == LINE_ERROR) && !head_state_bad[0]);
      cover (rd.rd_advance && rd.rd_entry.side.line_valid[0] && !rd.rd_payload_bad
             && head_state_bad[0]);
      cover (rd.rd_advance && rd.rd_payload_bad);
      cover (rd.rd_advance && rewound && !refetch_wait);
      cover (rd.rd_advance && rd.rd_entry.side.line_valid[0] && !rd.rd_payload_bad
             && update_valid[0]
             && update_index[0] == rd.rd_entry.side.line_slot[0][TAG_INDEX_W-1:0]
             && update_state[0] == LINE_READY && head_state[0] == LINE_PENDING);
      cover (rd.rd_advance && closed_by_update && !refetch_wait);
      cover (rd.rd_advance && closed_by_lost && !refetch_wait);
    end
  end
endmodule
