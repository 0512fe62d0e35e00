// Reference counts of the tag stage against the footprint FIFO entries that hold each
// line, victims, and a stall that stays inside the stage
module abt_tag_prop_chk
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic drain,
    input logic served,
    input logic done,
    input logic [TAG_BANKS-1:0][TAG_SET_W-1:0] lookup_set,
    input logic [TAG_BANKS-1:0] alloc,
    input logic [TAG_BANKS-1:0][TAG_WAY_W-1:0] victim_way,
    input logic lookup_valid,
    input logic [TAG_BANKS-1:0] resolved,
    input logic [TAG_BANKS-1:0] lookup_lines,
    input logic [TAG_BANKS-1:0][TAG_WAY_W-1:0] resolved_way,
    input logic out_valid,
    input logic [TAG_BANKS-1:0] out_line_valid,
    input logic [TAG_BANKS-1:0][SLOT_W-1:0] out_line_slot,
    input logic push,
    input logic [TAG_BANKS-1:0] push_line_valid,
    input logic [TAG_BANKS-1:0][SLOT_W-1:0] push_line_slot,
    input logic release_valid,
    input logic [TAG_BANKS-1:0] release_line,
    input logic [TAG_BANKS-1:0][SLOT_W-1:0] release_slot,
    input logic [TAG_BANKS-1:0][REFCOUNT_W-1:0] release_count,
    input logic [TAG_BANKS-1:0] release_count_good,
    input logic [TAG_BANKS-1:0][TAG_WAYS-1:0][WORD_W-1:0] set_count_word,
    input logic [TAG_BANKS-1:0][TAG_WAYS-1:0] set_count_lost,
    input logic [TAG_BANKS-1:0][TAG_SETS*TAG_WAYS-1:0] pinned,
    input line_state_e bank0_state[TAG_SETS*TAG_WAYS],
    input line_state_e bank1_state[TAG_SETS*TAG_WAYS],
    input line_state_e bank2_state[TAG_SETS*TAG_WAYS],
    input line_state_e bank3_state[TAG_SETS*TAG_WAYS],
    input logic [TAG_BANKS-1:0][TAG_SETS*TAG_WAYS-1:0] line_state_bad,
    input logic [TAG_BANKS-1:0][TAG_SETS*TAG_WAYS-1:0] line_xlate,
    input logic [TAG_BANKS-1:0][TAG_SETS*TAG_WAYS-1:0] line_data_error,
    input logic [TAG_BANKS-1:0] update_valid,
    input logic [TAG_BANKS-1:0][SLOT_W-TAG_BANK_W-1:0] update_index,
    input line_state_e [TAG_BANKS-1:0] update_state,
    input logic [TAG_BANKS-1:0] update_xlate,
    input logic [TAG_BANKS-1:0] update_data_error,
    input logic lookup_advance,
    input logic out_ready,
    input logic alloc_valid,
    input logic alloc_ready,
    input logic alloc_launch
);
  localparam int unsigned INDEX_W = SLOT_W - TAG_BANK_W;

  line_state_e line_state[TAG_BANKS][TAG_SETS*TAG_WAYS];

  assign line_state[0] = bank0_state;
  assign line_state[1] = bank1_state;
  assign line_state[2] = bank2_state;
  assign line_state[3] = bank3_state;

  // Shadow count per line of the FIFO entries that use it, from FIFO writes and retires
  logic [REFCOUNT_W-1:0] fifo_count[CACHE_LINES];
  logic [TAG_BANKS-1:0] release_used;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int slot = 0; slot < CACHE_LINES; slot++) begin
        fifo_count[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < CACHE_LINES; slot++) begin
        automatic logic [REFCOUNT_W-1:0] count = fifo_count[slot];
        for (int bank = 0; bank < TAG_BANKS; bank++) begin
          if (push && push_line_valid[bank] && push_line_slot[bank] == SLOT_W'(slot)) begin
            count = count + 1'b1;
          end
          if (release_valid && release_line[bank] && release_slot[bank] == SLOT_W'(slot)) begin
            count = count - 1'b1;
          end
        end
        fifo_count[slot] <= count;
      end
    end
  end

  // References a line holds: FIFO entries, the output register and the lookup stage
  function automatic logic [REFCOUNT_W-1:0] held(input logic [SLOT_W-1:0] slot);
    logic [TAG_BANK_W-1:0] bank;
    logic [REFCOUNT_W-1:0] count;
    bank  = slot[SLOT_W-1-:TAG_BANK_W];
    count = fifo_count[slot];
    if (out_valid && out_line_valid[bank] && out_line_slot[bank] == slot) begin
      count = count + 1'b1;
    end
    if (lookup_valid && resolved[bank]
        && {bank, lookup_set[bank], resolved_way[bank]} == slot) begin
      count = count + 1'b1;
    end
    return count;
  endfunction

  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_bank
    logic [SLOT_W-1:0] victim_slot;

    // Every line of the looked-up set whose count can be read and is not pinned holds
    // exactly its stored count of references
    for (genvar way = 0; way < TAG_WAYS; way++) begin : g_way
      logic [SLOT_W-1:0] slot;
      logic              readable;

      assign slot = {TAG_BANK_W'(bank), lookup_set[bank], TAG_WAY_W'(way)};
      assign readable = !set_count_lost[bank][way]
                        && !pinned[bank][{lookup_set[bank], TAG_WAY_W'(way)}];

      a_count_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          readable |-> (set_count_word[bank][way][REFCOUNT_W-1:0] == held(
          slot
      )));
    end

    // An entry leaving the stage names every line by its own bank
    a_out_slot_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        (out_valid && out_line_valid[bank])
        |-> (out_line_slot[bank][SLOT_W-1-:TAG_BANK_W] == TAG_BANK_W'(bank)));

    logic [INDEX_W-1:0] victim_index;

    assign victim_slot = {TAG_BANK_W'(bank), lookup_set[bank], victim_way[bank]};
    assign victim_index = {lookup_set[bank], victim_way[bank]};
    assign release_used[bank] = release_valid && release_line[bank];

    // A locked line, one that any entry still uses, that is pinned or that waits for
    // its fill, is never a victim
    a_victim_unused :
    assert property (@(posedge clk) disable iff (!rst_n) alloc[bank] |-> (held(victim_slot) == '0));
    a_victim_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc[bank] |-> (!pinned[bank][victim_index]
                         && !(line_state[bank][victim_index] == LINE_PENDING
                              && !line_state_bad[bank][victim_index])));

    // A miss table update lands in the next cycle, unless an allocation of the same line
    // or a clear point takes precedence
    a_update_lands :
    assert property (@(posedge clk) disable iff (!rst_n)
        (update_valid[bank] && !(alloc[bank] && victim_index == update_index[bank]) && !clear)
        |=> ((line_state[bank][$past(
        update_index[bank]
    )] == $past(
        update_state[bank]
    )) && (line_xlate[bank][$past(
        update_index[bank]
    )] == $past(
        update_xlate[bank]
    )) && (line_data_error[bank][$past(
        update_index[bank]
    )] == $past(
        update_data_error[bank]
    ))));

    // Every release matches a FIFO entry of the line, and the stored count, where it can
    // still be read, equals the references held
    a_release_used :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_used[bank] |-> (fifo_count[release_slot[bank]] != '0));
    a_release_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        (release_used[bank] && release_count_good[bank])
        |-> (release_count[bank] == held(
        release_slot[bank]
    )));
  end

  // The FIFO holds no entry at a clear point, so no count is lost
  logic fifo_idle;

  always_comb begin
    fifo_idle = 1'b1;
    for (int slot = 0; slot < CACHE_LINES; slot++) begin
      fifo_idle &= fifo_count[slot] == '0;
    end
  end

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> fifo_idle);

  // A clear point is made while lookups are stopped and the output register is empty, and
  // the invalidate is answered only after its clear
  a_clear_drained :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> (drain && !out_valid));
  a_done_served :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> served);

  // Only lines the sub-pass uses are resolved, and a sub-pass whose lookups are all done
  // holds none of them at a clear point, because the clear takes its references back
  a_resolved_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> ((resolved & ~lookup_lines) == '0));
  a_clear_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (clear && lookup_valid && ((lookup_lines & ~resolved) == '0)) |-> (resolved == '0));

  // A stalled lookup holds neither the FIFO nor the miss table: the output register
  // empties once the FIFO takes it, and an allocation leaves once the miss table does
  a_out_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && out_ready && !lookup_advance) |=> !out_valid);
  a_alloc_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_valid && alloc_ready && !alloc_launch) |=> !alloc_valid);
