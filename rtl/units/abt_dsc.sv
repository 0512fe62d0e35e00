// Placeholder until the unit lands
module abt_dsc
  import abt_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    abt_stream_if.sink             quad_in,
    abt_stream_if.source           quad_out,
    abt_axi_rd_if.client           axi,
    abt_dsc_side_if.dsc            side,
    abt_ctrl_if.unit               ctrl,
    abt_stream_if.source           fault_out,
    output logic [ERR_COUNTERS-1:0] err_event
);
  assign quad_in.ready = 1'b0;
  assign quad_out.valid = 1'b0;
  assign quad_out.data = '0;
  assign axi.ar_valid = 1'b0;
  assign axi.ar_id = '0;
  assign axi.ar_addr = '0;
  assign axi.ar_len = '0;
  assign side.border_valid = 1'b0;
  assign side.border_entry = '0;
  assign side.border_color = '0;
  assign fault_out.valid = 1'b0;
  assign fault_out.data = '0;
  assign err_event = '0;
endmodule
