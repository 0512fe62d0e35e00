// Flat-port shell of abt_fpfifo for synthesis on its own
module abt_fpfifo_flat
  import abt_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      entry_in_valid,
    input  fp_entry_t entry_in_data,
    output logic      entry_in_ready,
    output logic      rd_valid,
    output fp_entry_t rd_entry,
    output logic      rd_payload_bad,
    output logic      rd_side_repaired,
    input  logic      rd_advance,
    input  logic      retire,
    input  logic      rewind,
    output logic      empty
);
  abt_stream_if #(
      .payload_t(fp_entry_t)
  ) entry_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_fpfifo_if rd (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign entry_in.valid = entry_in_valid;
  assign entry_in.data = entry_in_data;
  assign entry_in_ready = entry_in.ready;

  assign rd_valid = rd.rd_valid;
  assign rd_entry = rd.rd_entry;
  assign rd_payload_bad = rd.rd_payload_bad;
  assign rd_side_repaired = rd.rd_side_repaired;
  assign rd.rd_advance = rd_advance;
  assign rd.retire = retire;
  assign rd.rewind = rewind;

  abt_fpfifo u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .entry_in(entry_in),
      .rd(rd),
      .empty(empty)
  );
endmodule
