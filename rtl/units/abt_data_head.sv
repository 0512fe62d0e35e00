// Head check and bank issue of the data store. The entry at the footprint FIFO read pointer
// goes ahead once each of its lines is READY or ERROR, or has a bad state that will end in a
// refetch. It then reads one row in every data bank that one of its texels uses, the row of
// the line that texel belongs to. A line state update still in the miss table's output
// register is newer than the tag state, so it decides for its line: READY is taken a cycle
// early, and any other state waits until the tag stage shows it.
module abt_data_head
  import abt_pkg::*;
  import abt_data_pkg::*;
(
    // FIFO head
    input logic      rd_valid,
    input fp_entry_t rd_entry,
    input logic      rd_payload_bad,
    input logic      rd_side_repaired,

    // State of the head's lines
    input line_state_e [TAG_BANKS-1:0]                head_state,
    input logic        [TAG_BANKS-1:0]                head_state_bad,
    input logic        [TAG_BANKS-1:0]                head_xlate,
    input logic        [TAG_BANKS-1:0][LINE_VA_W-1:0] head_line_va,
    input logic        [TAG_BANKS-1:0]                head_data_error,
    input logic        [TAG_BANKS-1:0]                head_tag_bad,

    // Line state updates in flight, one per tag bank
    input logic        [TAG_BANKS-1:0]                  update_valid,
    input logic        [TAG_BANKS-1:0][TAG_INDEX_W-1:0] update_index,
    input line_state_e [TAG_BANKS-1:0]                  update_state,

    // Issue
    input  logic                               read_free,
    input  logic                               hold,
    output head_t                              head,
    output logic  [ TAG_BANKS-1:0]             line_done,
    output logic                               issue,
    output logic  [DATA_BANKS-1:0]             read_enable,
    output logic  [DATA_BANKS-1:0][SLOT_W-1:0] read_row
);
  texel_ref_t [TEXELS_PER_PASS-1:0] texel;
  logic       [      TAG_BANKS-1:0] line_ready;
  logic       [      TAG_BANKS-1:0] in_flight;
  logic       [     DATA_BANKS-1:0] bank_used;
  logic                             head_ready;

  assign texel = rd_entry.payload.texel;

  always_comb begin
    head.entry = rd_entry;
    head.payload_bad = rd_payload_bad;
    head.side_repaired = rd_side_repaired;

    // Line states. Line i of an entry sits in tag bank i, so only that bank's update can be
    // for it. The update rewrites the state and its parity, so a bad stored state under a
    // READY update is not a failure.
    for (int index = 0; index < TAG_BANKS; index++) begin
      automatic logic used = rd_entry.side.line_valid[index];
      in_flight[index] = update_valid[index]
                         && update_index[index] == rd_entry.side.line_slot[index][TAG_INDEX_W-1:0];
      head.line_bad[index] = used && !in_flight[index] && head_state_bad[index];
      line_ready[index] = used && (in_flight[index] ? update_state[index] == LINE_READY
                                   : !head_state_bad[index] && head_state[index] == LINE_READY);
      head.line_error[index] = used && !in_flight[index] && !head_state_bad[index]
                               && head_state[index] == LINE_ERROR;
      head.line_xlate[index] = head_xlate[index];
      head.line_data_error[index] = head_data_error[index];
      head.line_tag_bad[index] = used && head_tag_bad[index];
      head.line_va[index] = head_line_va[index];
      line_done[index] = !used || head.line_bad[index] || line_ready[index]
                         || head.line_error[index];
    end

    // Border and cube corner texels have no line and read no bank
    bank_used = '0;
    head.bank_line = '0;
    for (int index = TEXELS_PER_PASS - 1; index >= 0; index--) begin
      if (texel[index].valid && !texel[index].border && !texel[index].corner) begin
        bank_used[texel[index].bank] = 1'b1;
        head.bank_line[texel[index].bank] = texel[index].line;
      end
    end

    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      read_row[bank] = rd_entry.side.line_slot[head.bank_line[bank]];
      head.bank_read[bank] = bank_used[bank] && !rd_payload_bad && line_ready[head.bank_line[bank]];
    end
  end

  // A payload that cannot be read does not wait for its lines
  assign head_ready = rd_valid && (rd_payload_bad || &line_done);
  assign issue = head_ready && !hold && read_free;
  assign read_enable = issue ? head.bank_read : '0;
endmodule
