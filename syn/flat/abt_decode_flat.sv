// Flat-port shell of abt_decode for synthesis on its own
module abt_decode_flat
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pass_in_valid,
    input pass_raw_t pass_in_data,
    output logic pass_in_ready,
    output logic pass_out_valid,
    output pass_texel_t pass_out_data,
    input logic pass_out_ready
);
  abt_stream_if #(
      .payload_t(pass_raw_t)
  ) pass_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(pass_texel_t)
  ) pass_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign pass_in.valid  = pass_in_valid;
  assign pass_in.data   = pass_in_data;
  assign pass_in_ready  = pass_in.ready;
  assign pass_out_valid = pass_out.valid;
  assign pass_out_data  = pass_out.data;
  assign pass_out.ready = pass_out_ready;

  abt_decode u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .pass_in(pass_in),
      .pass_out(pass_out)
  );
endmodule
