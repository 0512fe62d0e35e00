// Bench top for the front end, result return, fault manager and registers, with flat ports for cocotb
module abt_ctrl_tb
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic assert_off,

    // Front end
    input  logic                               req_valid,
    input  logic [              WARP_ID_W-1:0] req_warp_id,
    input  logic [                 BEAT_W-1:0] req_beat,
    input  logic [                        3:0] req_op,
    input  logic [           DESC_INDEX_W-1:0] req_desc_index,
    input  logic [           SAMP_INDEX_W-1:0] req_samp_index,
    input  logic [                  LANES-1:0] req_lane_mask,
    input  logic [           LANES*FP32_W-1:0] req_coord_s,
    input  logic [           LANES*FP32_W-1:0] req_coord_t,
    input  logic [           LANES*FP32_W-1:0] req_coord_r,
    input  logic [           LANES*FP32_W-1:0] req_lod,
    input  logic [         LANES*6*FP32_W-1:0] req_grad,
    output logic                               req_credit,
    output logic                               quad_valid,
    input  logic                               quad_ready,
    output logic [            WARP_SLOT_W-1:0] quad_slot,
    output logic [                 BEAT_W-1:0] quad_beat,
    output logic [              WARP_ID_W-1:0] quad_warp_id,
    output logic [                  LANES-1:0] quad_lane_mask,
    output logic [                        3:0] quad_op,
    output logic [           DESC_INDEX_W-1:0] quad_desc_index,
    output logic [           SAMP_INDEX_W-1:0] quad_samp_index,
    output logic                               quad_null,
    output logic [                        2:0] quad_status,
    output logic [LANES*$bits(lane_req_t)-1:0] quad_lanes,
    output logic                               fe_fault_valid,
    input  logic                               fe_fault_ready,
    output logic [                        2:0] fe_fault_kind,
    input  logic                               done_valid,
    input  logic [            WARP_SLOT_W-1:0] done_slot,
    input  logic [                 BEAT_W-1:0] done_beat,
    input  logic                               done_dropped,
    input  logic                               hold_valid,
    input  logic [            WARP_SLOT_W-1:0] hold_slot,
    input  logic [                 BEAT_W-1:0] hold_beat,
    input  logic                               cmd_valid,
    input  logic [                        1:0] cmd,
    input  logic [            WARP_SLOT_W-1:0] cmd_slot,
    output logic [             WARP_SLOTS-1:0] idle,
    input  logic                               fe_enable,
    input  logic                               fe_texel_pending,
    input  logic                               fe_desc_pending,
    output logic                               quiet,
    output logic [   ERR_COUNTERS*EVENT_W-1:0] fe_err,
    output logic [  PERF_COUNTERS*EVENT_W-1:0] fe_perf,
    output logic                               prefetch_valid,
    output logic [           DESC_INDEX_W-1:0] prefetch_desc_index,
    output logic [           SAMP_INDEX_W-1:0] prefetch_samp_index,

    // Register block
    input  logic                                        psel,
    input  logic                                        penable,
    input  logic                                        pwrite,
    input  logic [                                11:0] paddr,
    input  logic [                                31:0] pwdata,
    output logic [                                31:0] prdata,
    output logic                                        pready,
    output logic                                        pslverr,
    output logic                                        irq,
    output logic                                        cfg_enable,
    output logic [                            PA_W-1:0] cfg_desc_base,
    output logic [                      DESC_INDEX_W:0] cfg_desc_count,
    output logic [                            PA_W-1:0] cfg_samp_base,
    output logic [                      SAMP_INDEX_W:0] cfg_samp_count,
    output logic                                        texel_inval_pending,
    output logic                                        desc_inval_pending,
    output logic                                        desc_inval_go,
    output logic                                        tlb_inval_req,
    input  logic                                        fq_head_valid,
    input  logic [              $bits(fault_rec_t)-1:0] fq_head,
    input  logic [                                 6:0] fq_count,
    input  logic                                        fq_overflow,
    output logic                                        fq_pop,
    output logic                                        fq_clear_overflow,
    input  logic [                      PARK_SLOTS-1:0] fq_park_valid,
    input  logic [          PARK_SLOTS*WARP_SLOT_W-1:0] fq_park_warp_slot,
    input  logic [            PARK_SLOTS*WARP_ID_W-1:0] fq_park_warp_id,
    input  logic [               PARK_SLOTS*BEAT_W-1:0] fq_park_beat,
    input  logic [                 PARK_SLOTS*VA_W-1:0] fq_park_va,
    output logic                                        fq_cmd_valid,
    output logic [                                 1:0] fq_cmd,
    output logic [                     PARK_SLOT_W-1:0] fq_cmd_park_slot,
    input  logic                                        regs_quiet,
    input  logic                                        regs_warps_idle,
    input  logic                                        regs_desc_busy,
    output logic                                        fe_warps_idle,
    input  logic                                        tlb_inval_done,
    input  logic                                        texel_inval_done,
    input  logic                                        desc_inval_done,
    input  logic [EVENT_UNITS*ERR_COUNTERS*EVENT_W-1:0] err_event,
    input  logic [PERF_UNITS*PERF_COUNTERS*EVENT_W-1:0] perf_event,

    // Result return and fault manager
    input  logic                              result_valid,
    output logic                              result_ready,
    input  logic [           WARP_SLOT_W-1:0] result_slot,
    input  logic [                BEAT_W-1:0] result_beat,
    input  logic [             WARP_ID_W-1:0] result_warp_id,
    input  logic [                 LANES-1:0] result_lane_mask,
    input  logic [                       2:0] result_status,
    input  logic                              result_xlate_fault,
    input  logic [                  VA_W-1:0] result_fault_va,
    input  logic [              RESULT_W-1:0] result_data,
    output logic                              res_valid,
    output logic [             WARP_ID_W-1:0] res_warp_id,
    output logic [                BEAT_W-1:0] res_beat,
    output logic [                 LANES-1:0] res_lane_mask,
    output logic [                       2:0] res_status,
    output logic [              RESULT_W-1:0] res_data,
    input  logic                              res_credit,
    output logic                              ret_done_valid,
    output logic [           WARP_SLOT_W-1:0] ret_done_slot,
    output logic [                BEAT_W-1:0] ret_done_beat,
    output logic                              ret_done_dropped,
    output logic                              ret_fault_valid,
    output logic                              mgr_hold_valid,
    output logic [           WARP_SLOT_W-1:0] mgr_hold_slot,
    output logic [                BEAT_W-1:0] mgr_hold_beat,
    output logic                              mgr_cmd_valid,
    output logic [                       1:0] mgr_cmd,
    output logic [           WARP_SLOT_W-1:0] mgr_cmd_slot,
    output logic [            WARP_SLOTS-1:0] mgr_parked,
    input  logic [            WARP_SLOTS-1:0] mgr_idle,
    input  logic [                       3:0] rec_valid,
    output logic [                       3:0] rec_ready,
    input  logic [  4*$bits(fault_rec_t)-1:0] rec_data,
    output logic                              mgr_head_valid,
    output logic [    $bits(fault_rec_t)-1:0] mgr_head,
    output logic [                       6:0] mgr_count,
    output logic                              mgr_overflow,
    input  logic                              mgr_pop,
    input  logic                              mgr_clear_overflow,
    output logic [            PARK_SLOTS-1:0] mgr_park_valid,
    output logic [PARK_SLOTS*WARP_SLOT_W-1:0] mgr_park_warp_slot,
    output logic [  PARK_SLOTS*WARP_ID_W-1:0] mgr_park_warp_id,
    output logic [     PARK_SLOTS*BEAT_W-1:0] mgr_park_beat,
    output logic [       PARK_SLOTS*VA_W-1:0] mgr_park_va,
    input  logic                              mgr_cmd_in_valid,
    input  logic [                       1:0] mgr_cmd_in,
    input  logic [           PARK_SLOT_W-1:0] mgr_cmd_in_park_slot,
    output logic [  ERR_COUNTERS*EVENT_W-1:0] mgr_err
);

  // Assertions are paused while a test preloads a counter through the hierarchy
  always @(assert_off) begin
    if (assert_off) begin
      $assertoff;
    end else begin
      $asserton;
    end
  end

  // Front end
  abt_stream_if #(
      .payload_t(quad_req_t)
  ) quad_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fault_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_warp_if warp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_ctrl_if fe_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_prefetch_if prefetch (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign prefetch_valid = prefetch.valid;
  assign prefetch_desc_index = prefetch.desc_index;
  assign prefetch_samp_index = prefetch.samp_index;

  assign quad_out.ready = quad_ready;
  assign quad_valid = quad_out.valid;
  assign quad_slot = quad_out.data.id.tag.slot;
  assign quad_beat = quad_out.data.id.tag.beat;
  assign quad_warp_id = quad_out.data.id.warp_id;
  assign quad_lane_mask = quad_out.data.id.lane_mask;
  assign quad_op = quad_out.data.op;
  assign quad_desc_index = quad_out.data.desc_index;
  assign quad_samp_index = quad_out.data.samp_index;
  assign quad_null = quad_out.data.null_quad;
  assign quad_status = quad_out.data.status;
  assign quad_lanes = quad_out.data.lane;
  assign fault_out.ready = fe_fault_ready;
  assign fe_fault_valid = fault_out.valid;
  assign fe_fault_kind = fault_out.data.kind;

  assign warp.done_valid = done_valid;
  assign warp.done_tag.slot = done_slot;
  assign warp.done_tag.beat = done_beat;
  assign warp.done_dropped = done_dropped;
  assign warp.hold_valid = hold_valid;
  assign warp.hold_slot = hold_slot;
  assign warp.hold_beat = hold_beat;
  assign warp.cmd_valid = cmd_valid;
  assign warp.cmd = park_cmd_e'(cmd);
  assign warp.cmd_slot = cmd_slot;
  assign idle = warp.idle;

  // The other warp signals belong to RET and FAULT, which are not in this bench
  assign warp.fault_valid = 1'b0;
  assign warp.fault_id = '0;
  assign warp.fault_va = '0;
  assign warp.fault_parked = 1'b0;
  assign warp.fault_park_slot = '0;
  assign warp.parked = '0;

  always_comb begin
    fe_ctrl.cfg = '0;
    fe_ctrl.cfg.enable = fe_enable;
  end
  assign fe_ctrl.texel_inval_pending = fe_texel_pending;
  assign fe_ctrl.desc_inval_pending = fe_desc_pending;
  assign fe_ctrl.desc_inval_go = 1'b0;
  assign fe_ctrl.tlb_inval_req = 1'b0;
  assign fe_warps_idle = fe_ctrl.warps_idle;

  abt_fe u_fe (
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
      .ctrl(fe_ctrl),
      .fault_out(fault_out),
      .quiet(quiet),
      .err_event(fe_err),
      .perf_event(fe_perf)
  );

  // Register block
  abt_ctrl_if regs_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_faultq_if faultq (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign cfg_enable = regs_ctrl.cfg.enable;
  assign cfg_desc_base = regs_ctrl.cfg.desc_base;
  assign cfg_desc_count = regs_ctrl.cfg.desc_count;
  assign cfg_samp_base = regs_ctrl.cfg.samp_base;
  assign cfg_samp_count = regs_ctrl.cfg.samp_count;
  assign texel_inval_pending = regs_ctrl.texel_inval_pending;
  assign desc_inval_pending = regs_ctrl.desc_inval_pending;
  assign desc_inval_go = regs_ctrl.desc_inval_go;
  assign tlb_inval_req = regs_ctrl.tlb_inval_req;
  assign regs_ctrl.warps_idle = regs_warps_idle;
  assign regs_ctrl.texel_inval_done = texel_inval_done;
  assign regs_ctrl.desc_inval_done = desc_inval_done;
  assign regs_ctrl.desc_busy = regs_desc_busy;

  assign faultq.head_valid = fq_head_valid;
  assign faultq.head = fault_rec_t'(fq_head);
  assign faultq.count = fq_count;
  assign faultq.overflow = fq_overflow;
  assign fq_pop = faultq.pop;
  assign fq_clear_overflow = faultq.clear_overflow;
  assign faultq.park_valid = fq_park_valid;
  assign faultq.park_warp_slot = fq_park_warp_slot;
  assign faultq.park_warp_id = fq_park_warp_id;
  assign faultq.park_beat = fq_park_beat;
  assign faultq.park_va = fq_park_va;
  assign fq_cmd_valid = faultq.cmd_valid;
  assign fq_cmd = faultq.cmd;
  assign fq_cmd_park_slot = faultq.cmd_park_slot;

  abt_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .ctrl(regs_ctrl),
      .faultq(faultq),
      .quiet(regs_quiet),
      .tlb_inval_done(tlb_inval_done),
      .err_event(err_event),
      .perf_event(perf_event)
  );

  // Result return and fault manager, joined by their own warp interface
  abt_stream_if #(
      .payload_t(result_t)
  ) result_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_warp_if mgr_warp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_faultq_if mgr_faultq (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) rec_fe_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) rec_dsc_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) rec_miss_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) rec_data_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  localparam int unsigned REC_W = $bits(fault_rec_t);

  assign result_in.valid = result_valid;
  assign result_ready = result_in.ready;
  assign result_in.data.id.tag.slot = result_slot;
  assign result_in.data.id.tag.beat = result_beat;
  assign result_in.data.id.warp_id = result_warp_id;
  assign result_in.data.id.lane_mask = result_lane_mask;
  assign result_in.data.status = status_e'(result_status);
  assign result_in.data.xlate_fault = result_xlate_fault;
  assign result_in.data.fault_va = result_fault_va;
  assign result_in.data.data = result_data;

  assign ret_done_valid = mgr_warp.done_valid;
  assign ret_done_slot = mgr_warp.done_tag.slot;
  assign ret_done_beat = mgr_warp.done_tag.beat;
  assign ret_done_dropped = mgr_warp.done_dropped;
  assign ret_fault_valid = mgr_warp.fault_valid;
  assign mgr_hold_valid = mgr_warp.hold_valid;
  assign mgr_hold_slot = mgr_warp.hold_slot;
  assign mgr_hold_beat = mgr_warp.hold_beat;
  assign mgr_cmd_valid = mgr_warp.cmd_valid;
  assign mgr_cmd = mgr_warp.cmd;
  assign mgr_cmd_slot = mgr_warp.cmd_slot;
  assign mgr_parked = mgr_warp.parked;
  assign mgr_warp.idle = mgr_idle;

  assign rec_fe_if.valid = rec_valid[0];
  assign rec_dsc_if.valid = rec_valid[1];
  assign rec_miss_if.valid = rec_valid[2];
  assign rec_data_if.valid = rec_valid[3];
  assign rec_fe_if.data = fault_rec_t'(rec_data[0*REC_W+:REC_W]);
  assign rec_dsc_if.data = fault_rec_t'(rec_data[1*REC_W+:REC_W]);
  assign rec_miss_if.data = fault_rec_t'(rec_data[2*REC_W+:REC_W]);
  assign rec_data_if.data = fault_rec_t'(rec_data[3*REC_W+:REC_W]);
  assign rec_ready = {rec_data_if.ready, rec_miss_if.ready, rec_dsc_if.ready, rec_fe_if.ready};

  assign mgr_head_valid = mgr_faultq.head_valid;
  assign mgr_head = mgr_faultq.head;
  assign mgr_count = mgr_faultq.count;
  assign mgr_overflow = mgr_faultq.overflow;
  assign mgr_faultq.pop = mgr_pop;
  assign mgr_faultq.clear_overflow = mgr_clear_overflow;
  assign mgr_park_valid = mgr_faultq.park_valid;
  assign mgr_park_warp_slot = mgr_faultq.park_warp_slot;
  assign mgr_park_warp_id = mgr_faultq.park_warp_id;
  assign mgr_park_beat = mgr_faultq.park_beat;
  assign mgr_park_va = mgr_faultq.park_va;
  assign mgr_faultq.cmd_valid = mgr_cmd_in_valid;
  assign mgr_faultq.cmd = park_cmd_e'(mgr_cmd_in);
  assign mgr_faultq.cmd_park_slot = mgr_cmd_in_park_slot;

  abt_ret u_ret (
      .clk(clk),
      .rst_n(rst_n),
      .result_in(result_in),
      .warp(mgr_warp),
      .res_valid(res_valid),
      .res_warp_id(res_warp_id),
      .res_beat(res_beat),
      .res_lane_mask(res_lane_mask),
      .res_status(res_status),
      .res_data(res_data),
      .res_credit(res_credit)
  );

  abt_fault u_fault (
      .clk(clk),
      .rst_n(rst_n),
      .warp(mgr_warp),
      .fe_rec(rec_fe_if),
      .dsc_rec(rec_dsc_if),
      .miss_rec(rec_miss_if),
      .data_rec(rec_data_if),
      .faultq(mgr_faultq),
      .err_event(mgr_err)
  );

endmodule
