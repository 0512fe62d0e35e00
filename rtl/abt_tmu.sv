// Abbeyleix-TMU top level. Quads flow in order from the front end through the
// descriptor cache, cube front, LOD and addressing into the decoupled texel cache,
// then through decode and filter to result return. The fill engine, micro-TLB,
// fault manager and registers hang off that spine.
module abt_tmu
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shader requests
    input  logic                      req_valid,
    input  logic [     WARP_ID_W-1:0] req_warp_id,
    input  logic [        BEAT_W-1:0] req_beat,
    input  logic [               3:0] req_op,
    input  logic [  DESC_INDEX_W-1:0] req_desc_index,
    input  logic [  SAMP_INDEX_W-1:0] req_samp_index,
    input  logic [         LANES-1:0] req_lane_mask,
    input  logic [  LANES*FP32_W-1:0] req_coord_s,
    input  logic [  LANES*FP32_W-1:0] req_coord_t,
    input  logic [  LANES*FP32_W-1:0] req_coord_r,
    input  logic [  LANES*FP32_W-1:0] req_lod,
    input  logic [LANES*6*FP32_W-1:0] req_grad,
    output logic                      req_credit,

    // Shader results
    output logic                 res_valid,
    output logic [WARP_ID_W-1:0] res_warp_id,
    output logic [   BEAT_W-1:0] res_beat,
    output logic [    LANES-1:0] res_lane_mask,
    output logic [          2:0] res_status,
    output logic [ RESULT_W-1:0] res_data,
    input  logic                 res_credit,

    // AXI4 read master
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // MMU walks
    output logic                 mmu_req_valid,
    input  logic                 mmu_req_ready,
    output logic [WALK_ID_W-1:0] mmu_req_id,
    output logic [    VPN_W-1:0] mmu_req_vpn,
    input  logic                 mmu_rsp_valid,
    output logic                 mmu_rsp_ready,
    input  logic [WALK_ID_W-1:0] mmu_rsp_id,
    input  logic [    PPN_W-1:0] mmu_rsp_ppn,
    input  logic                 mmu_rsp_page_size,
    input  logic [          1:0] mmu_rsp_fault,

    // APB registers
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  // Spine
  abt_stream_if #(
      .payload_t(quad_req_t)
  ) fe_to_dsc (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(quad_dsc_t)
  ) dsc_to_cube (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(quad_face_t)
  ) cube_to_lod (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(quad_lod_t)
  ) lod_to_addr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(subpass_t)
  ) addr_to_tag (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fp_entry_t)
  ) tag_to_fifo (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_fpfifo_if fifo_to_data (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(pass_raw_t)
  ) data_to_decode (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(pass_texel_t)
  ) decode_to_filter (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(result_t)
  ) filter_to_ret (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Side paths
  abt_axi_rd_if dsc_axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_dsc_side_if dsc_side (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_line_if line (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_xlate_if xlate (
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
  abt_faultq_if faultq (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fe_fault (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) dsc_fault (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) miss_fault (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) data_fault (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Event counts per unit
  err_count_t  fe_err;
  err_count_t  dsc_err;
  err_count_t  tag_err;
  err_count_t  miss_err;
  err_count_t  utlb_err;
  err_count_t  data_err;
  err_count_t  fault_err;
  perf_count_t fe_perf;
  perf_count_t tag_perf;
  perf_count_t miss_perf;
  logic        quiet;
  logic        tlb_inval_done;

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
      .quad_out(fe_to_dsc),
      .prefetch(prefetch),
      .warp(warp),
      .ctrl(ctrl),
      .fault_out(fe_fault),
      .quiet(quiet),
      .err_event(fe_err),
      .perf_event(fe_perf)
  );

  abt_dsc u_dsc (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in(fe_to_dsc),
      .quad_out(dsc_to_cube),
      .prefetch(prefetch),
      .axi(dsc_axi),
      .side(dsc_side),
      .ctrl(ctrl),
      .fault_out(dsc_fault),
      .err_event(dsc_err)
  );

  abt_cube u_cube (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in(dsc_to_cube),
      .quad_out(cube_to_lod)
  );

  abt_lod u_lod (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in(cube_to_lod),
      .quad_out(lod_to_addr)
  );

  abt_addr u_addr (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in(lod_to_addr),
      .sub_out(addr_to_tag)
  );

  logic fifo_empty;

  abt_tag u_tag (
      .clk(clk),
      .rst_n(rst_n),
      .sub_in(addr_to_tag),
      .entry_out(tag_to_fifo),
      .line(line),
      .ctrl(ctrl),
      .fifo_empty(fifo_empty),
      .err_event(tag_err),
      .perf_event(tag_perf)
  );

  abt_fpfifo u_fpfifo (
      .clk(clk),
      .rst_n(rst_n),
      .entry_in(tag_to_fifo),
      .rd(fifo_to_data),
      .empty(fifo_empty)
  );

  abt_miss u_miss (
      .clk(clk),
      .rst_n(rst_n),
      .line(line),
      .xlate(xlate),
      .client(dsc_axi),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .fault_out(miss_fault),
      .err_event(miss_err),
      .perf_event(miss_perf)
  );

  abt_utlb u_utlb (
      .clk(clk),
      .rst_n(rst_n),
      .xlate(xlate),
      .ctrl(ctrl),
      .mmu_req_valid(mmu_req_valid),
      .mmu_req_ready(mmu_req_ready),
      .mmu_req_id(mmu_req_id),
      .mmu_req_vpn(mmu_req_vpn),
      .mmu_rsp_valid(mmu_rsp_valid),
      .mmu_rsp_ready(mmu_rsp_ready),
      .mmu_rsp_id(mmu_rsp_id),
      .mmu_rsp_ppn(mmu_rsp_ppn),
      .mmu_rsp_page_size(mmu_rsp_page_size),
      .mmu_rsp_fault(mmu_rsp_fault),
      .inval_done(tlb_inval_done),
      .err_event(utlb_err)
  );

  abt_data u_data (
      .clk(clk),
      .rst_n(rst_n),
      .rd(fifo_to_data),
      .line(line),
      .pass_out(data_to_decode),
      .fault_out(data_fault),
      .err_event(data_err)
  );

  abt_decode u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .pass_in(data_to_decode),
      .pass_out(decode_to_filter)
  );

  abt_filter u_filter (
      .clk(clk),
      .rst_n(rst_n),
      .pass_in(decode_to_filter),
      .result_out(filter_to_ret),
      .side(dsc_side)
  );

  abt_ret u_ret (
      .clk(clk),
      .rst_n(rst_n),
      .result_in(filter_to_ret),
      .warp(warp),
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
      .warp(warp),
      .fe_rec(fe_fault),
      .dsc_rec(dsc_fault),
      .miss_rec(miss_fault),
      .data_rec(data_fault),
      .faultq(faultq),
      .err_event(fault_err)
  );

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
      .ctrl(ctrl),
      .faultq(faultq),
      .quiet(quiet),
      .tlb_inval_done(tlb_inval_done),
      .err_event({fe_err, dsc_err, tag_err, miss_err, utlb_err, data_err, fault_err}),
      .perf_event({fe_perf, tag_perf, miss_perf})
  );

endmodule
