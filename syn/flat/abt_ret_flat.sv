// Flat-port shell of abt_ret for synthesis on its own
module abt_ret_flat
  import abt_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        result_in_valid,
    input  result_t                     result_in_data,
    output logic                        result_in_ready,
    output logic                        done_valid,
    output quad_tag_t                   done_tag,
    output logic                        done_dropped,
    output logic                        done_desc_error,
    output logic                        fault_valid,
    output quad_id_t                    fault_id,
    output logic      [       VA_W-1:0] fault_va,
    input  logic                        fault_parked,
    input  logic      [PARK_SLOT_W-1:0] fault_park_slot,
    input  logic      [ WARP_SLOTS-1:0] parked,
    output logic                        res_valid,
    output logic      [  WARP_ID_W-1:0] res_warp_id,
    output logic      [     BEAT_W-1:0] res_beat,
    output logic      [      LANES-1:0] res_lane_mask,
    output logic      [            2:0] res_status,
    output logic      [   RESULT_W-1:0] res_data,
    input  logic                        res_credit
);
  abt_stream_if #(
      .payload_t(result_t)
  ) result_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_warp_if warp (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign result_in.valid = result_in_valid;
  assign result_in.data = result_in_data;
  assign result_in_ready = result_in.ready;

  assign done_valid = warp.done_valid;
  assign done_tag = warp.done_tag;
  assign done_dropped = warp.done_dropped;
  assign done_desc_error = warp.done_desc_error;
  assign fault_valid = warp.fault_valid;
  assign fault_id = warp.fault_id;
  assign fault_va = warp.fault_va;
  assign warp.fault_parked = fault_parked;
  assign warp.fault_park_slot = fault_park_slot;
  assign warp.parked = parked;

  abt_ret u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .result_in(result_in),
      .warp(warp),
      .res_valid(res_valid),
      .res_warp_id(res_warp_id),
      .res_beat(res_beat),
      .res_lane_mask(res_lane_mask),
      .res_status(res_status),
      .res_data(res_data),
      .res_credit(res_credit)
  );
endmodule
