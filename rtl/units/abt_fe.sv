// Placeholder until the unit lands
module abt_fe
  import abt_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      req_valid,
    input  logic [WARP_ID_W-1:0]      req_warp_id,
    input  logic [BEAT_W-1:0]         req_beat,
    input  logic [3:0]                req_op,
    input  logic [DESC_INDEX_W-1:0]   req_desc_index,
    input  logic [SAMP_INDEX_W-1:0]   req_samp_index,
    input  logic [LANES-1:0]          req_lane_mask,
    input  logic [LANES*FP32_W-1:0]   req_coord_s,
    input  logic [LANES*FP32_W-1:0]   req_coord_t,
    input  logic [LANES*FP32_W-1:0]   req_coord_r,
    input  logic [LANES*FP32_W-1:0]   req_lod,
    input  logic [LANES*6*FP32_W-1:0] req_grad,
    output logic                      req_credit,
    abt_stream_if.source              quad_out,
    abt_warp_if.fe                    warp,
    abt_ctrl_if.unit                  ctrl,
    abt_stream_if.source              fault_out,
    output logic                      quiet,
    output logic [ERR_COUNTERS-1:0]   err_event,
    output logic [PERF_COUNTERS-1:0]  perf_event
);
  assign req_credit = 1'b0;
  assign quad_out.valid = 1'b0;
  assign quad_out.data = '0;
  assign warp.idle = '1;
  assign fault_out.valid = 1'b0;
  assign fault_out.data = '0;
  assign quiet = 1'b1;
  assign err_event = '0;
  assign perf_event = '0;
endmodule
