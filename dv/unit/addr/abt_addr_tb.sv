// Flat-port wrapper around abt_addr for the unit bench
module abt_addr_tb
  import abt_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         quad_valid,
    output logic                         quad_ready,
    input  logic [$bits(quad_lod_t)-1:0] quad_data,
    output logic                         sub_valid,
    input  logic                         sub_ready,
    output logic [ $bits(subpass_t)-1:0] sub_data
);
  abt_stream_if #(
      .payload_t(quad_lod_t)
  ) quad_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(subpass_t)
  ) sub_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign quad_if.valid = quad_valid;
  assign quad_if.data = quad_lod_t'(quad_data);
  assign quad_ready = quad_if.ready;
  assign sub_valid = sub_if.valid;
  assign sub_data = sub_if.data;
  assign sub_if.ready = sub_ready;

  abt_addr u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in(quad_if),
      .sub_out(sub_if)
  );
endmodule
