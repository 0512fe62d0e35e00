// Configuration and invalidate commands from REG to the units
interface abt_ctrl_if
  import abt_pkg::*;
(
    // Unused inside; kept so that every interface is instantiated alike
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  cfg_t cfg;

  // Texel and descriptor invalidates. Only the descriptor clear waits for REG's go,
  // which comes once the block is quiet.
  logic texel_inval_pending;
  logic desc_inval_pending;
  logic desc_inval_go;

  // Units to REG: the invalidate has cleared its cache
  logic texel_inval_done;
  logic desc_inval_done;

  // DSC to REG: a descriptor or sampler fetch or a prefetch hint is still outstanding
  logic desc_busy;

  // TLB invalidate: the TLB drains its own walks and answers with done
  logic tlb_inval_req;

  // FE to REG: no warp slot in use, for STATUS.IDLE
  logic warps_idle;

  modport regs(
      output cfg,
      output texel_inval_pending,
      output desc_inval_pending,
      output desc_inval_go,
      output tlb_inval_req,
      input texel_inval_done,
      input desc_inval_done,
      input desc_busy,
      input warps_idle
  );
  // One modport per unit with only what it reads, so that each answer has exactly one driver
  modport fe(input cfg, input desc_inval_pending, output warps_idle);
  modport dsc(input cfg, input desc_inval_go, output desc_inval_done, output desc_busy);
  modport tag(input texel_inval_pending, output texel_inval_done);
  modport utlb(input tlb_inval_req);
endinterface
