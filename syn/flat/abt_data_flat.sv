// Flat-port shell of abt_data for synthesis on its own
module abt_data_flat
  import abt_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          rd_valid,
    input  fp_entry_t                                     rd_entry,
    input  logic                                          rd_payload_bad,
    input  logic                                          rd_side_repaired,
    output logic                                          rd_advance,
    output logic                                          retire,
    output logic                                          rewind,
    output logic        [ TAG_BANKS-1:0][     SLOT_W-1:0] head_slot,
    input  line_state_e [ TAG_BANKS-1:0]                  head_state,
    input  logic        [ TAG_BANKS-1:0]                  head_state_bad,
    input  logic        [ TAG_BANKS-1:0]                  head_xlate,
    input  logic        [ TAG_BANKS-1:0][  LINE_VA_W-1:0] head_line_va,
    input  logic        [ TAG_BANKS-1:0]                  head_data_error,
    input  logic        [ TAG_BANKS-1:0]                  head_tag_bad,
    input  logic        [ TAG_BANKS-1:0]                  update_valid,
    input  logic        [ TAG_BANKS-1:0][TAG_INDEX_W-1:0] update_index,
    input  line_state_e [ TAG_BANKS-1:0]                  update_state,
    input  logic        [ TAG_BANKS-1:0]                  update_data_error,
    output logic                                          release_valid,
    output logic        [ TAG_BANKS-1:0]                  release_line,
    output logic        [ TAG_BANKS-1:0][     SLOT_W-1:0] release_slot,
    output logic                                          refetch_valid,
    output logic        [    SLOT_W-1:0]                  refetch_slot,
    output logic        [ LINE_VA_W-1:0]                  refetch_line_va,
    input  logic                                          refetch_ready,
    output logic                                          refetch_va_bad,
    input  logic                                          fill_valid,
    input  logic        [    SLOT_W-1:0]                  fill_slot,
    input  logic                                          fill_half,
    input  logic        [AXI_DATA_W-1:0]                  fill_data,
    output logic                                          pass_out_valid,
    output pass_raw_t                                     pass_out_data,
    input  logic                                          pass_out_ready,
    output logic                                          fault_out_valid,
    output fault_rec_t                                    fault_out_data,
    input  logic                                          fault_out_ready,
    output err_count_t                                    err_event
);
  abt_fpfifo_if rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_line_if line (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(pass_raw_t)
  ) pass_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fault_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign rd.rd_valid = rd_valid;
  assign rd.rd_entry = rd_entry;
  assign rd.rd_payload_bad = rd_payload_bad;
  assign rd.rd_side_repaired = rd_side_repaired;
  assign rd_advance = rd.rd_advance;
  assign retire = rd.retire;
  assign rewind = rd.rewind;

  assign head_slot = line.head_slot;
  assign line.head_state = head_state;
  assign line.head_state_bad = head_state_bad;
  assign line.head_xlate = head_xlate;
  assign line.head_line_va = head_line_va;
  assign line.head_data_error = head_data_error;
  assign line.head_tag_bad = head_tag_bad;
  assign line.update_valid = update_valid;
  assign line.update_index = update_index;
  assign line.update_state = update_state;
  assign line.update_data_error = update_data_error;
  assign release_valid = line.release_valid;
  assign release_line = line.release_line;
  assign release_slot = line.release_slot;
  assign refetch_valid = line.refetch_valid;
  assign refetch_slot = line.refetch_slot;
  assign refetch_line_va = line.refetch_line_va;
  assign line.refetch_ready = refetch_ready;
  assign refetch_va_bad = line.refetch_va_bad;
  assign line.fill_valid = fill_valid;
  assign line.fill_slot = fill_slot;
  assign line.fill_half = fill_half;
  assign line.fill_data = fill_data;

  assign pass_out_valid = pass_out.valid;
  assign pass_out_data = pass_out.data;
  assign pass_out.ready = pass_out_ready;
  assign fault_out_valid = fault_out.valid;
  assign fault_out_data = fault_out.data;
  assign fault_out.ready = fault_out_ready;

  abt_data u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd),
      .line(line),
      .pass_out(pass_out),
      .fault_out(fault_out),
      .err_event(err_event)
  );
endmodule
