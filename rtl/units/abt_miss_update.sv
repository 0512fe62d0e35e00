// Line state updates of the miss table. A completed burst is chosen from the beat register in the
// cycle of its last data write. The refetch's PENDING and an entry close are each registered
// first and go out in a cycle without a completed burst, PENDING ahead of the close. The chosen
// update then leaves through an output register with one copy per tag bank, so that no net from
// the selection reaches the line-state flops of the tag stage.
module abt_miss_update
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Completed burst, and a beat entering the beat register
    input logic              burst_done,
    input logic              beat_next,
    input logic [SLOT_W-1:0] burst_slot,
    input logic              burst_error,

    // Entry close
    input  logic              close_valid,
    output logic              close_taken,
    input  logic [SLOT_W-1:0] close_slot,
    input  logic              close_xlate,
    input  logic              close_data_error,
    input  logic              close_fill,

    // A fill's close has left, so its slot is free
    output logic              close_release,
    output logic [SLOT_W-1:0] close_release_slot,

    // Refetch start
    input  logic              refetch_want,
    output logic              refetch_taken,
    input  logic [SLOT_W-1:0] refetch_slot,

    // A close or refetch update is registered and not yet sent
    output logic held_valid,

    // The refetch's own close is registered and cannot leave this cycle
    output logic refetch_close_wait,

    // Line interface, one registered copy per tag bank
    output logic        [TAG_BANKS-1:0]                  update_valid,
    output logic        [TAG_BANKS-1:0][TAG_INDEX_W-1:0] update_index,
    output line_state_e [TAG_BANKS-1:0]                  update_state,
    output logic        [TAG_BANKS-1:0]                  update_xlate,
    output logic        [TAG_BANKS-1:0]                  update_data_error
);
  logic              pending_valid_q;
  logic [SLOT_W-1:0] pending_slot_q;
  logic              close_valid_q;
  logic [SLOT_W-1:0] close_slot_q;
  logic              close_xlate_q;
  logic              close_data_error_q;
  logic              close_fill_q;
  logic              close_wait_q;
  logic              close_wait_next;
  logic              pending_send;
  logic              close_send;

  // Send order: burst, PENDING, close
  assign pending_send = pending_valid_q && !burst_done;
  assign close_send = close_valid_q && !burst_done && !pending_valid_q && !close_wait_q;

  // The refetch's PENDING is taken at once, so the refetch's AR never waits on other updates.
  // Its register is always empty by then, because the refetch cannot end before its PENDING has
  // left: its first R beat is a cycle without a completed burst, and its close is not taken
  // while the PENDING waits.
  assign refetch_taken = refetch_want && !pending_valid_q;
  assign close_taken = close_valid && !burst_done && !pending_valid_q && !close_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
      pending_slot_q  <= '0;
    end else if (refetch_taken) begin
      pending_valid_q <= 1'b1;
      pending_slot_q  <= refetch_slot;
    end else if (pending_send) begin
      pending_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
      close_slot_q <= '0;
      close_xlate_q <= 1'b0;
      close_data_error_q <= 1'b0;
      close_fill_q <= 1'b0;
    end else if (close_taken) begin
      close_valid_q <= 1'b1;
      close_slot_q <= close_slot;
      close_xlate_q <= close_xlate;
      close_data_error_q <= close_data_error;
      close_fill_q <= close_fill;
    end else if (close_send) begin
      close_valid_q <= 1'b0;
    end
  end

  // A fill's slot is released only as its ERROR leaves, so that a refetch waiting for the slot
  // marks it PENDING after that ERROR and never before it.
  assign close_release = close_send && close_fill_q;
  assign close_release_slot = close_slot_q;

  assign held_valid = pending_valid_q || close_valid_q;

  // The refetch entry takes no new request until its last close has left, or the next PENDING
  // could pass that ERROR. The entry's ready must come from flops, so a refetch close leaves
  // only in a cycle without an R beat and the wait is decided a cycle early from the beat
  // entering the beat register. The entry is then ready exactly in the cycle its close leaves.
  assign close_wait_next = beat_next && (close_taken ? !close_fill
                                                     : close_valid_q && !close_fill_q && !close_send);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_wait_q <= 1'b0;
    end else begin
      close_wait_q <= close_wait_next;
    end
  end

  assign refetch_close_wait = close_wait_q;

  // Update chosen this cycle, before the output register
  logic                     next_valid;
  logic        [SLOT_W-1:0] next_slot;
  line_state_e              next_state;
  logic                     next_xlate;
  logic                     next_data_error;

  always_comb begin
    next_valid = 1'b1;
    next_slot = burst_slot;
    next_state = burst_error ? LINE_ERROR : LINE_READY;
    next_xlate = 1'b0;
    next_data_error = 1'b0;
    if (pending_send) begin
      next_slot  = pending_slot_q;
      next_state = LINE_PENDING;
    end else if (close_send) begin
      next_slot = close_slot_q;
      next_state = LINE_ERROR;
      next_xlate = close_xlate_q;
      next_data_error = close_data_error_q;
    end else if (!burst_done) begin
      next_valid = 1'b0;
    end
  end

  // Output register per tag bank. A copy loads only for its own bank, so the copies differ
  // and synthesis keeps each one beside its bank.
  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_bank
    logic bank_hit;

    assign bank_hit = next_valid && next_slot[SLOT_W-1-:TAG_BANK_W] == TAG_BANK_W'(bank);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        update_valid[bank] <= 1'b0;
      end else begin
        update_valid[bank] <= bank_hit;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        update_index[bank] <= '0;
        update_state[bank] <= LINE_INVALID;
        update_xlate[bank] <= 1'b0;
        update_data_error[bank] <= 1'b0;
      end else if (bank_hit) begin
        update_index[bank] <= next_slot[TAG_INDEX_W-1:0];
        update_state[bank] <= next_state;
        update_xlate[bank] <= next_xlate;
        update_data_error[bank] <= next_data_error;
      end
    end
  end
endmodule
