// Translation requests from the miss table to the micro-TLB
interface abt_xlate_if
  import abt_pkg::*;
(
    // Unused inside; kept so that every interface is instantiated alike
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  localparam int unsigned REQUESTER_W = 8;

  logic                   req_valid;
  logic                   req_ready;
  logic [REQUESTER_W-1:0] req_id;
  logic [      VPN_W-1:0] req_vpn;

  // Responses come back in any order and are always taken
  logic                   rsp_valid;
  logic [REQUESTER_W-1:0] rsp_id;
  logic [      PPN_W-1:0] rsp_ppn;
  logic                   rsp_fault;

  modport miss(
      output req_valid,
      output req_id,
      output req_vpn,
      input req_ready,
      input rsp_valid,
      input rsp_id,
      input rsp_ppn,
      input rsp_fault
  );
  modport tlb(
      input req_valid,
      input req_id,
      input req_vpn,
      output req_ready,
      output rsp_valid,
      output rsp_id,
      output rsp_ppn,
      output rsp_fault
  );
  modport monitor(
      input req_valid,
      input req_id,
      input req_vpn,
      input req_ready,
      input rsp_valid,
      input rsp_id,
      input rsp_ppn,
      input rsp_fault
  );
endinterface
