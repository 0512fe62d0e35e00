// Unit bench top: the micro-TLB through its flat-port shell
module abt_utlb_tb
  import abt_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       req_valid,
    output logic                       req_ready,
    input  logic       [          7:0] req_id,
    input  logic       [    VPN_W-1:0] req_vpn,
    output logic                       rsp_valid,
    output logic       [          7:0] rsp_id,
    output logic       [    PPN_W-1:0] rsp_ppn,
    output logic                       rsp_fault,
    input  logic                       tlb_inval_req,
    output logic                       inval_done,
    output err_count_t                 err_event,
    output logic                       mmu_req_valid,
    input  logic                       mmu_req_ready,
    output logic       [WALK_ID_W-1:0] mmu_req_id,
    output logic       [    VPN_W-1:0] mmu_req_vpn,
    input  logic                       mmu_rsp_valid,
    output logic                       mmu_rsp_ready,
    input  logic       [WALK_ID_W-1:0] mmu_rsp_id,
    input  logic       [    PPN_W-1:0] mmu_rsp_ppn,
    input  logic                       mmu_rsp_page_size,
    input  logic       [          1:0] mmu_rsp_fault
);
  abt_utlb_flat u_utlb (
      .clk(clk),
      .rst_n(rst_n),
      .xlate_req_valid(req_valid),
      .xlate_req_id(req_id),
      .xlate_req_vpn(req_vpn),
      .xlate_req_ready(req_ready),
      .xlate_rsp_valid(rsp_valid),
      .xlate_rsp_id(rsp_id),
      .xlate_rsp_ppn(rsp_ppn),
      .xlate_rsp_fault(rsp_fault),
      .tlb_inval_req(tlb_inval_req),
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
      .inval_done(inval_done),
      .err_event(err_event)
  );
endmodule
