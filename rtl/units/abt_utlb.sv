// Placeholder until the unit lands
module abt_utlb
  import abt_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    abt_xlate_if.tlb                xlate,
    abt_ctrl_if.unit                ctrl,
    output logic                    mmu_req_valid,
    input  logic                    mmu_req_ready,
    output logic [WALK_ID_W-1:0]    mmu_req_id,
    output logic [VPN_W-1:0]        mmu_req_vpn,
    input  logic                    mmu_rsp_valid,
    output logic                    mmu_rsp_ready,
    input  logic [WALK_ID_W-1:0]    mmu_rsp_id,
    input  logic [PPN_W-1:0]        mmu_rsp_ppn,
    input  logic                    mmu_rsp_page_size,
    input  logic [1:0]              mmu_rsp_fault,
    output logic                    inval_done,
    output logic [ERR_COUNTERS-1:0] err_event
);
  assign xlate.req_ready = 1'b0;
  assign xlate.rsp_valid = 1'b0;
  assign xlate.rsp_id = '0;
  assign xlate.rsp_ppn = '0;
  assign xlate.rsp_fault = 1'b0;
  assign mmu_req_valid = 1'b0;
  assign mmu_req_id = '0;
  assign mmu_req_vpn = '0;
  assign mmu_rsp_ready = 1'b0;
  assign inval_done = 1'b0;
  assign err_event = '0;
endmodule
