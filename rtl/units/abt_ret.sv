// Placeholder until the unit lands
module abt_ret
  import abt_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    abt_stream_if.sink           result_in,
    abt_warp_if.ret              warp,
    output logic                 res_valid,
    output logic [WARP_ID_W-1:0] res_warp_id,
    output logic [BEAT_W-1:0]    res_beat,
    output logic [LANES-1:0]     res_lane_mask,
    output logic [2:0]           res_status,
    output logic [RESULT_W-1:0]  res_data,
    input  logic                 res_credit
);
  assign result_in.ready = 1'b0;
  assign warp.done_valid = 1'b0;
  assign warp.done_tag = '0;
  assign warp.done_dropped = 1'b0;
  assign warp.fault_valid = 1'b0;
  assign warp.fault_id = '0;
  assign warp.fault_va = '0;
  assign res_valid = 1'b0;
  assign res_warp_id = '0;
  assign res_beat = '0;
  assign res_lane_mask = '0;
  assign res_status = '0;
  assign res_data = '0;
endmodule
