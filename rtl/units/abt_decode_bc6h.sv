// One BC6H texel per clock, decoded from its whole block.
module abt_decode_bc6h
  import abt_pkg::*;
(
    input  logic                     clk,
    input  logic [  BPTC_STAGES-1:0] enable,
    input  logic [      BLOCK_W-1:0] block,
    input  logic [BLOCK_TEXEL_W-1:0] texel,
    input  logic                     is_signed,
    output logic [   3*FP16_W-1:0] rgb
);

endmodule
