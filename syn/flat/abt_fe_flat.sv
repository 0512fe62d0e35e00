// Flat-port shell of abt_fe for synthesis on its own
module abt_fe_flat
  import abt_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             req_valid,
    input  logic        [     WARP_ID_W-1:0] req_warp_id,
    input  logic        [        BEAT_W-1:0] req_beat,
    input  logic        [               3:0] req_op,
    input  logic        [  DESC_INDEX_W-1:0] req_desc_index,
    input  logic        [  SAMP_INDEX_W-1:0] req_samp_index,
    input  logic        [         LANES-1:0] req_lane_mask,
    input  logic        [  LANES*FP32_W-1:0] req_coord_s,
    input  logic        [  LANES*FP32_W-1:0] req_coord_t,
    input  logic        [  LANES*FP32_W-1:0] req_coord_r,
    input  logic        [  LANES*FP32_W-1:0] req_lod,
    input  logic        [LANES*6*FP32_W-1:0] req_grad,
    output logic                             req_credit,
    output logic                             quad_out_valid,
    output quad_req_t                        quad_out_data,
    input  logic                             quad_out_ready,
    output logic                             prefetch_valid,
    output logic        [  DESC_INDEX_W-1:0] prefetch_desc_index,
    output logic        [  SAMP_INDEX_W-1:0] prefetch_samp_index,
    input  logic                             done_valid,
    input  quad_tag_t                        done_tag,
    input  logic                             done_dropped,
    input  logic                             hold_valid,
    input  logic        [   WARP_SLOT_W-1:0] hold_slot,
    input  logic        [        BEAT_W-1:0] hold_beat,
    input  logic                             cmd_valid,
    input  park_cmd_e                        cmd,
    input  logic        [   WARP_SLOT_W-1:0] cmd_slot,
    output logic        [    WARP_SLOTS-1:0] idle,
    input  cfg_t                             cfg,
    input  logic                             desc_inval_pending,
    output logic                             warps_idle,
    output logic                             fault_out_valid,
    output fault_rec_t                       fault_out_data,
    input  logic                             fault_out_ready,
    output logic                             quiet,
    output err_count_t                       err_event,
    output perf_count_t                      perf_event
);
  abt_stream_if #(
      .payload_t(quad_req_t)
  ) quad_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_prefetch_if prefetch (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_warp_if warp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_ctrl_if ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fault_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign quad_out_valid = quad_out.valid;
  assign quad_out_data = quad_out.data;
  assign quad_out.ready = quad_out_ready;

  assign prefetch_valid = prefetch.valid;
  assign prefetch_desc_index = prefetch.desc_index;
  assign prefetch_samp_index = prefetch.samp_index;

  assign warp.done_valid = done_valid;
  assign warp.done_tag = done_tag;
  assign warp.done_dropped = done_dropped;
  assign warp.hold_valid = hold_valid;
  assign warp.hold_slot = hold_slot;
  assign warp.hold_beat = hold_beat;
  assign warp.cmd_valid = cmd_valid;
  assign warp.cmd = cmd;
  assign warp.cmd_slot = cmd_slot;
  assign idle = warp.idle;

  assign ctrl.cfg = cfg;
  assign ctrl.desc_inval_pending = desc_inval_pending;
  assign warps_idle = ctrl.warps_idle;

  assign fault_out_valid = fault_out.valid;
  assign fault_out_data = fault_out.data;
  assign fault_out.ready = fault_out_ready;

  abt_fe u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_warp_id(req_warp_id),
      .req_beat(req_beat),
      .req_op(req_op),
      .req_desc_index(req_desc_index),
      .req_samp_index(req_samp_index),
      .req_lane_mask(req_lane_mask),
      .req_coord_s(req_coord_s),
      .req_coord_t(req_coord_t),
      .req_coord_r(req_coord_r),
      .req_lod(req_lod),
      .req_grad(req_grad),
      .req_credit(req_credit),
      .quad_out(quad_out),
      .prefetch(prefetch),
      .warp(warp),
      .ctrl(ctrl),
      .fault_out(fault_out),
      .quiet(quiet),
      .err_event(err_event),
      .perf_event(perf_event)
  );
endmodule
