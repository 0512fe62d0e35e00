// Assertions for the tag stage
module abt_tag_chk
  import abt_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       entry_valid,
    input logic                                       entry_ready,
    input fp_entry_t                                  entry_data,
    input logic                                       alloc_valid,
    input logic                                       alloc_ready,
    input logic        [   SLOT_W-1:0]                alloc_slot,
    input logic        [LINE_VA_W-1:0]                alloc_line_va,
    input logic                                       miss_idle,
    input logic        [TAG_BANKS-1:0]                update_valid,
    input line_state_e [TAG_BANKS-1:0]                update_state,
    input logic                                       release_valid,
    input logic        [TAG_BANKS-1:0]                release_line,
    input logic        [TAG_BANKS-1:0][   SLOT_W-1:0] release_slot,
    input logic                                       clear,
    input logic                                       drain,
    input logic                                       fifo_empty,
    input logic                                       inval_done,
    input logic        [TAG_BANKS-1:0]                resolved,
    input logic        [TAG_BANKS-1:0][ TAG_WAYS-1:0] set_hit,
    input logic        [TAG_BANKS-1:0]                bank_lookup,
    input logic        [TAG_BANKS-1:0]                release_count_zero,
    input logic        [TAG_BANKS-1:0]                bank_take,
    input logic        [TAG_BANKS-1:0]                bank_alloc_write,
    input logic        [TAG_BANKS-1:0][TAG_SET_W-1:0] lookup_set,
    input logic        [TAG_BANKS-1:0][TAG_WAY_W-1:0] hit_way,
    input logic        [TAG_BANKS-1:0][TAG_WAY_W-1:0] victim_way
);
  // Outputs hold while stalled
  a_entry_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_valid && !entry_ready) |=> (entry_valid && $stable(
      entry_data
  )));
  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_valid && !alloc_ready)
      |=> (alloc_valid && $stable(
      alloc_slot
  ) && $stable(
      alloc_line_va
  )));

  // A victim is written PENDING before the miss table sees it, so the handover never waits
  a_alloc_taken :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_ready);

  // Entry slots sit in the bank of their line
  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_bank
    a_entry_slot_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        (entry_valid && entry_data.side.line_valid[bank])
        |-> (entry_data.side.line_slot[bank][SLOT_W-1-:TAG_BANK_W] == TAG_BANK_W'(bank)));
    a_release_slot_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        (release_valid && release_line[bank])
        |-> (release_slot[bank][SLOT_W-1-:TAG_BANK_W] == TAG_BANK_W'(bank)));
    a_release_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        (release_valid && release_line[bank]) |-> !release_count_zero[bank]);
    a_one_hit :
    assert property (@(posedge clk) disable iff (!rst_n) bank_lookup[bank] |-> $onehot0(
        set_hit[bank]
    ));
  end

  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_update
    a_update_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_valid[bank] |-> (update_state[bank] != LINE_INVALID));
  end

  // An update in the miss table's output register never lands on a cleared line
  a_clear_no_update :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> (update_valid == '0));

  // The miss table drops its idle flag in the cycle after it takes an allocation and has
  // no update to send while the flag is up. The clear point waits for the flag.
  a_alloc_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_valid && alloc_ready) |=> !miss_idle);
  a_idle_no_update :
  assert property (@(posedge clk) disable iff (!rst_n) miss_idle |-> (update_valid == '0));
  a_clear_miss_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> $past(miss_idle));

  // Clear only with no reference outside the lookup stage and no lookup under way
  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> (drain && fifo_empty && !entry_valid && !alloc_valid && bank_lookup == '0));
  // The clear took back the references of a sub-pass caught in the lookup stage, so it
  // makes every lookup again
  a_clear_lookup_again :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> (resolved == '0));
  a_drain_no_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) drain |-> (bank_lookup == '0));
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) inval_done |=> !inval_done);

  // Tags written since reset. A hit and every line an entry names has one, so the head's
  // tag read, which names the refetch and fault addresses, never sees an unwritten tag.
  localparam int unsigned INDEX_W = SLOT_W - TAG_BANK_W;

  logic [TAG_BANKS-1:0][TAG_SETS*TAG_WAYS-1:0] tag_written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_written_q <= '0;
    end else begin
      for (int bank = 0; bank < TAG_BANKS; bank++) begin
        if (bank_alloc_write[bank]) begin
          tag_written_q[bank][{lookup_set[bank], victim_way[bank]}] <= 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_written
    a_hit_tag_written :
    assert property (@(posedge clk) disable iff (!rst_n) bank_take[bank] |-> tag_written_q[bank][{
      lookup_set[bank], hit_way[bank]
    }]);
    a_entry_tag_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        (entry_valid && entry_data.side.line_valid[bank])
        |-> tag_written_q[bank][entry_data.side.line_slot[bank][INDEX_W-1:0]]);
  end
endmodule

bind abt_tag abt_tag_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .entry_valid(entry_out.valid),
    .entry_ready(entry_out.ready),
    .entry_data(entry_out.data),
    .alloc_valid(line.alloc_valid),
    .alloc_ready(line.alloc_ready),
    .alloc_slot(line.alloc_slot),
    .alloc_line_va(line.alloc_line_va),
    .miss_idle(line.miss_idle),
    .update_valid(line.update_valid),
    .update_state(line.update_state),
    .release_valid(line.release_valid),
    .release_line(line.release_line),
    .release_slot(line.release_slot),
    .clear(clear_q),
    .drain(drain_q),
    .fifo_empty(fifo_empty),
    .inval_done(ctrl.texel_inval_done),
    .resolved(resolved_q),
    .set_hit({
      g_bank[3].u_bank.set_hit,
      g_bank[2].u_bank.set_hit,
      g_bank[1].u_bank.set_hit,
      g_bank[0].u_bank.set_hit
    }),
    .bank_lookup(bank_lookup),
    .release_count_zero({
      g_bank[3].u_bank.release_count_zero,
      g_bank[2].u_bank.release_count_zero,
      g_bank[1].u_bank.release_count_zero,
      g_bank[0].u_bank.release_count_zero
    }),
    .bank_take(bank_take),
    .bank_alloc_write(bank_alloc_write),
    .lookup_set(lookup_set_q),
    .hit_way(bank_hit_way),
    .victim_way(bank_victim_way)
);
