// Unit bench top: the miss table and fill engine with flat ports for cocotb, translating through
// a TLB model on the ports or, with use_tlb set, through the micro-TLB and an MMU model
module abt_miss_tb
  import abt_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         use_tlb,
    output logic                         mmu_req_valid,
    input  logic                         mmu_req_ready,
    output logic        [ WALK_ID_W-1:0] mmu_req_id,
    output logic        [     VPN_W-1:0] mmu_req_vpn,
    input  logic                         mmu_rsp_valid,
    output logic                         mmu_rsp_ready,
    input  logic        [ WALK_ID_W-1:0] mmu_rsp_id,
    input  logic        [     PPN_W-1:0] mmu_rsp_ppn,
    input  logic                         mmu_rsp_page_size,
    input  logic        [           1:0] mmu_rsp_fault,
    input  logic                         alloc_valid,
    output logic                         alloc_ready,
    output logic                         alloc_spare,
    input  logic        [    SLOT_W-1:0] alloc_slot,
    input  logic        [ LINE_VA_W-1:0] alloc_line_va,
    output logic                         update_valid,
    output logic        [    SLOT_W-1:0] update_slot,
    output logic        [           1:0] update_state,
    output logic                         update_xlate,
    output logic                         update_data_error,
    input  logic                         refetch_valid,
    output logic                         refetch_ready,
    input  logic        [    SLOT_W-1:0] refetch_slot,
    input  logic        [ LINE_VA_W-1:0] refetch_line_va,
    input  logic                         refetch_va_bad,
    output logic                         fill_valid,
    output logic        [    SLOT_W-1:0] fill_slot,
    output logic                         fill_half,
    output logic        [AXI_DATA_W-1:0] fill_data,
    output logic                         xlate_req_valid,
    input  logic                         xlate_req_ready,
    output logic        [           7:0] xlate_req_id,
    output logic        [     VPN_W-1:0] xlate_req_vpn,
    input  logic                         xlate_rsp_valid,
    input  logic        [           7:0] xlate_rsp_id,
    input  logic        [     PPN_W-1:0] xlate_rsp_ppn,
    input  logic                         xlate_rsp_fault,
    input  logic                         client_ar_valid,
    output logic                         client_ar_ready,
    input  logic        [  AXI_ID_W-1:0] client_ar_id,
    input  logic        [AXI_ADDR_W-1:0] client_ar_addr,
    input  logic        [           7:0] client_ar_len,
    output logic                         client_r_valid,
    output logic        [  AXI_ID_W-1:0] client_r_id,
    output logic        [AXI_DATA_W-1:0] client_r_data,
    output logic        [           1:0] client_r_resp,
    output logic                         client_r_last,
    output logic                         m_axi_arvalid,
    input  logic                         m_axi_arready,
    output logic        [  AXI_ID_W-1:0] m_axi_arid,
    output logic        [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic        [           7:0] m_axi_arlen,
    output logic        [           2:0] m_axi_arsize,
    output logic        [           1:0] m_axi_arburst,
    input  logic                         m_axi_rvalid,
    output logic                         m_axi_rready,
    input  logic        [  AXI_ID_W-1:0] m_axi_rid,
    input  logic        [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic        [           1:0] m_axi_rresp,
    input  logic                         m_axi_rlast,
    output logic                         fault_valid,
    input  logic                         fault_ready,
    output logic        [           2:0] fault_kind,
    output logic        [           2:0] fault_status,
    output logic        [      VA_W-1:0] fault_address,
    output err_count_t                   err_event,
    output perf_count_t                  perf_event
);
  abt_line_if line (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_xlate_if xlate (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_axi_rd_if client (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fault_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Tag stage and data store
  assign line.alloc_valid = alloc_valid;
  assign line.alloc_slot = alloc_slot;
  assign line.alloc_line_va = alloc_line_va;
  assign alloc_ready = line.alloc_ready;
  assign alloc_spare = line.alloc_spare;
  // The bench sees the one valid bank copy of the registered update as a slot
  always_comb begin
    update_valid = 1'b0;
    update_slot = '0;
    update_state = '0;
    update_xlate = 1'b0;
    update_data_error = 1'b0;
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      if (line.update_valid[bank]) begin
        update_valid = 1'b1;
        update_slot = {TAG_BANK_W'(bank), line.update_index[bank]};
        update_state = line.update_state[bank];
        update_xlate = line.update_xlate[bank];
        update_data_error = line.update_data_error[bank];
      end
    end
  end
  assign line.refetch_valid = refetch_valid;
  assign line.refetch_slot = refetch_slot;
  assign line.refetch_line_va = refetch_line_va;
  assign line.refetch_va_bad = refetch_va_bad;
  assign refetch_ready = line.refetch_ready;
  assign fill_valid = line.fill_valid;
  assign fill_slot = line.fill_slot;
  assign fill_half = line.fill_half;
  assign fill_data = line.fill_data;
  assign line.head_state = '{default: LINE_INVALID};
  assign line.head_state_bad = '0;
  assign line.head_xlate = '0;
  assign line.head_line_va = '0;
  assign line.head_slot = '0;
  assign line.release_valid = 1'b0;
  assign line.release_line = '0;
  assign line.release_slot = '0;

  // TLB model on the ports, or the micro-TLB
  abt_xlate_if tlb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_ctrl_if ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  err_count_t tlb_err;

  assign xlate_req_valid = xlate.req_valid;
  assign xlate_req_id = xlate.req_id;
  assign xlate_req_vpn = xlate.req_vpn;
  assign tlb.req_valid = use_tlb && xlate.req_valid;
  assign tlb.req_id = xlate.req_id;
  assign tlb.req_vpn = xlate.req_vpn;
  assign xlate.req_ready = use_tlb ? tlb.req_ready : xlate_req_ready;
  assign xlate.rsp_valid = use_tlb ? tlb.rsp_valid : xlate_rsp_valid;
  assign xlate.rsp_id = use_tlb ? tlb.rsp_id : xlate_rsp_id;
  assign xlate.rsp_ppn = use_tlb ? tlb.rsp_ppn : xlate_rsp_ppn;
  assign xlate.rsp_fault = use_tlb ? tlb.rsp_fault : xlate_rsp_fault;

  assign ctrl.cfg = '0;
  assign ctrl.texel_inval_pending = 1'b0;
  assign ctrl.desc_inval_pending = 1'b0;
  assign ctrl.desc_inval_go = 1'b0;
  assign ctrl.tlb_inval_req = 1'b0;

  abt_utlb u_utlb (
      .clk(clk),
      .rst_n(rst_n),
      .xlate(tlb),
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
      .inval_done(),
      .err_event(tlb_err)
  );

  // Descriptor client
  assign client.ar_valid = client_ar_valid;
  assign client.ar_id = client_ar_id;
  assign client.ar_addr = client_ar_addr;
  assign client.ar_len = client_ar_len;
  assign client_ar_ready = client.ar_ready;
  assign client_r_valid = client.r_valid;
  assign client_r_id = client.r_id;
  assign client_r_data = client.r_data;
  assign client_r_resp = client.r_resp;
  assign client_r_last = client.r_last;

  // Fault records
  assign fault_valid = fault_out.valid;
  assign fault_out.ready = fault_ready;
  assign fault_kind = fault_out.data.kind;
  assign fault_status = fault_out.data.status;
  assign fault_address = fault_out.data.address;

  abt_miss u_miss (
      .clk(clk),
      .rst_n(rst_n),
      .line(line),
      .xlate(xlate),
      .client(client),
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
      .fault_out(fault_out),
      .err_event(err_event),
      .perf_event(perf_event)
  );
endmodule
