// Line life cycle between the tag stage, the miss table and the data store
interface abt_line_if
  import abt_pkg::*;
(
    // Unused inside; kept so that every interface is instantiated alike
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  // Allocation of a fill by the tag stage; the slot is PENDING from this cycle
  logic                                          alloc_valid;
  logic                                          alloc_ready;
  logic        [    SLOT_W-1:0]                  alloc_slot;
  logic        [ LINE_VA_W-1:0]                  alloc_line_va;
  // At least two fill entries free, so an allocation sent next cycle is taken even if
  // one is taken now
  logic                                          alloc_spare;

  // No fill, refetch or close entry is allocated and no held update waits. It leaves the
  // miss table from a register that already counts an allocation or refetch taken in the
  // cycle before, so it is low in the cycle after either is taken.
  logic                                          miss_idle;

  // State update from the miss table (READY, ERROR, or PENDING for a refetch). It leaves
  // the miss table from a register with one copy per tag bank, and only the copy of the
  // slot's bank is valid; the slot is {bank, update_index}.
  logic        [ TAG_BANKS-1:0]                  update_valid;
  logic        [ TAG_BANKS-1:0][TAG_INDEX_W-1:0] update_index;
  line_state_e [ TAG_BANKS-1:0]                  update_state;
  logic        [ TAG_BANKS-1:0]                  update_xlate;
  // ERROR because the miss entry was uncorrectable, so its quads return DATA_ERROR
  logic        [ TAG_BANKS-1:0]                  update_data_error;

  // Head check: the data store reads the state of the head entry's lines
  logic        [ TAG_BANKS-1:0][     SLOT_W-1:0] head_slot;
  line_state_e [ TAG_BANKS-1:0]                  head_state;
  logic        [ TAG_BANKS-1:0]                  head_state_bad;
  logic        [ TAG_BANKS-1:0]                  head_xlate;
  logic        [ TAG_BANKS-1:0][  LINE_VA_W-1:0] head_line_va;
  logic        [ TAG_BANKS-1:0]                  head_data_error;
  logic        [ TAG_BANKS-1:0]                  head_tag_bad;

  // Reference release when the data store retires an entry
  logic                                          release_valid;
  logic        [ TAG_BANKS-1:0]                  release_line;
  logic        [ TAG_BANKS-1:0][     SLOT_W-1:0] release_slot;

  // Refetch of one slot after a double-bit error or a bad state
  logic                                          refetch_valid;
  logic                                          refetch_ready;
  logic        [    SLOT_W-1:0]                  refetch_slot;
  logic        [ LINE_VA_W-1:0]                  refetch_line_va;
  // The line VA came from a tag with bad parity and must not be translated
  logic                                          refetch_va_bad;

  // Fill data, one 64-byte beat at a time
  logic                                          fill_valid;
  logic        [    SLOT_W-1:0]                  fill_slot;
  logic                                          fill_half;
  logic        [AXI_DATA_W-1:0]                  fill_data;

  modport tag(
      output alloc_valid,
      output alloc_slot,
      output alloc_line_va,
      input alloc_ready,
      input alloc_spare,
      input miss_idle,
      input update_valid,
      input update_index,
      input update_state,
      input update_xlate,
      input update_data_error,
      input head_slot,
      output head_state,
      output head_state_bad,
      output head_xlate,
      output head_line_va,
      output head_data_error,
      output head_tag_bad,
      input release_valid,
      input release_line,
      input release_slot
  );
  modport miss(
      input alloc_valid,
      input alloc_slot,
      input alloc_line_va,
      output alloc_ready,
      output alloc_spare,
      output miss_idle,
      output update_valid,
      output update_index,
      output update_state,
      output update_xlate,
      output update_data_error,
      input refetch_valid,
      input refetch_slot,
      input refetch_line_va,
      output refetch_ready,
      input refetch_va_bad,
      output fill_valid,
      output fill_slot,
      output fill_half,
      output fill_data
  );
  modport data(
      input update_valid,
      input update_index,
      input update_state,
      input update_data_error,
      output head_slot,
      input head_state,
      input head_state_bad,
      input head_xlate,
      input head_line_va,
      input head_data_error,
      input head_tag_bad,
      output release_valid,
      output release_line,
      output release_slot,
      output refetch_valid,
      output refetch_slot,
      output refetch_line_va,
      input refetch_ready,
      output refetch_va_bad,
      input fill_valid,
      input fill_slot,
      input fill_half,
      input fill_data
  );
  modport monitor(
      input alloc_valid,
      input alloc_slot,
      input alloc_line_va,
      input alloc_ready,
      input alloc_spare,
      input miss_idle,
      input update_valid,
      input update_index,
      input update_state,
      input update_xlate,
      input update_data_error,
      input head_slot,
      input head_state,
      input head_state_bad,
      input head_xlate,
      input head_data_error,
      input head_tag_bad,
      input release_valid,
      input release_line,
      input release_slot,
      input refetch_valid,
      input refetch_slot,
      input refetch_ready,
      input refetch_va_bad,
      input fill_valid,
      input fill_slot,
      input fill_half
  );
endinterface
