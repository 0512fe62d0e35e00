// Unit bench top: cube front followed by LOD, each through its flat-port shell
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
  abt_cube_flat u_cube (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in_valid(in_valid),
      .quad_in_data(in_data),
      .quad_in_ready(in_ready),
      .quad_out_valid(face_valid),
      .quad_out_data(face_data),
      .quad_out_ready(face_ready)
  );

  abt_lod_flat u_lod (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in_valid(face_valid),
      .quad_in_data(face_data),
      .quad_in_ready(face_ready),
      .quad_out_valid(out_valid),
      .quad_out_data(out_data),
      .quad_out_ready(out_ready)
  );
endmodule
