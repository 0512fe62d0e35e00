// Flat-port shell of abt_utlb for synthesis on its own
module abt_utlb_flat
  import abt_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       xlate_req_valid,
    input  logic       [          7:0] xlate_req_id,
    input  logic       [    VPN_W-1:0] xlate_req_vpn,
    output logic                       xlate_req_ready,
    output logic                       xlate_rsp_valid,
    output logic       [          7:0] xlate_rsp_id,
    output logic       [    PPN_W-1:0] xlate_rsp_ppn,
    output logic                       xlate_rsp_fault,
    input  logic                       tlb_inval_req,
    output logic                       mmu_req_valid,
    input  logic                       mmu_req_ready,
    output logic       [WALK_ID_W-1:0] mmu_req_id,
    output logic       [    VPN_W-1:0] mmu_req_vpn,
    input  logic                       mmu_rsp_valid,
    output logic                       mmu_rsp_ready,
    input  logic       [WALK_ID_W-1:0] mmu_rsp_id,
    input  logic       [    PPN_W-1:0] mmu_rsp_ppn,
    input  logic                       mmu_rsp_page_size,
    input  logic       [          1:0] mmu_rsp_fault,
    output logic                       inval_done,
    output err_count_t                 err_event
);
  abt_xlate_if xlate (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_ctrl_if ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign xlate.req_valid = xlate_req_valid;
  assign xlate.req_id = xlate_req_id;
  assign xlate.req_vpn = xlate_req_vpn;
  assign xlate_req_ready = xlate.req_ready;
  assign xlate_rsp_valid = xlate.rsp_valid;
  assign xlate_rsp_id = xlate.rsp_id;
  assign xlate_rsp_ppn = xlate.rsp_ppn;
  assign xlate_rsp_fault = xlate.rsp_fault;

  assign ctrl.tlb_inval_req = tlb_inval_req;

  abt_utlb u_unit (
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
      .inval_done(inval_done),
      .err_event(err_event)
  );
endmodule
