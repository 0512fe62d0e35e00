// Unit bench top: cube front followed by LOD, with flat ports for cocotb
module abt_lod_tb
  import abt_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    output logic       in_ready,
    input  quad_dsc_t  in_data,
    output logic       face_valid,
    output logic       face_ready,
    output quad_face_t face_data,
    output logic       out_valid,
    input  logic       out_ready,
    output quad_lod_t  out_data
);
  abt_stream_if #(.payload_t(quad_dsc_t)) dsc_to_cube (.clk(clk), .rst_n(rst_n));
  abt_stream_if #(.payload_t(quad_face_t)) cube_to_lod (.clk(clk), .rst_n(rst_n));
  abt_stream_if #(.payload_t(quad_lod_t)) lod_to_addr (.clk(clk), .rst_n(rst_n));

  assign dsc_to_cube.valid = in_valid;
  assign dsc_to_cube.data = in_data;
  assign in_ready = dsc_to_cube.ready;

  assign face_valid = cube_to_lod.valid;
  assign face_ready = cube_to_lod.ready;
  assign face_data = cube_to_lod.data;

  assign out_valid = lod_to_addr.valid;
  assign out_data = lod_to_addr.data;
  assign lod_to_addr.ready = out_ready;

  abt_cube u_cube (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in(dsc_to_cube),
      .quad_out(cube_to_lod)
  );

  abt_lod u_lod (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in(cube_to_lod),
      .quad_out(lod_to_addr)
  );
endmodule
