// Footprint FIFO read side: read ahead, retire in order, rewind to the oldest unretired entry
interface abt_fpfifo_if
  import abt_pkg::*;
(
    // Unused inside; kept so that every interface is instantiated alike
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  // Entry at the read pointer, with its payload check result
  logic      rd_valid;
  fp_entry_t rd_entry;
  logic      rd_payload_bad;
  // One copy of a side word was uncorrectable and the other copy was used
  logic      rd_side_repaired;
  logic      rd_advance;

  // Oldest read entry leaves the FIFO and frees its place
  logic      retire;

  // Read pointer goes back to the oldest unretired entry
  logic      rewind;

  modport fifo(
      output rd_valid,
      output rd_entry,
      output rd_payload_bad,
      output rd_side_repaired,
      input rd_advance,
      input retire,
      input rewind
  );
  modport data(
      input rd_valid,
      input rd_entry,
      input rd_payload_bad,
      input rd_side_repaired,
      output rd_advance,
      output retire,
      output rewind
  );
  modport monitor(
      input rd_valid,
      input rd_entry,
      input rd_payload_bad,
      input rd_side_repaired,
      input rd_advance,
      input retire,
      input rewind
  );
endinterface
