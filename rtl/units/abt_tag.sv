// Placeholder until the unit lands
module abt_tag
  import abt_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    abt_stream_if.sink               sub_in,
    abt_stream_if.source             entry_out,
    abt_line_if.tag                  line,
    abt_ctrl_if.unit                 ctrl,
    output logic [ERR_COUNTERS-1:0]  err_event,
    output logic [PERF_COUNTERS-1:0] perf_event
);
  assign sub_in.ready = 1'b0;
  assign entry_out.valid = 1'b0;
  assign entry_out.data = '0;
  assign line.alloc_valid = 1'b0;
  assign line.alloc_slot = '0;
  assign line.alloc_line_va = '0;
  assign line.head_state = '{default: LINE_INVALID};
  assign line.head_state_bad = '0;
  assign line.head_xlate = '0;
  assign line.head_line_va = '0;
  assign err_event = '0;
  assign perf_event = '0;
endmodule
