// Flat-port shell of abt_addr, for synthesis on its own and as the unit bench top
module abt_addr_flat
  import abt_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      quad_valid,
    output logic      quad_ready,
    input  quad_lod_t quad_data,
    output logic      sub_valid,
    input  logic      sub_ready,
    output subpass_t  sub_data
);
  abt_stream_if #(
      .payload_t(quad_lod_t)
  ) quad_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(subpass_t)
  ) sub_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign quad_in.valid = quad_valid;
  assign quad_in.data  = quad_data;
  assign quad_ready    = quad_in.ready;
  assign sub_valid     = sub_out.valid;
  assign sub_data      = sub_out.data;
  assign sub_out.ready = sub_ready;

  abt_addr u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in(quad_in),
      .sub_out(sub_out)
  );
endmodule
