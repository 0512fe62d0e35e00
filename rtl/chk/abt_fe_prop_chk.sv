// Request credits, warp slots and issue order of the front end, as in its proofs
module abt_fe_prop_chk
  import abt_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   req_valid,
    input logic [  WARP_ID_W-1:0]                 req_warp_id,
    input logic [     BEAT_W-1:0]                 req_beat,
    input logic                                   req_credit,
    input logic                                   retire,
    input logic [WARP_SLOT_W-1:0]                 retire_slot,
    input logic                                   done_valid,
    input logic                                   done_dropped,
    input logic [WARP_SLOT_W-1:0]                 done_slot,
    input logic                                   quad_valid,
    input logic [WARP_SLOT_W-1:0]                 quad_slot,
    input logic [  WARP_ID_W-1:0]                 quad_warp_id,
    input logic [            5:0]                 credit_pending,
    input logic [ WARP_SLOTS-1:0]                 slot_valid,
    input logic [ WARP_SLOTS-1:0][           3:0] accepted,
    input logic [ WARP_SLOTS-1:0][           3:0] pointer,
    input logic [ WARP_SLOTS-1:0][ WARP_ID_W-1:0] slot_warp_id,
    input logic [ WARP_SLOTS-1:0][WARP_SLOTS-1:0] older,
    input logic [ WARP_SLOTS-1:0][WARP_SLOTS-1:0] same_id,
    input logic [WARP_SLOT_W-1:0]                 free_slot,
    input logic [WARP_SLOT_W-1:0]                 arriving_slot,
    input logic [ WARP_SLOTS-1:0]                 eligible,
    input logic [ WARP_SLOTS-1:0]                 oldest,
    input logic [            1:0]                 out_count,
    input logic                                   stage_valid
);
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned WARP_IDS = 1 << WARP_ID_W;
  localparam int unsigned OUTSTANDING_W = 12;

  // Credits the shader holds and warps it has in the block
  logic [COUNT_W-1:0] shader_credits;
  logic [COUNT_W-1:0] live_warps;
  logic               warp_start;
  logic [ BEAT_W-1:0] next_beat;
  logic               arriving;

  assign warp_start = req_valid && (req_beat == '0);
  assign arriving   = (next_beat != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shader_credits <= '0;
      live_warps <= '0;
      next_beat <= '0;
    end else begin
      shader_credits <= shader_credits + COUNT_W'(req_credit) - COUNT_W'(warp_start);
      live_warps <= live_warps + COUNT_W'(warp_start) - COUNT_W'(retire);
      if (req_valid) begin
        next_beat <= req_beat + 1'b1;
      end
    end
  end

  // Beats accepted less results sent, per shader warp id. A result is counted
  // under the warp id of its slot.
  logic [ WARP_IDS-1:0][OUTSTANDING_W-1:0] outstanding;
  logic [WARP_ID_W-1:0]                    current_id;
  logic [WARP_ID_W-1:0]                    beat_id;
  logic                                    result;

  assign beat_id = warp_start ? req_warp_id : current_id;
  assign result  = done_valid && !done_dropped;

  always_ff @(posedge clk) begin
    if (warp_start) begin
      current_id <= req_warp_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int id = 0; id < WARP_IDS; id++) begin
        outstanding[id] <= outstanding[id]
                           + OUTSTANDING_W'(req_valid && (beat_id == WARP_ID_W'(id)))
                           - OUTSTANDING_W'(result && (slot_warp_id[done_slot] == WARP_ID_W'(id)));
      end
    end
  end

  // Live slots: issued no further than accepted, every beat accepted except the
  // arriving warp's, and a slot behind an older live slot with its warp id has
  // not issued
  function automatic logic slots_ok();
    logic ok;
    ok = 1'b1;
    for (int slot = 0; slot < WARP_SLOTS; slot++) begin
      if (slot_valid[slot]) begin
        ok &= (pointer[slot] <= accepted[slot]) && (accepted[slot] <= 4'(BEATS));
        if (!arriving || (arriving_slot != WARP_SLOT_W'(slot))) begin
          ok &= (accepted[slot] == 4'(BEATS));
        end
        if (same_id[slot] != '0) begin
          ok &= (pointer[slot] == '0);
        end
      end
    end
    return ok;
  endfunction

  // The age rows name only live slots and order them strictly and totally, and
  // the same-id rows are the age rows cut down to the slots with the same warp id
  function automatic logic order_ok();
    logic                  ok;
    logic [WARP_SLOTS-1:0] same_warp;
    ok = 1'b1;
    for (int slot = 0; slot < WARP_SLOTS; slot++) begin
      ok &= ((older[slot] & ~slot_valid) == '0) && ((same_id[slot] & ~slot_valid) == '0);
      if (slot_valid[slot]) begin
        for (int other = 0; other < WARP_SLOTS; other++) begin
          same_warp[other] = (slot_warp_id[other] == slot_warp_id[slot]);
          if (slot_valid[other] && (other != slot)) begin
            ok &= (older[slot][other] != older[other][slot]);
          end
          if (older[slot][other]) begin
            ok &= ((older[other] & ~older[slot]) == '0);
          end
        end
        ok &= !older[slot][slot] && (same_id[slot] == (older[slot] & same_warp));
      end
    end
    return ok;
  endfunction

  // Every slot is held by the shader, by a warp, on the wire or waiting to be sent
  a_credit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shader_credits + live_warps + COUNT_W'(req_credit) + COUNT_W'(credit_pending))
      == COUNT_W'(WARP_SLOTS));

  // A warp takes a free slot and frees a live one, so the warps in the block are
  // the live slots
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) warp_start |-> !slot_valid[free_slot]);
  a_retire_live :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> slot_valid[retire_slot]);
  a_live_slots :
  assert property (@(posedge clk) disable iff (!rst_n) live_warps == COUNT_W'($countones(
      slot_valid
  )));

  // With a credit in hand between warps the slot chosen for the next warp is free
  a_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!arriving && (shader_credits != '0)) |-> !slot_valid[free_slot]);
  a_arriving_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      arriving |-> (slot_valid[arriving_slot] && (accepted[arriving_slot] == 4'(next_beat))));
  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) slots_ok());

  // Age order, and the pick names exactly one eligible slot
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok());
  a_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((oldest & ~eligible) == '0) && ((eligible == '0) || $onehot(
      oldest
  )));

  // A quad carries a live slot and its warp id, a result comes from a live slot,
  // and no warp id gets more results than it sent beats
  a_quad_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      quad_valid |-> (slot_valid[quad_slot] && (quad_warp_id == slot_warp_id[quad_slot])));
  a_result_live :
  assert property (@(posedge clk) disable iff (!rst_n) result |-> slot_valid[done_slot]);
  a_result_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      result |-> (outstanding[slot_warp_id[done_slot]] != '0));

  // Issue keeps an output FIFO entry for the quad in the RAM stage
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(out_count) + 32'(stage_valid)) <= OUT_DEPTH);
endmodule

bind abt_fe abt_fe_prop_chk u_prop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_warp_id(req_warp_id),
    .req_beat(req_beat),
    .req_credit(req_credit),
    .retire(retire),
    .retire_slot(retire_slot),
    .done_valid(warp.done_valid),
    .done_dropped(warp.done_dropped),
    .done_slot(warp.done_tag.slot),
    .quad_valid(quad_out.valid),
    .quad_slot(quad_out.data.id.tag.slot),
    .quad_warp_id(quad_out.data.id.warp_id),
    .credit_pending(credit_pending),
    .slot_valid(slot_valid),
    .accepted(accepted),
    .pointer(pointer),
    .slot_warp_id(slot_warp_id),
    .older(older),
    .same_id(same_id),
    .free_slot(free_slot),
    .arriving_slot(arriving_slot),
    .eligible(eligible),
    .oldest(oldest),
    .out_count(out_count),
    .stage_valid(stage_valid)
);
