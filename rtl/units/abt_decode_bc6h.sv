// One BC6H texel per clock, decoded from its whole block.
module abt_decode_bc6h
  import abt_pkg::*;
(
    input  logic                     clk,
    input  logic [  BPTC_STAGES-1:0] enable,
    input  logic [      BLOCK_W-1:0] block,
    input  logic [BLOCK_TEXEL_W-1:0] texel,
    input  logic                     is_signed,
    output logic [     3*FP16_W-1:0] rgb
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused = ^{clk, enable, block, texel, is_signed};
  assign rgb = '0;

endmodule
