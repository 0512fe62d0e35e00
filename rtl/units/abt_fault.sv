// Placeholder until the unit lands
module abt_fault
  import abt_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    abt_warp_if.fault               warp,
    abt_stream_if.sink              fe_rec,
    abt_stream_if.sink              dsc_rec,
    abt_stream_if.sink              miss_rec,
    abt_stream_if.sink              data_rec,
    abt_faultq_if.fault             faultq,
    output logic [ERR_COUNTERS-1:0] err_event
);
  assign warp.fault_parked = 1'b0;
  assign warp.fault_park_slot = '0;
  assign warp.hold_valid = 1'b0;
  assign warp.hold_slot = '0;
  assign warp.hold_beat = '0;
  assign warp.cmd_valid = 1'b0;
  assign warp.cmd = PARK_CMD_NONE;
  assign warp.cmd_slot = '0;
  assign warp.parked = '0;
  assign fe_rec.ready = 1'b1;
  assign dsc_rec.ready = 1'b1;
  assign miss_rec.ready = 1'b1;
  assign data_rec.ready = 1'b1;
  assign faultq.head_valid = 1'b0;
  assign faultq.head = '0;
  assign faultq.count = '0;
  assign faultq.overflow = 1'b0;
  assign faultq.park_valid = '0;
  assign faultq.park_warp_slot = '0;
  assign faultq.park_warp_id = '0;
  assign faultq.park_beat = '0;
  assign faultq.park_va = '0;
  assign err_event = '0;
endmodule
