// Placeholder until the unit lands
module abt_miss
  import abt_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    abt_line_if.miss                 line,
    abt_xlate_if.miss                xlate,
    abt_axi_rd_if.engine             client,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    output logic [AXI_ID_W-1:0]      m_axi_arid,
    output logic [AXI_ADDR_W-1:0]    m_axi_araddr,
    output logic [7:0]               m_axi_arlen,
    output logic [2:0]               m_axi_arsize,
    output logic [1:0]               m_axi_arburst,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,
    input  logic [AXI_ID_W-1:0]      m_axi_rid,
    input  logic [AXI_DATA_W-1:0]    m_axi_rdata,
    input  logic [1:0]               m_axi_rresp,
    input  logic                     m_axi_rlast,
    abt_stream_if.source             fault_out,
    output logic [ERR_COUNTERS-1:0]  err_event,
    output logic [PERF_COUNTERS-1:0] perf_event
);
  assign line.alloc_ready = 1'b0;
  assign line.update_valid = 1'b0;
  assign line.update_slot = '0;
  assign line.update_state = LINE_INVALID;
  assign line.update_xlate = 1'b0;
  assign line.refetch_ready = 1'b0;
  assign line.fill_valid = 1'b0;
  assign line.fill_slot = '0;
  assign line.fill_half = 1'b0;
  assign line.fill_data = '0;
  assign xlate.req_valid = 1'b0;
  assign xlate.req_id = '0;
  assign xlate.req_vpn = '0;
  assign client.ar_ready = 1'b0;
  assign client.r_valid = 1'b0;
  assign client.r_id = '0;
  assign client.r_data = '0;
  assign client.r_resp = '0;
  assign client.r_last = 1'b0;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = 3'd6;
  assign m_axi_arburst = 2'b01;
  assign m_axi_rready = 1'b0;
  assign fault_out.valid = 1'b0;
  assign fault_out.data = '0;
  assign err_event = '0;
  assign perf_event = '0;
endmodule
