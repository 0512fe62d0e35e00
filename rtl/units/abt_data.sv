// Data store side of the texel cache. The entry at the footprint FIFO read pointer waits until
// each of its lines is READY or ERROR, or has a READY update on its way to the tag stage, then
// reads one row per data bank. The rows are corrected a cycle later, and the entry retires and
// releases its lines only once its rows passed the check. A double-bit error or a bad line
// state rewinds the FIFO to the failing entry and refetches the line, and the sub-passes of a
// pass are gathered into one pass for decode.
module abt_data
  import abt_pkg::*;
  import abt_data_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
           abt_fpfifo_if.data   rd,
           abt_line_if.data     line,
           abt_stream_if.source pass_out,
           abt_stream_if.source fault_out,
    output err_count_t          err_event
);
  // Head check and bank issue
  head_t                                            head;
  // Head texels, line progress and check stage state are read by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  texel_ref_t [TEXELS_PER_PASS-1:0]                 head_texel;
  logic       [      TAG_BANKS-1:0]                 head_line_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             issue;
  logic                                             read_free;
  logic                                             refetch_wait;
  logic       [     DATA_BANKS-1:0]                 read_enable;
  logic       [     DATA_BANKS-1:0][    SLOT_W-1:0] read_row;

  // Bank rows
  logic       [     DATA_BANKS-1:0][BANK_ROW_W-1:0] store_data;
  logic       [     DATA_BANKS-1:0][           1:0] store_single;
  logic       [     DATA_BANKS-1:0][           1:0] store_double;

  // Check stage
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                             check_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  head_t                                            check;
  logic       [     DATA_BANKS-1:0][BANK_ROW_W-1:0] check_data;
  action_e                                          action;
  logic       [     TAG_BANK_W-1:0]                 fail_line;
  logic                                             end_of_quad;
  logic                                             quad_error;
  logic                                             need_out;
  logic                                             need_fault;
  logic                                             check_go;
  logic                                             check_retire;
  logic                                             check_rewind;
  logic                                             watch_valid;

  // Pass assembly
  logic                                             out_free;
  logic                                             fault_free;
  logic                                             data_record;
  logic                                             lost_record;

  assign line.head_slot = rd.rd_entry.side.line_slot;
  assign head_texel = rd.rd_entry.payload.texel;

  abt_data_head u_head (
      .rd_valid(rd.rd_valid),
      .rd_entry(rd.rd_entry),
      .rd_payload_bad(rd.rd_payload_bad),
      .rd_side_repaired(rd.rd_side_repaired),
      .head_state(line.head_state),
      .head_state_bad(line.head_state_bad),
      .head_xlate(line.head_xlate),
      .head_line_va(line.head_line_va),
      .head_data_error(line.head_data_error),
      .head_tag_bad(line.head_tag_bad),
      .update_valid(line.update_valid),
      .update_index(line.update_index),
      .update_state(line.update_state),
      .read_free(read_free),
      .hold(refetch_wait || check_rewind),
      .head(head),
      .line_done(head_line_done),
      .issue(issue),
      .read_enable(read_enable),
      .read_row(read_row)
  );

  assign rd.rd_advance = issue;

  abt_data_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .fill_valid(line.fill_valid),
      .fill_slot(line.fill_slot),
      .fill_half(line.fill_half),
      .fill_data(line.fill_data),
      .read_enable(read_enable),
      .read_row(read_row),
      .row_data(store_data),
      .row_single(store_single),
      .row_double(store_double)
  );

  abt_data_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue),
      .head(head),
      .read_free(read_free),
      .row_data(store_data),
      .row_single(store_single),
      .row_double(store_double),
      .rd_valid(rd.rd_valid),
      .head_line_valid(rd.rd_entry.side.line_valid),
      .head_slot(rd.rd_entry.side.line_slot),
      .head_state(line.head_state),
      .head_state_bad(line.head_state_bad),
      .update_valid(line.update_valid),
      .update_index(line.update_index),
      .update_state(line.update_state),
      .update_data_error(line.update_data_error),
      .check_valid(check_valid),
      .check(check),
      .check_data(check_data),
      .action(action),
      .fail_line(fail_line),
      .end_of_quad(end_of_quad),
      .quad_error(quad_error),
      .out_free(out_free),
      .fault_free(fault_free),
      .data_record(data_record),
      .lost_record(lost_record),
      .need_out(need_out),
      .need_fault(need_fault),
      .check_go(check_go),
      .check_retire(check_retire),
      .check_rewind(check_rewind),
      .refetch_valid(line.refetch_valid),
      .refetch_ready(line.refetch_ready),
      .refetch_slot(line.refetch_slot),
      .refetch_line_va(line.refetch_line_va),
      .refetch_va_bad(line.refetch_va_bad),
      .watch_valid(watch_valid),
      .err_event(err_event)
  );

  assign refetch_wait = line.refetch_valid || watch_valid;

  // Retire and release
  assign rd.retire = check_retire;
  assign rd.rewind = check_rewind;

  assign line.release_valid = check_retire && |check.entry.side.line_valid;
  assign line.release_line = check.entry.side.line_valid;
  assign line.release_slot = check.entry.side.line_slot;

  abt_data_pass u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .check(check),
      .check_data(check_data),
      .action(action),
      .fail_line(fail_line),
      .end_of_quad(end_of_quad),
      .quad_error(quad_error),
      .check_go(check_go),
      .check_retire(check_retire),
      .need_out(need_out),
      .need_fault(need_fault),
      .out_free(out_free),
      .fault_free(fault_free),
      .data_record(data_record),
      .lost_record(lost_record),
      .pass_valid(pass_out.valid),
      .pass_ready(pass_out.ready),
      .pass_data(pass_out.data),
      .fault_valid(fault_out.valid),
      .fault_ready(fault_out.ready),
      .fault_data(fault_out.data)
  );
endmodule
