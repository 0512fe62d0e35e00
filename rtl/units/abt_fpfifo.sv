// Placeholder until the unit lands
module abt_fpfifo
  import abt_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    abt_stream_if.sink   entry_in,
    abt_fpfifo_if.fifo   rd
);
  assign entry_in.ready = 1'b0;
  assign rd.rd_valid = 1'b0;
  assign rd.rd_entry = '0;
  assign rd.rd_payload_bad = 1'b0;
endmodule
