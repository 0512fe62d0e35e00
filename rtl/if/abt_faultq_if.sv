// Fault queue head, park slots and software commands between FAULT and REG
interface abt_faultq_if
  import abt_pkg::*;
(
    // Unused inside; kept so that every interface is instantiated alike
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  logic                                          head_valid;
  fault_rec_t                                    head;
  logic       [            6:0]                  count;
  logic                                          overflow;
  logic                                          pop;
  logic                                          clear_overflow;

  logic       [ PARK_SLOTS-1:0]                  park_valid;
  logic       [ PARK_SLOTS-1:0][WARP_SLOT_W-1:0] park_warp_slot;
  logic       [ PARK_SLOTS-1:0][  WARP_ID_W-1:0] park_warp_id;
  logic       [ PARK_SLOTS-1:0][     BEAT_W-1:0] park_beat;
  logic       [ PARK_SLOTS-1:0][       VA_W-1:0] park_va;

  logic                                          cmd_valid;
  park_cmd_e                                     cmd;
  logic       [PARK_SLOT_W-1:0]                  cmd_park_slot;

  modport fault(
      output head_valid,
      output head,
      output count,
      output overflow,
      input pop,
      input clear_overflow,
      output park_valid,
      output park_warp_slot,
      output park_warp_id,
      output park_beat,
      output park_va,
      input cmd_valid,
      input cmd,
      input cmd_park_slot
  );
  modport regs(
      input head_valid,
      input head,
      input count,
      input overflow,
      output pop,
      output clear_overflow,
      input park_valid,
      input park_warp_slot,
      input park_warp_id,
      input park_beat,
      input park_va,
      output cmd_valid,
      output cmd,
      output cmd_park_slot
  );
endinterface
