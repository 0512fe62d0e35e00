// Placeholder until the unit lands
module abt_decode
  import abt_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    abt_stream_if.sink   pass_in,
    abt_stream_if.source pass_out
);
  assign pass_in.ready = 1'b0;
  assign pass_out.valid = 1'b0;
  assign pass_out.data = '0;
endmodule
