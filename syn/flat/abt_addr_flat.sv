// Flat-port shell of abt_addr for synthesis on its own
module abt_addr_flat
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic quad_in_valid,
    input quad_lod_t quad_in_data,
    output logic quad_in_ready,
    output logic sub_out_valid,
    output subpass_t sub_out_data,
    input logic sub_out_ready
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

  assign quad_in.valid = quad_in_valid;
  assign quad_in.data  = quad_in_data;
  assign quad_in_ready = quad_in.ready;
  assign sub_out_valid = sub_out.valid;
  assign sub_out_data  = sub_out.data;
  assign sub_out.ready = sub_out_ready;

  abt_addr u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in(quad_in),
      .sub_out(sub_out)
  );
endmodule
