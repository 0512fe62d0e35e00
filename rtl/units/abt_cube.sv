// Placeholder until the unit lands
module abt_cube
  import abt_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    abt_stream_if.sink   quad_in,
    abt_stream_if.source quad_out
);
  assign quad_in.ready = 1'b0;
  assign quad_out.valid = 1'b0;
  assign quad_out.data = '0;
endmodule
