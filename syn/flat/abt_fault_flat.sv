// Flat-port shell of abt_fault for synthesis on its own
module abt_fault_flat
  import abt_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          done_desc_error,
    input  logic                                          fault_valid,
    input  quad_id_t                                      fault_id,
    input  logic       [       VA_W-1:0]                  fault_va,
    output logic                                          fault_parked,
    output logic       [PARK_SLOT_W-1:0]                  fault_park_slot,
    output logic                                          hold_valid,
    output logic       [WARP_SLOT_W-1:0]                  hold_slot,
    output logic       [     BEAT_W-1:0]                  hold_beat,
    output logic                                          warp_cmd_valid,
    output park_cmd_e                                     warp_cmd,
    output logic       [WARP_SLOT_W-1:0]                  warp_cmd_slot,
    input  logic       [ WARP_SLOTS-1:0]                  idle,
    output logic       [ WARP_SLOTS-1:0]                  parked,
    input  logic                                          fe_rec_valid,
    input  fault_rec_t                                    fe_rec_data,
    output logic                                          fe_rec_ready,
    input  logic                                          dsc_rec_valid,
    input  fault_rec_t                                    dsc_rec_data,
    output logic                                          dsc_rec_ready,
    input  logic                                          miss_rec_valid,
    input  fault_rec_t                                    miss_rec_data,
    output logic                                          miss_rec_ready,
    input  logic                                          data_rec_valid,
    input  fault_rec_t                                    data_rec_data,
    output logic                                          data_rec_ready,
    output logic                                          head_valid,
    output fault_rec_t                                    head,
    output logic       [            6:0]                  count,
    output logic                                          overflow,
    input  logic                                          pop,
    input  logic                                          clear_overflow,
    output logic       [ PARK_SLOTS-1:0]                  park_valid,
    output logic       [ PARK_SLOTS-1:0][WARP_SLOT_W-1:0] park_warp_slot,
    output logic       [ PARK_SLOTS-1:0][  WARP_ID_W-1:0] park_warp_id,
    output logic       [ PARK_SLOTS-1:0][     BEAT_W-1:0] park_beat,
    output logic       [ PARK_SLOTS-1:0][       VA_W-1:0] park_va,
    input  logic                                          queue_cmd_valid,
    input  park_cmd_e                                     queue_cmd,
    input  logic       [PARK_SLOT_W-1:0]                  queue_cmd_park_slot,
    output err_count_t                                    err_event
);
  abt_warp_if warp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fe_rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) dsc_rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) miss_rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) data_rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_faultq_if faultq (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign warp.done_desc_error = done_desc_error;
  assign warp.fault_valid = fault_valid;
  assign warp.fault_id = fault_id;
  assign warp.fault_va = fault_va;
  assign fault_parked = warp.fault_parked;
  assign fault_park_slot = warp.fault_park_slot;
  assign hold_valid = warp.hold_valid;
  assign hold_slot = warp.hold_slot;
  assign hold_beat = warp.hold_beat;
  assign warp_cmd_valid = warp.cmd_valid;
  assign warp_cmd = warp.cmd;
  assign warp_cmd_slot = warp.cmd_slot;
  assign warp.idle = idle;
  assign parked = warp.parked;

  assign fe_rec.valid = fe_rec_valid;
  assign fe_rec.data = fe_rec_data;
  assign fe_rec_ready = fe_rec.ready;
  assign dsc_rec.valid = dsc_rec_valid;
  assign dsc_rec.data = dsc_rec_data;
  assign dsc_rec_ready = dsc_rec.ready;
  assign miss_rec.valid = miss_rec_valid;
  assign miss_rec.data = miss_rec_data;
  assign miss_rec_ready = miss_rec.ready;
  assign data_rec.valid = data_rec_valid;
  assign data_rec.data = data_rec_data;
  assign data_rec_ready = data_rec.ready;

  assign head_valid = faultq.head_valid;
  assign head = faultq.head;
  assign count = faultq.count;
  assign overflow = faultq.overflow;
  assign faultq.pop = pop;
  assign faultq.clear_overflow = clear_overflow;
  assign park_valid = faultq.park_valid;
  assign park_warp_slot = faultq.park_warp_slot;
  assign park_warp_id = faultq.park_warp_id;
  assign park_beat = faultq.park_beat;
  assign park_va = faultq.park_va;
  assign faultq.cmd_valid = queue_cmd_valid;
  assign faultq.cmd = queue_cmd;
  assign faultq.cmd_park_slot = queue_cmd_park_slot;

  abt_fault u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .warp(warp),
      .fe_rec(fe_rec),
      .dsc_rec(dsc_rec),
      .miss_rec(miss_rec),
      .data_rec(data_rec),
      .faultq(faultq),
      .err_event(err_event)
  );
endmodule
