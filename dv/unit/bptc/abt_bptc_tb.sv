// BC7 and BC6H texel decoders side by side on one enable vector, for the unit testbench
module abt_bptc_tb
  import abt_pkg::*;
(
    input  logic                     clk,
    input  logic [  BPTC_STAGES-1:0] enable,
    input  logic [      BLOCK_W-1:0] block,
    input  logic [BLOCK_TEXEL_W-1:0] texel,
    input  logic                     is_signed,
    output logic [             31:0] rgba,
    output logic [     3*FP16_W-1:0] rgb
);
  abt_decode_bc7 u_bc7 (
      .clk(clk),
      .enable(enable),
      .block(block),
      .texel(texel),
      .rgba(rgba)
  );

  abt_decode_bc6h u_bc6h (
      .clk(clk),
      .enable(enable),
      .block(block),
      .texel(texel),
      .is_signed(is_signed),
      .rgb(rgb)
  );
endmodule
