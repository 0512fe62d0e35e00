// Assertions for the fault manager
module abt_fault_chk
  import abt_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic       [            3:0]                  rec_valid,
    input logic       [            3:0]                  rec_ready,
    input fault_rec_t [            3:0]                  rec_data,
    input logic                                          fault_valid,
    input logic       [WARP_SLOT_W-1:0]                  fault_slot,
    input logic                                          fault_parked,
    input logic       [ WARP_SLOTS-1:0]                  parked,
    input logic       [ WARP_SLOTS-1:0]                  idle,
    input logic                                          cmd_valid,
    input logic       [WARP_SLOT_W-1:0]                  cmd_slot,
    input logic       [ PARK_SLOTS-1:0]                  park_valid,
    input logic       [ PARK_SLOTS-1:0][WARP_SLOT_W-1:0] park_warp_slot,
    input logic       [            6:0]                  count,
    input logic                                          head_valid,
    input logic                                          pop,
    input logic                                          push,
    input logic                                          record_valid
);

  function automatic logic park_matches(input logic [WARP_SLOTS-1:0] warps,
                                        input logic [PARK_SLOTS-1:0] slots,
                                        input logic [PARK_SLOTS-1:0][WARP_SLOT_W-1:0] slot_warp);
    logic [WARP_SLOTS-1:0] seen;
    seen = '0;
    for (int slot = 0; slot < PARK_SLOTS; slot++) begin
      if (slots[slot]) begin
        seen[slot_warp[slot]] = 1'b1;
      end
    end
    return seen == warps;
  endfunction

  // Sources hold their records while stalled
  for (genvar source = 0; source < 4; source++) begin : g_source
    a_rec_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rec_valid[source] && !rec_ready[source]) |=> (rec_valid[source] && $stable(
        rec_data[source]
    )));
  end

  // Exactly one record source moves per cycle
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rec_valid & rec_ready));

  // Parking
  a_parked_once :
  assert property (@(posedge clk) disable iff (!rst_n) fault_valid |-> !parked[fault_slot]);
  a_parked_answer :
  assert property (@(posedge clk) disable iff (!rst_n) fault_parked |-> fault_valid);
  a_park_slots :
  assert property (@(posedge clk) disable iff (!rst_n) park_matches(
      parked, park_valid, park_warp_slot
  ));
  a_cmd_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> idle[cmd_slot]);
  a_cmd_unparked :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !parked[cmd_slot]);

  // Queue
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 7'(FAULTQ_DEPTH));
  a_head_count :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (count != '0));
  a_fault_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fault_valid && (count < 7'(FAULTQ_DEPTH))) |-> push);
  a_push_source :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> record_valid);
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) (!push && !pop) |=> $stable(count));

endmodule

bind abt_fault abt_fault_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rec_valid({data_rec.valid, miss_rec.valid, dsc_rec.valid, fe_rec.valid}),
    .rec_ready({data_rec.ready, miss_rec.ready, dsc_rec.ready, fe_rec.ready}),
    .rec_data({data_rec.data, miss_rec.data, dsc_rec.data, fe_rec.data}),
    .fault_valid(warp.fault_valid),
    .fault_slot(warp.fault_id.tag.slot),
    .fault_parked(warp.fault_parked),
    .parked(warp.parked),
    .idle(warp.idle),
    .cmd_valid(warp.cmd_valid),
    .cmd_slot(warp.cmd_slot),
    .park_valid(park_valid),
    .park_warp_slot(park_warp_slot),
    .count(count),
    .head_valid(head_valid),
    .pop(pop),
    .push(push),
    .record_valid(record_valid)
);
