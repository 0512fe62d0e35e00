// Bench top for the front end, result return, fault manager and registers, each through its
// flat-port shell; structures are split into fields for cocotb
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

  // The simulator can evaluate the flops and assertions once at time zero, from random starting
  // values that include the clock and reset inputs, as if the clock had risen. The units see
  // reset at that evaluation, so that it acts as a reset edge and no assertion checks it.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign unit_rst_n = rst_n && started;

  // Assertions are paused while a test preloads a counter through the hierarchy
  always @(assert_off) begin
    if (assert_off) begin
      $assertoff;
    end else begin
      $asserton;
    end
  end

  // Front end
  quad_req_t  quad_data;
  fault_rec_t fe_fault_data;
  quad_tag_t  done_tag;
  cfg_t       fe_cfg;

  assign quad_slot = quad_data.id.tag.slot;
  assign quad_beat = quad_data.id.tag.beat;
  assign quad_warp_id = quad_data.id.warp_id;
  assign quad_lane_mask = quad_data.id.lane_mask;
  assign quad_op = quad_data.op;
  assign quad_desc_index = quad_data.desc_index;
  assign quad_samp_index = quad_data.samp_index;
  assign quad_null = quad_data.null_quad;
  assign quad_status = quad_data.status;
  assign quad_lanes = quad_data.lane;
  assign fe_fault_kind = fe_fault_data.kind;

  assign done_tag.slot = done_slot;
  assign done_tag.beat = done_beat;

  always_comb begin
    fe_cfg = '0;
    fe_cfg.enable = fe_enable;
  end

  // The front end does not wait for a texel invalidate, so fe_texel_pending is left open
  abt_fe_flat u_fe (
      .clk(clk),
      .rst_n(unit_rst_n),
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
      .quad_out_valid(quad_valid),
      .quad_out_data(quad_data),
      .quad_out_ready(quad_ready),
      .prefetch_valid(prefetch_valid),
      .prefetch_desc_index(prefetch_desc_index),
      .prefetch_samp_index(prefetch_samp_index),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .done_dropped(done_dropped),
      .hold_valid(hold_valid),
      .hold_slot(hold_slot),
      .hold_beat(hold_beat),
      .cmd_valid(cmd_valid),
      .cmd(park_cmd_e'(cmd)),
      .cmd_slot(cmd_slot),
      .idle(idle),
      .cfg(fe_cfg),
      .desc_inval_pending(fe_desc_pending),
      .warps_idle(fe_warps_idle),
      .fault_out_valid(fe_fault_valid),
      .fault_out_data(fe_fault_data),
      .fault_out_ready(fe_fault_ready),
      .quiet(quiet),
      .err_event(fe_err),
      .perf_event(fe_perf)
  );

  // Register block
  cfg_t regs_cfg;

  assign cfg_enable = regs_cfg.enable;
  assign cfg_desc_base = regs_cfg.desc_base;
  assign cfg_desc_count = regs_cfg.desc_count;
  assign cfg_samp_base = regs_cfg.samp_base;
  assign cfg_samp_count = regs_cfg.samp_count;

  abt_regs_flat u_regs (
      .clk(clk),
      .rst_n(unit_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(regs_cfg),
      .texel_inval_pending(texel_inval_pending),
      .desc_inval_pending(desc_inval_pending),
      .desc_inval_go(desc_inval_go),
      .tlb_inval_req(tlb_inval_req),
      .texel_inval_done(texel_inval_done),
      .desc_inval_done(desc_inval_done),
      .desc_busy(regs_desc_busy),
      .warps_idle(regs_warps_idle),
      .head_valid(fq_head_valid),
      .head(fq_head),
      .count(fq_count),
      .overflow(fq_overflow),
      .pop(fq_pop),
      .clear_overflow(fq_clear_overflow),
      .park_valid(fq_park_valid),
      .park_warp_slot(fq_park_warp_slot),
      .park_warp_id(fq_park_warp_id),
      .park_beat(fq_park_beat),
      .park_va(fq_park_va),
      .cmd_valid(fq_cmd_valid),
      .cmd(fq_cmd),
      .cmd_park_slot(fq_cmd_park_slot),
      .quiet(regs_quiet),
      .tlb_inval_done(tlb_inval_done),
      .err_event(err_event),
      .perf_event(perf_event)
  );

  // Result return and fault manager, joined by the warp signals between them
  localparam int unsigned REC_W = $bits(fault_rec_t);

  result_t                     result;
  quad_tag_t                   ret_done_tag;
  logic                        done_desc_error;
  quad_id_t                    fault_id;
  logic      [       VA_W-1:0] fault_va;
  logic                        fault_parked;
  logic      [PARK_SLOT_W-1:0] fault_park_slot;

  always_comb begin
    result = '0;
    result.id.tag.slot = result_slot;
    result.id.tag.beat = result_beat;
    result.id.warp_id = result_warp_id;
    result.id.lane_mask = result_lane_mask;
    result.status = status_e'(result_status);
    result.xlate_fault = result_xlate_fault;
    result.fault_va = result_fault_va;
    result.data = result_data;
  end

  assign ret_done_slot = ret_done_tag.slot;
  assign ret_done_beat = ret_done_tag.beat;

  abt_ret_flat u_ret (
      .clk(clk),
      .rst_n(unit_rst_n),
      .result_in_valid(result_valid),
      .result_in_data(result),
      .result_in_ready(result_ready),
      .done_valid(ret_done_valid),
      .done_tag(ret_done_tag),
      .done_dropped(ret_done_dropped),
      .done_desc_error(done_desc_error),
      .fault_valid(ret_fault_valid),
      .fault_id(fault_id),
      .fault_va(fault_va),
      .fault_parked(fault_parked),
      .fault_park_slot(fault_park_slot),
      .parked(mgr_parked),
      .res_valid(res_valid),
      .res_warp_id(res_warp_id),
      .res_beat(res_beat),
      .res_lane_mask(res_lane_mask),
      .res_status(res_status),
      .res_data(res_data),
      .res_credit(res_credit)
  );

  abt_fault_flat u_fault (
      .clk(clk),
      .rst_n(unit_rst_n),
      .done_desc_error(done_desc_error),
      .fault_valid(ret_fault_valid),
      .fault_id(fault_id),
      .fault_va(fault_va),
      .fault_parked(fault_parked),
      .fault_park_slot(fault_park_slot),
      .hold_valid(mgr_hold_valid),
      .hold_slot(mgr_hold_slot),
      .hold_beat(mgr_hold_beat),
      .warp_cmd_valid(mgr_cmd_valid),
      .warp_cmd(mgr_cmd),
      .warp_cmd_slot(mgr_cmd_slot),
      .idle(mgr_idle),
      .parked(mgr_parked),
      .fe_rec_valid(rec_valid[0]),
      .fe_rec_data(rec_data[0*REC_W+:REC_W]),
      .fe_rec_ready(rec_ready[0]),
      .dsc_rec_valid(rec_valid[1]),
      .dsc_rec_data(rec_data[1*REC_W+:REC_W]),
      .dsc_rec_ready(rec_ready[1]),
      .miss_rec_valid(rec_valid[2]),
      .miss_rec_data(rec_data[2*REC_W+:REC_W]),
      .miss_rec_ready(rec_ready[2]),
      .data_rec_valid(rec_valid[3]),
      .data_rec_data(rec_data[3*REC_W+:REC_W]),
      .data_rec_ready(rec_ready[3]),
      .head_valid(mgr_head_valid),
      .head(mgr_head),
      .count(mgr_count),
      .overflow(mgr_overflow),
      .pop(mgr_pop),
      .clear_overflow(mgr_clear_overflow),
      .park_valid(mgr_park_valid),
      .park_warp_slot(mgr_park_warp_slot),
      .park_warp_id(mgr_park_warp_id),
      .park_beat(mgr_park_beat),
      .park_va(mgr_park_va),
      .queue_cmd_valid(mgr_cmd_in_valid),
      .queue_cmd(park_cmd_e'(mgr_cmd_in)),
      .queue_cmd_park_slot(mgr_cmd_in_park_slot),
      .err_event(mgr_err)
  );

endmodule
