// Placeholder until the unit lands
module abt_data
  import abt_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    abt_fpfifo_if.data              rd,
    abt_line_if.data                line,
    abt_stream_if.source            pass_out,
    abt_stream_if.source            fault_out,
    output logic [ERR_COUNTERS-1:0] err_event
);
  assign rd.rd_advance = 1'b0;
  assign rd.retire = 1'b0;
  assign rd.rewind = 1'b0;
  assign line.head_slot = '0;
  assign line.release_valid = 1'b0;
  assign line.release_line = '0;
  assign line.release_slot = '0;
  assign line.refetch_valid = 1'b0;
  assign line.refetch_slot = '0;
  assign line.refetch_line_va = '0;
  assign pass_out.valid = 1'b0;
  assign pass_out.data = '0;
  assign fault_out.valid = 1'b0;
  assign fault_out.data = '0;
  assign err_event = '0;
endmodule
