// Assertions for the data store
module abt_data_chk
  import abt_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               pass_valid,
    input logic                                               pass_ready,
    input pass_raw_t                                          pass_data,
    input logic                                               fault_valid,
    input logic                                               fault_ready,
    input fault_rec_t                                         fault_data,
    input logic                                               refetch_valid,
    input logic                                               refetch_ready,
    input logic        [         SLOT_W-1:0]                  refetch_slot,
    input logic                                               refetch_va_bad,
    input logic                                               watch_valid,
    input logic                                               rd_valid,
    input logic                                               rd_advance,
    input logic                                               retire,
    input logic                                               rewind,
    input logic                                               check_valid,
    input logic                                               issue,
    input logic                                               payload_bad,
    input logic        [      TAG_BANKS-1:0]                  line_valid,
    input texel_ref_t  [TEXELS_PER_PASS-1:0]                  head_texel,
    input logic        [     DATA_BANKS-1:0][ TAG_BANK_W-1:0] bank_line,
    input logic        [      TAG_BANKS-1:0][     SLOT_W-1:0] line_slot,
    input logic        [      TAG_BANKS-1:0]                  update_valid,
    input logic        [      TAG_BANKS-1:0][TAG_INDEX_W-1:0] update_index,
    input line_state_e [      TAG_BANKS-1:0]                  update_state,
    input logic        [      TAG_BANKS-1:0]                  update_data_error,
    input logic                                               fill_valid,
    input logic        [         SLOT_W-1:0]                  fill_slot,
    input logic                                               fill_half,
    input logic        [     DATA_BANKS-1:0]                  read_enable,
    input logic        [     DATA_BANKS-1:0][     SLOT_W-1:0] read_row
);
  // Longest wait on a refetch. Memory answers within a few hundred clocks, so this is only
  // reached when nothing will ever end the wait.
  localparam int unsigned WATCHDOG = 4096;
  localparam int unsigned WAIT_W = $clog2(WATCHDOG) + 1;

  logic [WAIT_W-1:0] request_wait_q;
  logic [WAIT_W-1:0] watch_wait_q;
  logic [WAIT_W-1:0] reread_wait_q;
  logic              rewound_q;

  // Wait counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_wait_q <= '0;
      watch_wait_q <= '0;
      reread_wait_q <= '0;
      rewound_q <= 1'b0;
    end else begin
      request_wait_q <= (refetch_valid && !refetch_ready) ? request_wait_q + 1'b1 : '0;
      watch_wait_q   <= watch_valid ? watch_wait_q + 1'b1 : '0;
      if (rewind) begin
        rewound_q <= 1'b1;
      end else if (issue) begin
        rewound_q <= 1'b0;
      end
      reread_wait_q <= rewound_q ? reread_wait_q + 1'b1 : '0;
    end
  end

  // Every wait on a refetch ends: the entry takes the request, the line leaves READY, and the
  // rewound entry is read again
  a_refetch_taken :
  assert property (@(posedge clk) disable iff (!rst_n) request_wait_q < WAIT_W'(WATCHDOG));
  a_watch_ends :
  assert property (@(posedge clk) disable iff (!rst_n) watch_wait_q < WAIT_W'(WATCHDOG));
  a_rewound_read :
  assert property (@(posedge clk) disable iff (!rst_n) reread_wait_q < WAIT_W'(WATCHDOG));

  // The watch ends at the latest on the refetch's own closing update, and only once the
  // refetch has started or closed. We follow the refetch from the ports: its PENDING is the
  // only PENDING update for the slot, and its close is the first READY or ERROR after that.
  // Without a PENDING, its close is an ERROR with the data flag once the entry has been free.
  logic                  watched_q;
  logic                  marked_q;
  logic                  free_q;
  logic [    SLOT_W-1:0] watched_slot_q;
  logic [TAG_BANK_W-1:0] watched_bank;
  logic                  slot_update;
  logic                  started;
  logic                  closing;

  assign watched_bank = watched_slot_q[SLOT_W-1-:TAG_BANK_W];
  assign slot_update = update_valid[watched_bank]
                       && update_index[watched_bank] == watched_slot_q[TAG_INDEX_W-1:0];
  assign started = watched_q && slot_update && update_state[watched_bank] == LINE_PENDING;
  assign closing = watched_q && slot_update
                   && ((marked_q && update_state[watched_bank] inside {LINE_READY, LINE_ERROR})
                       || (!marked_q && free_q && update_state[watched_bank] == LINE_ERROR
                           && update_data_error[watched_bank]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_q <= 1'b0;
      marked_q  <= 1'b0;
      free_q    <= 1'b0;
    end else if (refetch_valid && refetch_ready) begin
      watched_q <= 1'b1;
      marked_q  <= 1'b0;
      free_q    <= 1'b0;
    end else begin
      if (started) begin
        marked_q <= 1'b1;
      end
      if (watched_q && refetch_ready) begin
        free_q <= 1'b1;
      end
      if (closing) begin
        watched_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (refetch_valid && refetch_ready) begin
      watched_slot_q <= refetch_slot;
    end
  end

  // A new request taken in the same cycle starts the next watch
  a_watch_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (closing && !(refetch_valid && refetch_ready)) |=> !watch_valid);

  // A fill's close of the slot before the PENDING never ends the watch. The first cycle after
  // a reset is left out, because its past values are those before the reset.
  a_watch_own_end :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rst_n
  ) && $fell(
      watch_valid
  )) |-> $past(
      marked_q || closing
  ));

  // Outputs hold while stalled
  a_pass_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pass_valid && !pass_ready) |=> (pass_valid && $stable(
      pass_data
  )));
  a_fault_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fault_valid && !fault_ready) |=> (fault_valid && $stable(
      fault_data
  )));
  a_refetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (refetch_valid && !refetch_ready)
      |=> (refetch_valid && $stable(
      refetch_slot
  ) && $stable(
      refetch_va_bad
  )));

  // One refetch at a time, and nothing read while it is outstanding
  a_rewind_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rewind |-> (!refetch_valid && !watch_valid));
  a_issue_idle :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (!refetch_valid && !watch_valid));

  // FIFO read side
  a_advance_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_advance |-> rd_valid);
  a_retire_checked :
  assert property (@(posedge clk) disable iff (!rst_n) (retire || rewind) |-> check_valid);
  a_retire_or_rewind :
  assert property (@(posedge clk) disable iff (!rst_n) !(retire && rewind));

  // A line is read early on its READY update only because every beat of it was on the fill
  // port before that update, so the banks hold or write it by the time of the read. A line
  // whose update in flight is anything else is not read before the tag stage shows it.
  for (genvar index = 0; index < TAG_BANKS; index++) begin : g_line
    logic in_flight;

    assign in_flight = update_valid[index]
                       && update_index[index] == line_slot[index][TAG_INDEX_W-1:0];

    a_ready_after_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        (update_valid[index] && update_state[index] == LINE_READY)
        |-> !(fill_valid && fill_slot == {TAG_BANK_W'(index), update_index[index]}));
    a_read_in_flight_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        (issue && !payload_bad && line_valid[index] && in_flight)
        |-> update_state[index] == LINE_READY);
  end

  // Every data bank of a sub-pass belongs to one of its lines; border and corner
  // texels take no line
  for (genvar texel = 0; texel < TEXELS_PER_PASS; texel++) begin : g_texel
    a_bank_one_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        (issue && !payload_bad && head_texel[texel].valid && !head_texel[texel].border
         && !head_texel[texel].corner)
        |-> (bank_line[head_texel[texel].bank] == head_texel[texel].line
             && line_valid[head_texel[texel].line]));
  end

  // Rows written since reset, followed from the fill port: a beat is written into the four
  // banks of its half a cycle after it arrives. A read in the cycle of that write gets the
  // old word from the RAM and takes the registered beat instead, so there the write counts.
  localparam int unsigned BEAT_BANKS = DATA_BANKS / BEATS_PER_LINE;

  logic                 beat_write_q;
  logic                 beat_half_q;
  logic [   SLOT_W-1:0] beat_row_q;
  logic [DATA_ROWS-1:0] row_written_q[DATA_BANKS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_write_q <= 1'b0;
      beat_half_q  <= 1'b0;
      beat_row_q   <= '0;
      for (int bank = 0; bank < DATA_BANKS; bank++) begin
        row_written_q[bank] <= '0;
      end
    end else begin
      beat_write_q <= fill_valid;
      beat_half_q  <= fill_half;
      beat_row_q   <= fill_slot;
      for (int bank = 0; bank < DATA_BANKS; bank++) begin
        if (beat_write_q && beat_half_q == 1'(bank / BEAT_BANKS)) begin
          row_written_q[bank][beat_row_q] <= 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_row
    a_row_read_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_enable[bank] |-> (row_written_q[bank][read_row[bank]]
                               || (beat_write_q && beat_half_q == 1'(bank / BEAT_BANKS)
                                   && beat_row_q == read_row[bank])));
  end
endmodule

bind abt_data abt_data_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pass_valid(pass_out.valid),
    .pass_ready(pass_out.ready),
    .pass_data(pass_out.data),
    .fault_valid(fault_out.valid),
    .fault_ready(fault_out.ready),
    .fault_data(fault_out.data),
    .refetch_valid(line.refetch_valid),
    .refetch_ready(line.refetch_ready),
    .refetch_slot(line.refetch_slot),
    .refetch_va_bad(line.refetch_va_bad),
    .watch_valid(watch_valid),
    .rd_valid(rd.rd_valid),
    .rd_advance(rd.rd_advance),
    .retire(rd.retire),
    .rewind(rd.rewind),
    .check_valid(check_valid),
    .issue(issue),
    .payload_bad(rd.rd_payload_bad),
    .line_valid(rd.rd_entry.side.line_valid),
    .head_texel(head_texel),
    .bank_line(head.bank_line),
    .line_slot(rd.rd_entry.side.line_slot),
    .update_valid(line.update_valid),
    .update_index(line.update_index),
    .update_state(line.update_state),
    .update_data_error(line.update_data_error),
    .fill_valid(line.fill_valid),
    .fill_slot(line.fill_slot),
    .fill_half(line.fill_half),
    .read_enable(read_enable),
    .read_row(read_row)
);