endmodule

bind abt_tag abt_tag_prop_chk u_prop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear_q),
    .drain(drain_q),
    .served(served_q),
    .done(done_q),
    .lookup_set(lookup_set_q),
    .alloc(bank_alloc_write),
    .victim_way(bank_victim_way),
    .lookup_valid(lookup_valid_q),
    .resolved(resolved_q),
    .lookup_lines(lookup_sub_q.line_valid & {abt_pkg::TAG_BANKS{!lookup_sub_q.mark.null_pass}}),
    .resolved_way(way_q),
    .out_valid(out_valid_q),
    .out_line_valid(out_entry_q.side.line_valid),
    .out_line_slot(out_entry_q.side.line_slot),
    .push(entry_out.valid && entry_out.ready),
    .push_line_valid(entry_out.data.side.line_valid),
    .push_line_slot(entry_out.data.side.line_slot),
    .release_valid(line.release_valid),
    .release_line(line.release_line),
    .release_slot(line.release_slot),
    .release_count({
      g_bank[3].u_bank.release_count_word[abt_pkg::REFCOUNT_W-1:0],
      g_bank[2].u_bank.release_count_word[abt_pkg::REFCOUNT_W-1:0],
      g_bank[1].u_bank.release_count_word[abt_pkg::REFCOUNT_W-1:0],
      g_bank[0].u_bank.release_count_word[abt_pkg::REFCOUNT_W-1:0]
    }),
    .release_count_good({
      !g_bank[3].u_bank.count_down_lost && !g_bank[3].u_bank.pinned_q[g_bank[3].u_bank.release_index],
      !g_bank[2].u_bank.count_down_lost && !g_bank[2].u_bank.pinned_q[g_bank[2].u_bank.release_index],
      !g_bank[1].u_bank.count_down_lost && !g_bank[1].u_bank.pinned_q[g_bank[1].u_bank.release_index],
      !g_bank[0].u_bank.count_down_lost && !g_bank[0].u_bank.pinned_q[g_bank[0].u_bank.release_index]
    }),
    .set_count_word({
      g_bank[3].u_bank.set_count_word,
      g_bank[2].u_bank.set_count_word,
      g_bank[1].u_bank.set_count_word,
      g_bank[0].u_bank.set_count_word
    }),
    .set_count_lost({
      g_bank[3].u_bank.set_count_lost,
      g_bank[2].u_bank.set_count_lost,
      g_bank[1].u_bank.set_count_lost,
      g_bank[0].u_bank.set_count_lost
    }),
    .pinned({
      g_bank[3].u_bank.pinned_q,
      g_bank[2].u_bank.pinned_q,
      g_bank[1].u_bank.pinned_q,
      g_bank[0].u_bank.pinned_q
    }),
    .bank0_state(g_bank[0].u_bank.state_q),
    .bank1_state(g_bank[1].u_bank.state_q),
    .bank2_state(g_bank[2].u_bank.state_q),
    .bank3_state(g_bank[3].u_bank.state_q),
    .line_state_bad({
      g_bank[3].u_bank.state_bad,
      g_bank[2].u_bank.state_bad,
      g_bank[1].u_bank.state_bad,
      g_bank[0].u_bank.state_bad
    }),
    .line_xlate({
      g_bank[3].u_bank.xlate_q,
      g_bank[2].u_bank.xlate_q,
      g_bank[1].u_bank.xlate_q,
      g_bank[0].u_bank.xlate_q
    }),
    .line_data_error({
      g_bank[3].u_bank.data_error_q,
      g_bank[2].u_bank.data_error_q,
      g_bank[1].u_bank.data_error_q,
      g_bank[0].u_bank.data_error_q
    }),
    .update_valid({
      g_bank[3].u_bank.update_valid,
      g_bank[2].u_bank.update_valid,
      g_bank[1].u_bank.update_valid,
      g_bank[0].u_bank.update_valid
    }),
    .update_index({
      g_bank[3].u_bank.update_index,
      g_bank[2].u_bank.update_index,
      g_bank[1].u_bank.update_index,
      g_bank[0].u_bank.update_index
    }),
    .update_state({
      g_bank[3].u_bank.update_state,
      g_bank[2].u_bank.update_state,
      g_bank[1].u_bank.update_state,
      g_bank[0].u_bank.update_state
    }),
    .update_xlate({
      g_bank[3].u_bank.update_xlate,
      g_bank[2].u_bank.update_xlate,
      g_bank[1].u_bank.update_xlate,
      g_bank[0].u_bank.update_xlate
    }),
    .update_data_error({
      g_bank[3].u_bank.update_data_error,
      g_bank[2].u_bank.update_data_error,
      g_bank[1].u_bank.update_data_error,
      g_bank[0].u_bank.update_data_error
    }),
    .lookup_advance(lookup_advance),
    .out_ready(entry_out.ready),
    .alloc_valid(alloc_valid_q),
    .alloc_ready(line.alloc_ready),
    .alloc_launch(alloc_launch)
);
