// FP32 multiply in two stages, RNE with flush to zero
module abt_filter_fmul
  import abt_filter_fp_pkg::*;
(
    input  logic        clk,
    input  logic        enable,
    input  logic [31:0] a,
    input  logic [31:0] b,
    output logic [31:0] product
);
  mul_part_t part;

  always_ff @(posedge clk) begin
    if (enable) begin
      part <= fmul_start(a, b);
      product <= fmul_finish(part);
    end
  end
endmodule
