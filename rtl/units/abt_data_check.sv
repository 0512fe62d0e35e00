// Read and check stages of the data store. An issued entry waits in the read stage for the
// bank rows, which are checked in the check stage. There the entry either retires, or, on a
// double-bit error or a bad line state, rewinds the FIFO and refetches the failing line. The
// head then stays blocked until the refetch is seen to mark the line PENDING, or until the
// refetch's own closing update goes by. The third failure of one entry, or an unreadable
// payload, ends its quad with an error.
module abt_data_check
  import abt_pkg::*;
  import abt_data_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Issue and bank rows
    input  logic                                   issue,
    input  head_t                                  head,
    output logic                                   read_free,
    input  logic  [DATA_BANKS-1:0][BANK_ROW_W-1:0] row_data,
    input  logic  [DATA_BANKS-1:0][           1:0] row_single,
    input  logic  [DATA_BANKS-1:0][           1:0] row_double,

    // FIFO head as the refetch watch sees it
    input logic                                    rd_valid,
    input logic        [TAG_BANKS-1:0]             head_line_valid,
    input logic        [TAG_BANKS-1:0][SLOT_W-1:0] head_slot,
    input line_state_e [TAG_BANKS-1:0]             head_state,
    input logic        [TAG_BANKS-1:0]             head_state_bad,

    // Line state updates in flight, one per tag bank
    input logic        [TAG_BANKS-1:0]                  update_valid,
    input logic        [TAG_BANKS-1:0][TAG_INDEX_W-1:0] update_index,
    input line_state_e [TAG_BANKS-1:0]                  update_state,
    input logic        [TAG_BANKS-1:0]                  update_data_error,

    // Check stage
    output logic                                     check_valid,
    output head_t                                    check,
    output logic    [DATA_BANKS-1:0][BANK_ROW_W-1:0] check_data,
    output action_e                                  action,
    output logic    [TAG_BANK_W-1:0]                 fail_line,
    output logic                                     end_of_quad,
    output logic                                     quad_error,

    // Retire
    input  logic out_free,
    input  logic fault_free,
    input  logic data_record,
    input  logic lost_record,
    output logic need_out,
    output logic need_fault,
    output logic check_go,
    output logic check_retire,
    output logic check_rewind,

    // Refetch
    output logic                 refetch_valid,
    input  logic                 refetch_ready,
    output logic [   SLOT_W-1:0] refetch_slot,
    output logic [LINE_VA_W-1:0] refetch_line_va,
    output logic                 refetch_va_bad,
    output logic                 watch_valid,

    output err_count_t err_event
);
  logic                                   read_valid_q;
  head_t                                  read_q;
  logic                                   read_move;
  logic                                   check_valid_q;
  head_t                                  check_q;
  logic  [DATA_BANKS-1:0][BANK_ROW_W-1:0] check_data_q;
  logic  [DATA_BANKS-1:0][           1:0] check_single_q;
  logic  [DATA_BANKS-1:0][           1:0] check_double_q;

  logic  [DATA_BANKS-1:0]                 bank_double;
  logic  [ TAG_BANKS-1:0]                 tag_refetch;
  logic                                   fail;
  logic  [   RETRY_W-1:0]                 retries_q;
  logic                                   quad_error_q;

  logic                                   refetch_valid_q;
  logic  [    SLOT_W-1:0]                 refetch_slot_q;
  logic  [ LINE_VA_W-1:0]                 refetch_va_q;
  logic                                   refetch_va_bad_q;
  logic                                   watch_valid_q;
  logic  [    SLOT_W-1:0]                 watch_slot_q;
  logic                                   watch_marked_q;
  logic                                   watch_free_q;
  logic                                   watch_seen;
  logic  [TAG_BANK_W-1:0]                 watch_bank;
  logic                                   watch_update;
  logic                                   watch_pending;
  logic                                   watch_closed;
  logic                                   watch_lost;

  // Read stage: the RAM output holds while this stage waits
  assign read_move = read_valid_q && (!check_valid_q || check_retire);
  assign read_free = !read_valid_q || read_move;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (check_rewind) begin
      read_valid_q <= 1'b0;
    end else if (issue) begin
      read_valid_q <= 1'b1;
    end else if (read_move) begin
      read_valid_q <= 1'b0;
    end
  end

  // Loaded whenever the stage is free, not on issue, to keep the line states that decide issue
  // off the enable of its 700 flops
  always_ff @(posedge clk) begin
    if (read_free) begin
      read_q <= head;
    end
  end

  // Check stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else if (check_rewind) begin
      check_valid_q <= 1'b0;
    end else if (read_move) begin
      check_valid_q <= 1'b1;
    end else if (check_retire) begin
      check_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_move) begin
      check_q <= read_q;
      check_data_q <= row_data;
      check_single_q <= row_single;
      check_double_q <= row_double;
    end
  end

  assign check_valid = check_valid_q;
  assign check = check_q;
  assign check_data = check_data_q;

  // Entry decision
  always_comb begin
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      bank_double[bank] = check_q.bank_read[bank] && |check_double_q[bank];
    end

    // A translation fault parks its warp under the line's page, which a bad tag cannot give,
    // so that line goes to the refetch entry, which ends it with the data flag. A bus error's
    // record was written when its fill closed, so its line is taken as it stands.
    tag_refetch = check_q.line_tag_bad & check_q.line_error & check_q.line_xlate
                  & ~check_q.line_data_error;

    fail = |check_q.line_bad || |bank_double || |tag_refetch;
    fail_line = '0;
    for (int bank = DATA_BANKS - 1; bank >= 0; bank--) begin
      if (bank_double[bank]) begin
        fail_line = check_q.bank_line[bank];
      end
    end
    for (int index = TAG_BANKS - 1; index >= 0; index--) begin
      if (tag_refetch[index]) begin
        fail_line = TAG_BANK_W'(index);
      end
    end
    for (int index = TAG_BANKS - 1; index >= 0; index--) begin
      if (check_q.line_bad[index]) begin
        fail_line = TAG_BANK_W'(index);
      end
    end

    end_of_quad = check_q.entry.side.mark.last_pass && check_q.entry.side.mark.last_sub;

    if (quad_error_q) begin
      action = ACT_SKIP;
    end else if (check_q.payload_bad) begin
      action = ACT_FIFO_ERROR;
    end else if (fail && retries_q < RETRY_W'(RETRIES)) begin
      action = ACT_REFETCH;
    end else if (fail) begin
      action = ACT_DATA_ERROR;
    end else begin
      action = ACT_PASS;
    end

    need_out = (action == ACT_PASS) ? check_q.entry.side.mark.last_sub
                                    : (action != ACT_REFETCH && end_of_quad);
    need_fault = (action == ACT_PASS) ? (end_of_quad && data_record)
                                      : (action != ACT_REFETCH && end_of_quad && lost_record);
  end

  assign check_go = check_valid_q && !(need_out && !out_free) && !(need_fault && !fault_free);
  assign check_retire = check_go && action != ACT_REFETCH;
  assign check_rewind = check_go && action == ACT_REFETCH;
  assign quad_error = quad_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retries_q <= '0;
      quad_error_q <= 1'b0;
    end else begin
      if (check_rewind) begin
        retries_q <= retries_q + 1'b1;
      end else if (check_retire) begin
        retries_q <= '0;
      end
      if (check_retire && (action == ACT_FIFO_ERROR || action == ACT_DATA_ERROR)) begin
        quad_error_q <= !end_of_quad;
      end else if (check_retire && end_of_quad) begin
        quad_error_q <= 1'b0;
      end
    end
  end

  // Refetch request. The miss table marks the slot PENDING some clocks after it
  // takes the request, so the head stays blocked until we have seen that mark or the
  // refetch's own closing update. Otherwise the rewound entry could check the old row
  // or the old state again, or release the line under a refetch that has not started.
  always_comb begin
    watch_seen = 1'b0;
    for (int index = 0; index < TAG_BANKS; index++) begin
      if (watch_valid_q && rd_valid && head_line_valid[index] && head_slot[index] == watch_slot_q
          && !head_state_bad[index] && head_state[index] == LINE_PENDING) begin
        watch_seen = 1'b1;
      end
    end
  end

  // Updates for the watched slot. Only the refetch sends PENDING, and after it nothing but the
  // refetch's own READY or ERROR reaches the slot. Before it, a fill that still owns the slot
  // can close it with any state, the data flag included, so an ERROR with the data flag counts
  // as the close of a refetch that lost its request word only once the refetch entry has been
  // free for a cycle. The miss table frees the entry before that close reaches the update
  // register, and sends a fill's close for the slot no later than the entry's first free cycle.
  assign watch_bank = watch_slot_q[SLOT_W-1-:TAG_BANK_W];
  assign watch_update = update_valid[watch_bank]
                        && update_index[watch_bank] == watch_slot_q[TAG_INDEX_W-1:0];
  assign watch_pending = watch_update && update_state[watch_bank] == LINE_PENDING;
  assign watch_closed = watch_marked_q && watch_update
                        && (update_state[watch_bank] == LINE_READY
                            || update_state[watch_bank] == LINE_ERROR);
  assign watch_lost = !watch_marked_q && watch_free_q && watch_update
                      && update_state[watch_bank] == LINE_ERROR
                      && update_data_error[watch_bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refetch_valid_q <= 1'b0;
      watch_valid_q   <= 1'b0;
      watch_marked_q  <= 1'b0;
      watch_free_q    <= 1'b0;
    end else begin
      if (check_rewind) begin
        refetch_valid_q <= 1'b1;
      end else if (refetch_ready) begin
        refetch_valid_q <= 1'b0;
      end
      if (refetch_valid_q && refetch_ready) begin
        watch_valid_q <= 1'b1;
      end else if (watch_seen || watch_closed || watch_lost) begin
        watch_valid_q <= 1'b0;
      end
      if (refetch_valid_q && refetch_ready) begin
        watch_marked_q <= 1'b0;
      end else if (watch_valid_q && watch_pending) begin
        watch_marked_q <= 1'b1;
      end
      if (refetch_valid_q && refetch_ready) begin
        watch_free_q <= 1'b0;
      end else if (watch_valid_q && refetch_ready) begin
        watch_free_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_rewind) begin
      refetch_slot_q <= check_q.entry.side.line_slot[fail_line];
      refetch_va_q <= check_q.line_va[fail_line];
      refetch_va_bad_q <= check_q.line_tag_bad[fail_line];
    end
    if (refetch_valid_q && refetch_ready) begin
      watch_slot_q <= refetch_slot_q;
    end
  end

  assign refetch_valid = refetch_valid_q;
  assign refetch_slot = refetch_slot_q;
  assign refetch_line_va = refetch_va_q;
  assign refetch_va_bad = refetch_va_bad_q;
  assign watch_valid = watch_valid_q;

  // Events, counted per word or line and registered; the miss table counts refetches as
  // it starts them
  logic       check_fail;
  logic       tag_needed;
  err_count_t err_next;

  assign check_fail = check_go && (action == ACT_REFETCH || action == ACT_DATA_ERROR);

  // The failing line's tag is needed unless we refetch it for a double-bit error alone. A READY
  // line's fill recorded its PA, so that refetch goes out without the tag. A bad state hides
  // whether the walk faulted, so its refetch may have to translate again.
  assign tag_needed = action == ACT_DATA_ERROR || check_q.line_bad[fail_line]
                      || tag_refetch[fail_line];

  always_comb begin
    err_next = '0;
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      for (int word = 0; word < 2; word++) begin
        err_next[CNT_DATA_SBE] += EVENT_W'(check_retire && action == ACT_PASS
                                            && check_q.bank_read[bank]
                                            && check_single_q[bank][word]);
      end
    end
    for (int index = 0; index < TAG_BANKS; index++) begin
      err_next[CNT_STATE_PARITY] += EVENT_W'(check_fail && check_q.line_bad[index]);
    end
    err_next[CNT_DATA_DBE] = EVENT_W'(check_fail && |bank_double);
    err_next[CNT_TAG_PARITY] = EVENT_W'(check_fail && tag_needed && check_q.line_tag_bad[fail_line]);
    err_next[CNT_FIFO_DBE] = EVENT_W'(check_retire && check_q.payload_bad)
                              + EVENT_W'(check_retire && check_q.side_repaired);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_event <= '0;
    end else begin
      err_event <= err_next;
    end
  end
endmodule
