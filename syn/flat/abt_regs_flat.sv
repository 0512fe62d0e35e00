// Flat-port shell of abt_regs for synthesis on its own
module abt_regs_flat
  import abt_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           psel,
    input  logic                                           penable,
    input  logic                                           pwrite,
    input  logic        [           11:0]                  paddr,
    input  logic        [           31:0]                  pwdata,
    output logic        [           31:0]                  prdata,
    output logic                                           pready,
    output logic                                           pslverr,
    output logic                                           irq,
    output cfg_t                                           cfg,
    output logic                                           texel_inval_pending,
    output logic                                           desc_inval_pending,
    output logic                                           desc_inval_go,
    output logic                                           tlb_inval_req,
    input  logic                                           texel_inval_done,
    input  logic                                           desc_inval_done,
    input  logic                                           desc_busy,
    input  logic                                           warps_idle,
    input  logic                                           head_valid,
    input  fault_rec_t                                     head,
    input  logic        [            6:0]                  count,
    input  logic                                           overflow,
    output logic                                           pop,
    output logic                                           clear_overflow,
    input  logic        [ PARK_SLOTS-1:0]                  park_valid,
    input  logic        [ PARK_SLOTS-1:0][WARP_SLOT_W-1:0] park_warp_slot,
    input  logic        [ PARK_SLOTS-1:0][  WARP_ID_W-1:0] park_warp_id,
    input  logic        [ PARK_SLOTS-1:0][     BEAT_W-1:0] park_beat,
    input  logic        [ PARK_SLOTS-1:0][       VA_W-1:0] park_va,
    output logic                                           cmd_valid,
    output park_cmd_e                                      cmd,
    output logic        [PARK_SLOT_W-1:0]                  cmd_park_slot,
    input  logic                                           quiet,
    input  logic                                           tlb_inval_done,
    input  err_count_t  [EVENT_UNITS-1:0]                  err_event,
    input  perf_count_t [ PERF_UNITS-1:0]                  perf_event
);
  abt_ctrl_if ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_faultq_if faultq (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign cfg = ctrl.cfg;
  assign texel_inval_pending = ctrl.texel_inval_pending;
  assign desc_inval_pending = ctrl.desc_inval_pending;
  assign desc_inval_go = ctrl.desc_inval_go;
  assign tlb_inval_req = ctrl.tlb_inval_req;
  assign ctrl.texel_inval_done = texel_inval_done;
  assign ctrl.desc_inval_done = desc_inval_done;
  assign ctrl.desc_busy = desc_busy;
  assign ctrl.warps_idle = warps_idle;

  assign faultq.head_valid = head_valid;
  assign faultq.head = head;
  assign faultq.count = count;
  assign faultq.overflow = overflow;
  assign pop = faultq.pop;
  assign clear_overflow = faultq.clear_overflow;
  assign faultq.park_valid = park_valid;
  assign faultq.park_warp_slot = park_warp_slot;
  assign faultq.park_warp_id = park_warp_id;
  assign faultq.park_beat = park_beat;
  assign faultq.park_va = park_va;
  assign cmd_valid = faultq.cmd_valid;
  assign cmd = faultq.cmd;
  assign cmd_park_slot = faultq.cmd_park_slot;

  abt_regs u_unit (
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
      .err_event(err_event),
      .perf_event(perf_event)
  );
endmodule
