// Placeholder until the unit lands
module abt_filter
  import abt_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    abt_stream_if.sink   pass_in,
    abt_stream_if.source result_out,
    abt_dsc_side_if.filter side
);
  assign pass_in.ready = 1'b0;
  assign result_out.valid = 1'b0;
  assign result_out.data = '0;
  assign side.unpin_valid = 1'b0;
  assign side.unpin_desc_entry = '0;
  assign side.unpin_samp_entry = '0;
endmodule
