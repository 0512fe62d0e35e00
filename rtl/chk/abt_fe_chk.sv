// Assertions for the request front end
module abt_fe_chk
  import abt_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         req_valid,
    input logic       [     BEAT_W-1:0]                 req_beat,
    input logic                                         req_credit,
    input logic                                         quad_valid,
    input logic                                         quad_ready,
    input quad_req_t                                    quad_data,
    input logic                                         fault_valid,
    input logic                                         fault_ready,
    input fault_rec_t                                   fault_data,
    input logic                                         done_valid,
    input logic       [WARP_SLOT_W-1:0]                 done_slot,
    input logic                                         hold_valid,
    input logic       [WARP_SLOT_W-1:0]                 hold_slot,
    input logic                                         cmd_valid,
    input logic       [WARP_SLOT_W-1:0]                 cmd_slot,
    input logic       [ WARP_SLOTS-1:0]                 idle,
    input logic                                         issue,
    input logic       [WARP_SLOT_W-1:0]                 free_slot,
    input logic       [ WARP_SLOTS-1:0]                 oldest,
    input logic       [WARP_SLOT_W-1:0]                 pick_slot,
    input logic       [     BEAT_W-1:0]                 pick_beat,
    input logic       [ WARP_SLOTS-1:0]                 slot_valid,
    input logic       [ WARP_SLOTS-1:0]                 hold,
    input logic       [ WARP_SLOTS-1:0][           3:0] accepted,
    input logic       [ WARP_SLOTS-1:0][           3:0] pointer,
    input logic       [ WARP_SLOTS-1:0][           3:0] inflight,
    input logic       [ WARP_SLOTS-1:0][ WARP_ID_W-1:0] slot_warp_id,
    input logic       [ WARP_SLOTS-1:0][WARP_SLOTS-1:0] older,
    input logic       [            5:0]                 credit_pending,
    input logic                                         stage_valid,
    input logic                                         out_in_ready,
    input logic                                         buffer_valid,
    input logic                                         buffer_bank,
    input logic                                         write_bank,
    input logic                                         read_bank,
    input logic                                         read_valid,
    input logic       [      LANES-1:0][           1:0] null_copy,
    input logic                                         stage_cancel,
    input logic                                         stage_empty,
    input logic       [            1:0]                 drain_copy,
    input logic       [            1:0]                 bank_drain,
    input logic                                         read_bank_copy
);

  logic reset_seen;

  abt_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

  // Beat order as the shader must send it
  logic [BEAT_W-1:0] next_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_beat <= '0;
    end else if (req_valid) begin
      next_beat <= req_beat + 1'b1;
    end
  end

  // Same warp id in an older live slot
  function automatic logic older_same_id(input logic [WARP_SLOT_W-1:0] slot);
    logic found;
    found = 1'b0;
    for (int other = 0; other < WARP_SLOTS; other++) begin
      if (slot_valid[other] && older[slot][other] && (slot_warp_id[other] == slot_warp_id[slot])) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Request protocol
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> (req_beat == next_beat));
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_valid && (req_beat == '0)) |-> !slot_valid[free_slot]);
  a_oldest_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(oldest));
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_pending <= 6'(WARP_SLOTS));
  a_credit_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !req_credit);

  // Issue
  a_issue_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (slot_valid[pick_slot] && !hold[pick_slot] && (pointer[pick_slot] < accepted[pick_slot])));
  a_issue_same_id :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !older_same_id(pick_slot));
  a_issue_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (pick_beat == pointer[pick_slot][BEAT_W-1:0]));
  // Lane and group copies follow the flags they repeat
  a_null_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |-> null_copy == {LANES{stage_cancel, stage_empty}});
  a_read_bank_copy :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |=> read_bank_copy == $past(
      read_bank
  ));
  a_drain_copy :
  assert property (@(posedge clk) disable iff (!rst_n) drain_copy == bank_drain);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> out_in_ready);

  // Request RAM banks
  a_buffer_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_valid |-> !(read_valid && (read_bank == buffer_bank)));
  a_buffer_no_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buffer_valid && req_valid) |-> (write_bank != buffer_bank));

  // Warp bookkeeping
  a_done_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> (inflight[done_slot] != '0));
  a_done_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> slot_valid[done_slot]);
  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (inflight[pick_slot] < 4'(BEATS)));
  a_hold_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> slot_valid[hold_slot]);
  a_cmd_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> (slot_valid[cmd_slot] && idle[cmd_slot]));

  // Outputs hold while stalled
  a_quad_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (quad_valid && !quad_ready) |=> (quad_valid && $stable(
      quad_data
  )));
  a_fault_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fault_valid && !fault_ready) |=> (fault_valid && $stable(
      fault_data
  )));

endmodule

bind abt_fe abt_fe_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_beat(req_beat),
    .req_credit(req_credit),
    .quad_valid(quad_out.valid),
    .quad_ready(quad_out.ready),
    .quad_data(quad_out.data),
    .fault_valid(fault_out.valid),
    .fault_ready(fault_out.ready),
    .fault_data(fault_out.data),
    .done_valid(warp.done_valid),
    .done_slot(warp.done_tag.slot),
    .hold_valid(warp.hold_valid),
    .hold_slot(warp.hold_slot),
    .cmd_valid(warp.cmd_valid),
    .cmd_slot(warp.cmd_slot),
    .idle(warp.idle),
    .issue(issue),
    .free_slot(free_slot),
    .oldest(oldest),
    .pick_slot(pick_slot),
    .pick_beat(pick_beat),
    .slot_valid(slot_valid),
    .hold(hold),
    .accepted(accepted),
    .pointer(pointer),
    .inflight(inflight),
    .slot_warp_id(slot_warp_id),
    .older(older),
    .credit_pending(credit_pending),
    .stage_valid(stage_valid),
    .out_in_ready(out_in_ready),
    .buffer_valid(u_reqram.buffer_valid),
    .buffer_bank(u_reqram.buffer_bank),
    .write_bank(u_reqram.write_bank),
    .read_bank(u_reqram.read_bank),
    .read_valid(u_reqram.read_valid),
    .null_copy(null_copy),
    .stage_cancel(stage_cancel),
    .stage_empty(stage_empty),
    .drain_copy(u_reqram.drain_copy[0]),
    .bank_drain(u_reqram.bank_drain),
    .read_bank_copy(u_reqram.read_bank_copy[0])
);
