// Tag stage, footprint FIFO and data store. The miss side is either brought out to
// ports for a model or, with use_miss set, the miss table itself with its
// translation and AXI ports brought out instead.
module abt_cache_tb
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sub-passes in
    input  logic                        sub_valid,
    output logic                        sub_ready,
    input  logic [$bits(subpass_t)-1:0] sub_data,

    // Passes out
    output logic                         pass_valid,
    input  logic                         pass_ready,
    output logic [$bits(pass_raw_t)-1:0] pass_data,

    // Fault records out
    output logic                          fault_valid,
    input  logic                          fault_ready,
    output logic [$bits(fault_rec_t)-1:0] fault_data,

    // Miss side
    output logic                  alloc_valid,
    input  logic                  alloc_ready,
    input  logic                  alloc_spare,
    input  logic                  miss_idle,
    output logic [    SLOT_W-1:0] alloc_slot,
    output logic [ LINE_VA_W-1:0] alloc_line_va,
    input  logic                  update_valid,
    input  logic [    SLOT_W-1:0] update_slot,
    input  logic [           1:0] update_state,
    input  logic                  update_xlate,
    input  logic                  update_data_error,
    output logic                  refetch_valid,
    input  logic                  refetch_ready,
    output logic [    SLOT_W-1:0] refetch_slot,
    output logic [ LINE_VA_W-1:0] refetch_line_va,
    output logic                  refetch_va_bad,
    input  logic                  fill_valid,
    input  logic [    SLOT_W-1:0] fill_slot,
    input  logic                  fill_half,
    input  logic [AXI_DATA_W-1:0] fill_data,

    output logic alloc_accept,
    output logic refetch_accept,

    // Miss table in place of the model
    input  logic                        use_miss,
    output logic                        xlate_req_valid,
    input  logic                        xlate_req_ready,
    output logic       [           7:0] xlate_req_id,
    output logic       [     VPN_W-1:0] xlate_req_vpn,
    input  logic                        xlate_rsp_valid,
    input  logic       [           7:0] xlate_rsp_id,
    input  logic       [     PPN_W-1:0] xlate_rsp_ppn,
    input  logic                        xlate_rsp_fault,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    output logic       [  AXI_ID_W-1:0] m_axi_arid,
    output logic       [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic       [           7:0] m_axi_arlen,
    output logic       [           2:0] m_axi_arsize,
    output logic       [           1:0] m_axi_arburst,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready,
    input  logic       [  AXI_ID_W-1:0] m_axi_rid,
    input  logic       [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic       [           1:0] m_axi_rresp,
    input  logic                        m_axi_rlast,
    output logic                        miss_fault_valid,
    output err_count_t                  miss_err,

    // Invalidate as REG drives it, and event counts
    input  logic        texel_inval_pending,
    output logic        texel_inval_done,
    output err_count_t  tag_err,
    output err_count_t  data_err,
    output perf_count_t tag_perf
);
  logic unit_rst_n;

  // The ports start at random values, and the first evaluation can see a rising clock edge
  // before the bench drives them. The units and their checkers are held in reset at that edge.
  logic first_edge_seen = 1'b0;

  always_ff @(posedge clk) begin
    first_edge_seen <= 1'b1;
  end

  assign unit_rst_n = rst_n && first_edge_seen;

  abt_stream_if #(
      .payload_t(subpass_t)
  ) sub_in (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  abt_stream_if #(
      .payload_t(fp_entry_t)
  ) tag_to_fifo (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  abt_fpfifo_if fifo_to_data (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  abt_stream_if #(
      .payload_t(pass_raw_t)
  ) pass_out (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fault_out (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  abt_line_if line (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  abt_ctrl_if ctrl (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  assign sub_in.valid = sub_valid;
  assign sub_in.data = sub_data;
  assign sub_ready = sub_in.ready;
  assign pass_valid = pass_out.valid;
  assign pass_data = pass_out.data;
  assign pass_out.ready = pass_ready;
  assign fault_valid = fault_out.valid;
  assign fault_data = fault_out.data;
  assign fault_out.ready = fault_ready;

  assign alloc_valid = line.alloc_valid;
  assign alloc_slot = line.alloc_slot;
  assign alloc_line_va = line.alloc_line_va;
  assign refetch_valid = line.refetch_valid;
  assign refetch_slot = line.refetch_slot;
  assign refetch_line_va = line.refetch_line_va;
  assign refetch_va_bad = line.refetch_va_bad;
  assign alloc_accept = line.alloc_valid && line.alloc_ready;
  assign refetch_accept = line.refetch_valid && line.refetch_ready;

  // Miss side from the ports or from the miss table
  abt_line_if miss_line (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  abt_xlate_if xlate (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  abt_axi_rd_if client (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) miss_fault (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  perf_count_t miss_perf;

  assign miss_line.alloc_valid = use_miss && line.alloc_valid;
  assign miss_line.alloc_slot = line.alloc_slot;
  assign miss_line.alloc_line_va = line.alloc_line_va;
  assign miss_line.refetch_valid = use_miss && line.refetch_valid;
  assign miss_line.refetch_slot = line.refetch_slot;
  assign miss_line.refetch_line_va = line.refetch_line_va;
  assign miss_line.refetch_va_bad = line.refetch_va_bad;
  assign miss_line.head_slot = '0;
  assign miss_line.head_state = '{default: LINE_INVALID};
  assign miss_line.head_state_bad = '0;
  assign miss_line.head_xlate = '0;
  assign miss_line.head_line_va = '0;
  assign miss_line.head_data_error = '0;
  assign miss_line.head_tag_bad = '0;
  assign miss_line.release_valid = 1'b0;
  assign miss_line.release_line = '0;
  assign miss_line.release_slot = '0;

  assign line.alloc_ready = use_miss ? miss_line.alloc_ready : alloc_ready;
  assign line.alloc_spare = use_miss ? miss_line.alloc_spare : alloc_spare;
  assign line.miss_idle = use_miss ? miss_line.miss_idle : miss_idle;
  // The bench drives one update by slot, as the copy of that slot's tag bank
  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_update
    logic bench_hit;

    assign bench_hit = update_valid && update_slot[SLOT_W-1-:TAG_BANK_W] == TAG_BANK_W'(bank);
    assign line.update_valid[bank] = use_miss ? miss_line.update_valid[bank] : bench_hit;
    assign line.update_index[bank] = use_miss ? miss_line.update_index[bank]
                                              : update_slot[TAG_INDEX_W-1:0];
    assign line.update_state[bank] = use_miss ? miss_line.update_state[bank]
                                              : line_state_e'(update_state);
    assign line.update_xlate[bank] = use_miss ? miss_line.update_xlate[bank] : update_xlate;
    assign line.update_data_error[bank] = use_miss ? miss_line.update_data_error[bank]
                                                   : update_data_error;
  end
  assign line.refetch_ready = use_miss ? miss_line.refetch_ready : refetch_ready;
  assign line.fill_valid = use_miss ? miss_line.fill_valid : fill_valid;
  assign line.fill_slot = use_miss ? miss_line.fill_slot : fill_slot;
  assign line.fill_half = use_miss ? miss_line.fill_half : fill_half;
  assign line.fill_data = use_miss ? miss_line.fill_data : fill_data;

  assign xlate_req_valid = xlate.req_valid;
  assign xlate_req_id = xlate.req_id;
  assign xlate_req_vpn = xlate.req_vpn;
  assign xlate.req_ready = xlate_req_ready;
  assign xlate.rsp_valid = xlate_rsp_valid;
  assign xlate.rsp_id = xlate_rsp_id;
  assign xlate.rsp_ppn = xlate_rsp_ppn;
  assign xlate.rsp_fault = xlate_rsp_fault;

  assign client.ar_valid = 1'b0;
  assign client.ar_id = '0;
  assign client.ar_addr = '0;
  assign client.ar_len = '0;

  assign miss_fault.ready = 1'b1;
  assign miss_fault_valid = miss_fault.valid;

  abt_miss u_miss (
      .clk(clk),
      .rst_n(unit_rst_n),
      .line(miss_line),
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
      .fault_out(miss_fault),
      .err_event(miss_err),
      .perf_event(miss_perf)
  );

  assign ctrl.cfg = '0;
  assign ctrl.texel_inval_pending = texel_inval_pending;
  assign texel_inval_done = ctrl.texel_inval_done;
  assign ctrl.desc_inval_pending = 1'b0;
  assign ctrl.desc_inval_go = 1'b0;
  assign ctrl.tlb_inval_req = 1'b0;

  logic fifo_empty;

  abt_tag u_tag (
      .clk(clk),
      .rst_n(unit_rst_n),
      .sub_in(sub_in),
      .entry_out(tag_to_fifo),
      .line(line),
      .ctrl(ctrl),
      .fifo_empty(fifo_empty),
      .err_event(tag_err),
      .perf_event(tag_perf)
  );

  abt_fpfifo u_fpfifo (
      .clk(clk),
      .rst_n(unit_rst_n),
      .entry_in(tag_to_fifo),
      .rd(fifo_to_data),
      .empty(fifo_empty)
  );

  abt_data u_data (
      .clk(clk),
      .rst_n(unit_rst_n),
      .rd(fifo_to_data),
      .line(line),
      .pass_out(pass_out),
      .fault_out(fault_out),
      .err_event(data_err)
  );
endmodule
