// Assertions for result return
module abt_ret_chk
  import abt_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic                      in_ready,
    input result_t                   in_data,
    input logic                      head_valid,
    input logic                      head_xlate_fault,
    input logic    [WARP_SLOT_W-1:0] head_slot,
    input logic                      send,
    input logic                      drop,
    input logic                      head_take,
    input logic    [            7:0] credit,
    input logic                      res_credit,
    input logic                      res_valid,
    input logic    [      LANES-1:0] res_lane_mask,
    input logic    [            2:0] res_status,
    input logic    [   RESULT_W-1:0] res_data,
    input logic                      done_valid,
    input logic                      done_dropped,
    input logic                      fault_valid,
    input logic                      fault_parked,
    input logic    [ WARP_SLOTS-1:0] parked
);

  localparam int unsigned LANE_W = CHANNELS * FP16_W;

  function automatic logic masked_lanes_zero(input logic [LANES-1:0] mask,
                                             input logic [RESULT_W-1:0] data);
    logic zero;
    zero = 1'b1;
    for (int lane_index = 0; lane_index < LANES; lane_index++) begin
      if (!mask[lane_index] && (data[lane_index*LANE_W+:LANE_W] != '0)) begin
        zero = 1'b0;
      end
    end
    return zero;
  endfunction

  // Filter side holds its payload while stalled
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && !in_ready) |=> (in_valid && $stable(
      in_data
  )));

  // Credits
  a_send_credit :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> (credit != '0));
  a_credit_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (res_credit && !send) |-> (credit != '1));

  // One done per beat that leaves
  a_send_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(send && drop));
  a_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_take |=> (done_valid && (done_dropped == $past(
      drop
  ))));
  a_done_only :
  assert property (@(posedge clk) disable iff (!rst_n) !head_take |=> !done_valid);
  a_res_done :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> (done_valid && !done_dropped));

  // Faults
  a_fault_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> (head_valid && head_xlate_fault && !parked[head_slot]));
  a_parked_answer :
  assert property (@(posedge clk) disable iff (!rst_n) fault_parked |-> fault_valid);

  // Result data rules
  a_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_valid && (res_status != STATUS_OK)) |-> (res_data == '0));
  a_mask_zero :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> masked_lanes_zero(
      res_lane_mask, res_data
  ));
  a_status_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> (res_status <= 3'(STATUS_DATA_ERROR)));

endmodule

bind abt_ret abt_ret_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(result_in.valid),
    .in_ready(result_in.ready),
    .in_data(result_in.data),
    .head_valid(head_valid),
    .head_xlate_fault(head.xlate_fault),
    .head_slot(head.id.tag.slot),
    .send(send),
    .drop(drop),
    .head_take(head_take),
    .credit(credit),
    .res_credit(res_credit),
    .res_valid(res_valid),
    .res_lane_mask(res_lane_mask),
    .res_status(res_status),
    .res_data(res_data),
    .done_valid(warp.done_valid),
    .done_dropped(warp.done_dropped),
    .fault_valid(warp.fault_valid),
    .fault_parked(warp.fault_parked),
    .parked(warp.parked)
);
