// Descriptor and sampler prefetch hints from the front end to the descriptor cache
interface abt_prefetch_if
  import abt_pkg::*;
(
    // Unused inside; kept so that every interface is instantiated alike
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  // One accepted beat with an active lane of a warp that is not cancelled
  logic                    valid;
  logic [DESC_INDEX_W-1:0] desc_index;
  logic [SAMP_INDEX_W-1:0] samp_index;

  modport fe(output valid, output desc_index, output samp_index);
  modport dsc(input valid, input desc_index, input samp_index);
  modport monitor(input valid, input desc_index, input samp_index);
endinterface
