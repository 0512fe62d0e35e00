// FP32 add in two stages, RNE with flush to zero
module abt_filter_fadd
  import abt_filter_fp_pkg::*;
(
    input  logic        clk,
    input  logic        enable,
    input  logic [31:0] a,
    input  logic [31:0] b,
    output logic [31:0] sum
);
  add_part_t part;

  always_ff @(posedge clk) begin
    if (enable) begin
      part <= fadd_start(a, b);
      sum  <= fadd_finish(part);
    end
  end
endmodule
