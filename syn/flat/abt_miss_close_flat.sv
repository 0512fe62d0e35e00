// Flat-port shell of abt_miss_close for synthesis and layout on its own
module abt_miss_close_flat
  import abt_pkg::*;
#(
    parameter  int unsigned ENTRIES = FILL_ENTRIES,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned INDEX_W = $clog2(ENTRIES + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic       [    ENTRIES:0] request,
    input  logic                       bus_close,
    input  logic       [  INDEX_W-1:0] bus_close_entry,
    output logic                       word_read,
    output logic       [  ENTRY_W-1:0] word_entry,
    output logic       [  INDEX_W-1:0] entry,
    input  logic                       kind_bus,
    input  logic                       kind_xlate,
    input  logic                       slot_good,
    input  logic       [   SLOT_W-1:0] slot_flops,
    input  logic                       word_good,
    input  logic       [   SLOT_W-1:0] word_slot,
    input  logic       [LINE_VA_W-1:0] word_va,
    output logic                       update_valid,
    input  logic                       update_ready,
    output logic       [   SLOT_W-1:0] update_slot,
    output logic                       update_xlate,
    output logic                       update_data_error,
    output logic                       fault_out_valid,
    output fault_rec_t                 fault_out_data,
    input  logic                       fault_out_ready,
    output logic                       done,
    output logic                       meta_error
);
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fault_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign fault_out_valid = fault_out.valid;
  assign fault_out_data  = fault_out.data;
  assign fault_out.ready = fault_out_ready;

  abt_miss_close #(
      .ENTRIES(ENTRIES)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .bus_close(bus_close),
      .bus_close_entry(bus_close_entry),
      .word_read(word_read),
      .word_entry(word_entry),
      .entry(entry),
      .kind_bus(kind_bus),
      .kind_xlate(kind_xlate),
      .slot_good(slot_good),
      .slot_flops(slot_flops),
      .word_good(word_good),
      .word_slot(word_slot),
      .word_va(word_va),
      .update_valid(update_valid),
      .update_ready(update_ready),
      .update_slot(update_slot),
      .update_xlate(update_xlate),
      .update_data_error(update_data_error),
      .fault_out(fault_out),
      .done(done),
      .meta_error(meta_error)
  );
endmodule
