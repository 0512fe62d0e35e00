// One BC7 texel per clock, decoded from its whole block.
module abt_decode_bc7
  import abt_pkg::*;
(
    input  logic                     clk,
    input  logic [  BPTC_STAGES-1:0] enable,
    input  logic [      BLOCK_W-1:0] block,
    input  logic [BLOCK_TEXEL_W-1:0] texel,
    output logic [             31:0] rgba
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused = ^{clk, enable, block, texel};
  assign rgba   = '0;

endmodule
