// Flat-port shell of abt_lod for synthesis on its own
module abt_lod_flat
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic quad_in_valid,
    input quad_face_t quad_in_data,
    output logic quad_in_ready,
    output logic quad_out_valid,
    output quad_lod_t quad_out_data,
    input logic quad_out_ready
);
  abt_stream_if #(
      .payload_t(quad_face_t)
  ) quad_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(quad_lod_t)
  ) quad_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign quad_in.valid  = quad_in_valid;
  assign quad_in.data   = quad_in_data;
  assign quad_in_ready  = quad_in.ready;
  assign quad_out_valid = quad_out.valid;
  assign quad_out_data  = quad_out.data;
  assign quad_out.ready = quad_out_ready;

  abt_lod u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in(quad_in),
      .quad_out(quad_out)
  );
endmodule
