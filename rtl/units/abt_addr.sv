// Placeholder until the unit lands
module abt_addr
  import abt_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    abt_stream_if.sink   quad_in,
    abt_stream_if.source sub_out
);
  assign quad_in.ready = 1'b0;
  assign sub_out.valid = 1'b0;
  assign sub_out.data = '0;
endmodule
