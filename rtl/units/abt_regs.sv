// Placeholder until the unit lands
module abt_regs
  import abt_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [11:0]              paddr,
    input  logic [31:0]              pwdata,
    output logic [31:0]              prdata,
    output logic                     pready,
    output logic                     pslverr,
    output logic                     irq,
    abt_ctrl_if.regs                 ctrl,
    abt_faultq_if.regs               faultq,
    input  logic                     quiet,
    input  logic                     tlb_inval_done,
    input  logic [ERR_COUNTERS-1:0]  err_event,
    input  logic [PERF_COUNTERS-1:0] perf_event
);
  assign prdata = '0;
  assign pready = 1'b0;
  assign pslverr = 1'b0;
  assign irq = 1'b0;
  assign ctrl.cfg = '0;
  assign ctrl.texel_inval_pending = 1'b0;
  assign ctrl.desc_inval_pending = 1'b0;
  assign ctrl.texel_inval_go = 1'b0;
  assign ctrl.desc_inval_go = 1'b0;
  assign ctrl.tlb_inval_req = 1'b0;
  assign faultq.pop = 1'b0;
  assign faultq.clear_overflow = 1'b0;
  assign faultq.cmd_valid = 1'b0;
  assign faultq.cmd = PARK_CMD_NONE;
  assign faultq.cmd_park_slot = '0;
endmodule
