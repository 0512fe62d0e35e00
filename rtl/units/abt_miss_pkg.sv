// Widths, entry fields and their SECDED packing shared by the parts of the miss table
package abt_miss_pkg;
  import abt_pkg::*;

  localparam int unsigned ENTRY_W = $clog2(FILL_ENTRIES);
  localparam int unsigned REQUESTER_W = 8;
  localparam int unsigned PAGE_OFS_W = 12;
  localparam int unsigned PAGE_LINE_W = PAGE_OFS_W - LINE_OFS_W;
  localparam int unsigned ECC_DATA_W = 64;
  localparam int unsigned ECC_CHECK_W = ECC_WORD_W - ECC_DATA_W;

  // Slot and line-in-page of an entry, kept in flops beside its check bits. The slot is also
  // in the entry's RAM word, so a line can still be closed when one copy cannot be corrected
  typedef struct packed {
    logic [PAGE_LINE_W-1:0] page_line;
    logic [SLOT_W-1:0]      slot;
  } entry_ref_t;

  localparam int unsigned REF_W = $bits(entry_ref_t);
  localparam int unsigned STORED_REF_W = ECC_CHECK_W + REF_W;

  typedef logic [STORED_REF_W-1:0] stored_ref_t;

  // Reference words held in flops keep only their check and data bits; the zero padding is
  // put back for the decoder
  function automatic logic [ECC_WORD_W-1:0] ref_code(input stored_ref_t stored);
    return {stored[STORED_REF_W-1:REF_W], (ECC_DATA_W - REF_W)'(0), stored[REF_W-1:0]};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stored_ref_t ref_store(input logic [ECC_WORD_W-1:0] code);
    return {code[ECC_WORD_W-1:ECC_DATA_W], code[REF_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
endpackage
