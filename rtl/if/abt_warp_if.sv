// Warp bookkeeping between result return, the fault manager and the front end
interface abt_warp_if
  import abt_pkg::*;
(
    // Unused inside; kept so that every interface is instantiated alike
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  // RET to FE: a beat left the pipeline, returned to the shader or dropped
  logic                        done_valid;
  quad_tag_t                   done_tag;
  logic                        done_dropped;

  // RET to FAULT: the result beat sent was DESC_ERROR, for its error counter
  logic                        done_desc_error;

  // RET to FAULT: first faulted beat of a warp, answered in the same cycle
  logic                        fault_valid;
  quad_id_t                    fault_id;
  logic      [       VA_W-1:0] fault_va;
  logic                        fault_parked;
  logic      [PARK_SLOT_W-1:0] fault_park_slot;

  // FAULT to FE: hold a parked warp and rewind it to the faulted beat
  logic                        hold_valid;
  logic      [WARP_SLOT_W-1:0] hold_slot;
  logic      [     BEAT_W-1:0] hold_beat;

  // FAULT to FE: software command, sent only once the warp is idle
  logic                        cmd_valid;
  park_cmd_e                   cmd;
  logic      [WARP_SLOT_W-1:0] cmd_slot;

  // FE to FAULT: warp slots with no beat in flight
  logic      [ WARP_SLOTS-1:0] idle;

  // FAULT to RET: warp slots whose in-flight beats are dropped
  logic      [ WARP_SLOTS-1:0] parked;

  modport fe(
      input done_valid,
      input done_tag,
      input done_dropped,
      input hold_valid,
      input hold_slot,
      input hold_beat,
      input cmd_valid,
      input cmd,
      input cmd_slot,
      output idle
  );
  modport ret(
      output done_valid,
      output done_tag,
      output done_dropped,
      output done_desc_error,
      output fault_valid,
      output fault_id,
      output fault_va,
      input fault_parked,
      input fault_park_slot,
      input parked
  );
  modport fault(
      input done_desc_error,
      input fault_valid,
      input fault_id,
      input fault_va,
      output fault_parked,
      output fault_park_slot,
      output hold_valid,
      output hold_slot,
      output hold_beat,
      output cmd_valid,
      output cmd,
      output cmd_slot,
      input idle,
      output parked
  );
  modport monitor(
      input done_valid,
      input done_tag,
      input done_dropped,
      input done_desc_error,
      input fault_valid,
      input fault_id,
      input fault_va,
      input fault_parked,
      input fault_park_slot,
      input hold_valid,
      input hold_slot,
      input hold_beat,
      input cmd_valid,
      input cmd,
      input cmd_slot,
      input idle,
      input parked
  );
endinterface
