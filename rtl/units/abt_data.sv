// Data store side of the texel cache. The entry at the footprint FIFO read
// pointer waits until each of its lines is READY or ERROR, then reads one row
// per data bank. The rows are corrected a cycle later, and the entry retires
// and releases its lines only once its rows passed the check. The sub-passes
// of a pass are gathered into one pass for decode.
// A double-bit error or a bad line state rewinds the FIFO to the failing entry
// and refetches the line, and the third failure of one entry, or an unreadable
// FIFO payload, ends its quad with a single pass. That pass says DATA_ERROR
// unless a line of the quad has a translation fault or bus error. A line whose tag
// has bad parity never lends its VA to a refetch or a fault record, and an ERROR
// line that would need it for its fault is refetched instead.
module abt_data
  import abt_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
           abt_fpfifo_if.data   rd,
           abt_line_if.data     line,
           abt_stream_if.source pass_out,
           abt_stream_if.source fault_out,
    output err_count_t          err_event
);
  localparam int unsigned RETRIES = 2;
  localparam int unsigned RETRY_W = 2;
  localparam int unsigned RANK_W = 5;
  localparam logic [RANK_W-1:0] RANK_UNUSED = RANK_W'(TEXELS_PER_PASS);
  localparam logic [RANK_W-1:0] RANK_NONE = '1;

  typedef struct packed {
    fp_entry_t                             entry;
    logic                                  payload_bad;
    logic                                  side_repaired;
    logic [TAG_BANKS-1:0]                  line_error;
    logic [TAG_BANKS-1:0]                  line_xlate;
    logic [TAG_BANKS-1:0]                  line_bad;
    logic [TAG_BANKS-1:0]                  line_data_error;
    logic [TAG_BANKS-1:0]                  line_tag_bad;
    logic [TAG_BANKS-1:0][LINE_VA_W-1:0]   line_va;
    logic [DATA_BANKS-1:0]                 bank_read;
    logic [DATA_BANKS-1:0][TAG_BANK_W-1:0] bank_line;
  } head_t;

  typedef enum logic [2:0] {
    ACT_PASS       = 3'd0,
    ACT_SKIP       = 3'd1,
    ACT_FIFO_ERROR = 3'd2,
    ACT_REFETCH    = 3'd3,
    ACT_DATA_ERROR = 3'd4
  } action_e;

  function automatic status_e merge_status(input status_e first, input status_e second);
    if (first == STATUS_XLATE_FAULT || second == STATUS_XLATE_FAULT) begin
      return STATUS_XLATE_FAULT;
    end
    if (first == STATUS_BUS_ERROR || second == STATUS_BUS_ERROR) begin
      return STATUS_BUS_ERROR;
    end
    if (first == STATUS_DATA_ERROR || second == STATUS_DATA_ERROR) begin
      return STATUS_DATA_ERROR;
    end
    if (first == STATUS_DESC_ERROR || second == STATUS_DESC_ERROR) begin
      return STATUS_DESC_ERROR;
    end
    return STATUS_OK;
  endfunction

  // Head check
  head_t                                            head;
  logic       [      TAG_BANKS-1:0]                 head_line_done;
  logic       [      TAG_BANKS-1:0]                 head_line_ready;
  texel_ref_t [TEXELS_PER_PASS-1:0]                 head_texel;
  logic                                             head_ready;
  logic       [     DATA_BANKS-1:0]                 bank_used;
  logic       [     DATA_BANKS-1:0][    SLOT_W-1:0] bank_row;
  logic                                             head_blocked;
  logic                                             issue;

  // Refetch and the wait for its PENDING state
  logic                                             refetch_valid_q;
  logic       [         SLOT_W-1:0]                 refetch_slot_q;
  logic       [      LINE_VA_W-1:0]                 refetch_va_q;
  logic                                             refetch_va_bad_q;
  logic                                             watch_valid_q;
  logic       [         SLOT_W-1:0]                 watch_slot_q;
  logic                                             watch_seen;

  // Read and check stages
  logic                                             read_valid_q;
  head_t                                            read_q;
  logic                                             read_move;
  logic                                             check_valid_q;
  head_t                                            check_q;
  logic       [     DATA_BANKS-1:0][BANK_ROW_W-1:0] store_data;
  logic       [     DATA_BANKS-1:0][           1:0] store_single;
  logic       [     DATA_BANKS-1:0][           1:0] store_double;
  logic       [     DATA_BANKS-1:0][BANK_ROW_W-1:0] check_data_q;
  logic       [     DATA_BANKS-1:0][           1:0] check_single_q;
  logic       [     DATA_BANKS-1:0][           1:0] check_double_q;

  // Entry decision
  action_e                                          action;
  logic                                             end_of_quad;
  logic       [     DATA_BANKS-1:0]                 bank_double;
  logic       [      TAG_BANKS-1:0]                 tag_refetch;
  logic                                             any_single;
  logic                                             fail;
  logic       [     TAG_BANK_W-1:0]                 fail_line;
  logic                                             need_out;
  logic                                             need_fault;
  logic                                             check_go;
  logic                                             check_retire;
  logic                                             check_rewind;
  logic       [        RETRY_W-1:0]                 retries_q;
  logic                                             quad_error_q;

  // Lines of the quad so far that decide its record
  logic                                             quad_data_q;
  logic       [           VA_W-1:0]                 quad_data_va_q;
  logic                                             quad_other_q;
  logic                                             entry_other;
  logic                                             entry_data;
  logic                                             pass_data;
  logic                                             data_record;
  logic       [           VA_W-1:0]                 data_record_va;

  // A quad whose data was lost still takes a translation fault or bus error from its lines
  logic                                             entry_xlate;
  logic       [           VA_W-1:0]                 entry_xlate_va;
  logic                                             entry_bus;
  logic                                             lost_xlate_q;
  logic       [           VA_W-1:0]                 lost_xlate_va_q;
  logic                                             lost_bus_q;
  logic       [           VA_W-1:0]                 lost_record_va_q;
  logic                                             lost_xlate;
  logic       [           VA_W-1:0]                 lost_xlate_va;
  logic                                             lost_bus;
  logic                                             lost_record;
  logic       [           VA_W-1:0]                 lost_record_va;

  // Pass assembly
  pass_raw_t                                        pass_q;
  logic       [         RANK_W-1:0]                 xlate_rank_q;
  logic       [         RANK_W-1:0]                 bus_rank_q;
  logic       [           VA_W-1:0]                 bus_va_q;
  pass_raw_t                                        pass_next;
  logic       [         RANK_W-1:0]                 xlate_rank_next;
  logic       [         RANK_W-1:0]                 bus_rank_next;
  logic       [           VA_W-1:0]                 bus_va_next;
  logic       [         RANK_W-1:0]                 data_rank_q;
  logic       [           VA_W-1:0]                 data_va_q;
  logic       [         RANK_W-1:0]                 data_rank_next;
  logic       [           VA_W-1:0]                 data_va_next;
  pass_raw_t                                        pass_emit;
  pass_raw_t                                        error_pass;

  // Outputs
  logic                                             out_valid_q;
  pass_raw_t                                        out_q;
  logic                                             out_free;
  logic                                             fault_valid_q;
  fault_rec_t                                       fault_q;
  logic                                             fault_free;
  fault_rec_t                                       fault_next;

  // Head entry and its lines
  assign line.head_slot = rd.rd_entry.side.line_slot;
  assign head_texel = rd.rd_entry.payload.texel;

  always_comb begin
    head.entry = rd.rd_entry;
    head.payload_bad = rd.rd_payload_bad;
    head.side_repaired = rd.rd_side_repaired;
    for (int index = 0; index < TAG_BANKS; index++) begin
      automatic logic used = rd.rd_entry.side.line_valid[index];
      head.line_bad[index] = used && line.head_state_bad[index];
      head_line_ready[index] = used && !line.head_state_bad[index]
                               && line.head_state[index] == LINE_READY;
      head.line_error[index] = used && !line.head_state_bad[index]
                               && line.head_state[index] == LINE_ERROR;
      head.line_xlate[index] = line.head_xlate[index];
      head.line_data_error[index] = line.head_data_error[index];
      head.line_tag_bad[index] = used && line.head_tag_bad[index];
      head.line_va[index] = line.head_line_va[index];
      head_line_done[index] = !used || head.line_bad[index] || head_line_ready[index]
                              || head.line_error[index];
    end

    // Border and cube corner texels have no line and read no bank
    bank_used = '0;
    head.bank_line = '0;
    for (int texel = TEXELS_PER_PASS - 1; texel >= 0; texel--) begin
      if (head_texel[texel].valid && !head_texel[texel].border && !head_texel[texel].corner) begin
        bank_used[head_texel[texel].bank] = 1'b1;
        head.bank_line[head_texel[texel].bank] = head_texel[texel].line;
      end
    end

    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      bank_row[bank] = rd.rd_entry.side.line_slot[head.bank_line[bank]];
      head.bank_read[bank] = bank_used[bank] && !rd.rd_payload_bad
                             && head_line_ready[head.bank_line[bank]];
    end
  end

  // A payload that cannot be read does not wait for its lines
  assign head_ready = rd.rd_valid && (rd.rd_payload_bad || &head_line_done);
  assign head_blocked = refetch_valid_q || watch_valid_q;
  assign read_move = read_valid_q && (!check_valid_q || check_retire);
  assign issue = head_ready && !head_blocked && !check_rewind && (!read_valid_q || read_move);

  assign rd.rd_advance = issue;

  // Data banks
  logic [DATA_BANKS-1:0] read_enable;

  assign read_enable = issue ? head.bank_read : '0;

  abt_data_store u_store (
      .clk(clk),
      .fill_valid(line.fill_valid),
      .fill_slot(line.fill_slot),
      .fill_half(line.fill_half),
      .fill_data(line.fill_data),
      .read_enable(read_enable),
      .read_row(bank_row),
      .row_data(store_data),
      .row_single(store_single),
      .row_double(store_double)
  );

  // Read stage: the RAM output holds while this stage waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (check_rewind) begin
      read_valid_q <= 1'b0;
    end else if (issue) begin
      read_valid_q <= 1'b1;
    end else if (read_move) begin
      read_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_q <= head;
    end
  end

  // Check stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else if (check_rewind) begin
      check_valid_q <= 1'b0;
    end else if (read_move) begin
      check_valid_q <= 1'b1;
    end else if (check_retire) begin
      check_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_move) begin
      check_q <= read_q;
      check_data_q <= store_data;
      check_single_q <= store_single;
      check_double_q <= store_double;
    end
  end

  // Entry decision
  always_comb begin
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      bank_double[bank] = check_q.bank_read[bank] && |check_double_q[bank];
    end
    any_single = 1'b0;
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      any_single = any_single || (check_q.bank_read[bank] && |check_single_q[bank]);
    end

    // An ERROR line whose fault needs the VA cannot use a bad tag
    tag_refetch = check_q.line_tag_bad & check_q.line_error & ~check_q.line_data_error;

    fail = |check_q.line_bad || |bank_double || |tag_refetch;
    fail_line = '0;
    for (int bank = DATA_BANKS - 1; bank >= 0; bank--) begin
      if (bank_double[bank]) begin
        fail_line = check_q.bank_line[bank];
      end
    end
    for (int index = TAG_BANKS - 1; index >= 0; index--) begin
      if (tag_refetch[index]) begin
        fail_line = TAG_BANK_W'(index);
      end
    end
    for (int index = TAG_BANKS - 1; index >= 0; index--) begin
      if (check_q.line_bad[index]) begin
        fail_line = TAG_BANK_W'(index);
      end
    end

    end_of_quad = check_q.entry.side.mark.last_pass && check_q.entry.side.mark.last_sub;

    if (quad_error_q) begin
      action = ACT_SKIP;
    end else if (check_q.payload_bad) begin
      action = ACT_FIFO_ERROR;
    end else if (fail && retries_q < RETRY_W'(RETRIES)) begin
      action = ACT_REFETCH;
    end else if (fail) begin
      action = ACT_DATA_ERROR;
    end else begin
      action = ACT_PASS;
    end

    need_out = (action == ACT_PASS) ? check_q.entry.side.mark.last_sub
                                    : (action != ACT_REFETCH && end_of_quad);
    need_fault = (action == ACT_PASS) ? (end_of_quad && data_record)
                                      : (action != ACT_REFETCH && end_of_quad && lost_record);
  end

  assign out_free = !out_valid_q || pass_out.ready;
  assign fault_free = !fault_valid_q || fault_out.ready;
  assign check_go = check_valid_q && !(need_out && !out_free) && !(need_fault && !fault_free);
  assign check_retire = check_go && action != ACT_REFETCH;
  assign check_rewind = check_go && action == ACT_REFETCH;

  assign rd.retire = check_retire;
  assign rd.rewind = check_rewind;

  assign line.release_valid = check_retire && |check_q.entry.side.line_valid;
  assign line.release_line = check_q.entry.side.line_valid;
  assign line.release_slot = check_q.entry.side.line_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retries_q <= '0;
      quad_error_q <= 1'b0;
    end else begin
      if (check_rewind) begin
        retries_q <= retries_q + 1'b1;
      end else if (check_retire) begin
        retries_q <= '0;
      end
      if (check_retire && (action == ACT_FIFO_ERROR || action == ACT_DATA_ERROR)) begin
        quad_error_q <= !end_of_quad;
      end else if (check_retire && end_of_quad) begin
        quad_error_q <= 1'b0;
      end
    end
  end

  // Refetch request. The miss table marks the slot PENDING some clocks after it
  // takes the request, so the head stays blocked until we have seen that mark, or
  // the data flag of a refetch that could not go out. Otherwise the rewound entry
  // could check the old row or the old ERROR state again.
  always_comb begin
    watch_seen = 1'b0;
    for (int index = 0; index < TAG_BANKS; index++) begin
      if (rd.rd_valid && rd.rd_entry.side.line_valid[index]
          && rd.rd_entry.side.line_slot[index] == watch_slot_q && !line.head_state_bad[index]
          && (line.head_state[index] == LINE_PENDING
              || (line.head_state[index] == LINE_ERROR && line.head_data_error[index]))) begin
        watch_seen = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refetch_valid_q <= 1'b0;
      watch_valid_q   <= 1'b0;
    end else begin
      if (check_rewind) begin
        refetch_valid_q <= 1'b1;
      end else if (line.refetch_ready) begin
        refetch_valid_q <= 1'b0;
      end
      if (refetch_valid_q && line.refetch_ready) begin
        watch_valid_q <= 1'b1;
      end else if (watch_seen) begin
        watch_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_rewind) begin
      refetch_slot_q <= check_q.entry.side.line_slot[fail_line];
      refetch_va_q <= check_q.line_va[fail_line];
      refetch_va_bad_q <= check_q.line_tag_bad[fail_line];
    end
    if (refetch_valid_q && line.refetch_ready) begin
      watch_slot_q <= refetch_slot_q;
    end
  end

  assign line.refetch_valid = refetch_valid_q;
  assign line.refetch_slot = refetch_slot_q;
  assign line.refetch_line_va = refetch_va_q;
  assign line.refetch_va_bad = refetch_va_bad_q;

  // Pass assembly
  always_comb begin
    logic [TAG_BANKS-1:0][RANK_W-1:0] line_rank;
    status_e status;

    pass_next = pass_q;
    xlate_rank_next = xlate_rank_q;
    bus_rank_next = bus_rank_q;
    bus_va_next = bus_va_q;
    data_rank_next = data_rank_q;
    data_va_next = data_va_q;
    status = pass_q.info.status;
    if (check_q.entry.side.mark.first_sub) begin
      pass_next = '0;
      pass_next.texel = check_q.entry.payload.texel;
      xlate_rank_next = RANK_NONE;
      bus_rank_next = RANK_NONE;
      bus_va_next = '0;
      data_rank_next = RANK_NONE;
      data_va_next = '0;
      status = STATUS_OK;
    end

    pass_next.mark = check_q.entry.side.mark;
    pass_next.mark.first_sub = 1'b1;
    pass_next.info = check_q.entry.payload.info;
    for (int texel = 0; texel < TEXELS_PER_PASS; texel++) begin
      if (check_q.entry.payload.texel[texel].valid) begin
        pass_next.texel[texel] = check_q.entry.payload.texel[texel];
        pass_next.raw[texel]   = check_data_q[check_q.entry.payload.texel[texel].bank];
      end
    end

    // First failing line of each kind in texel order
    for (int index = 0; index < TAG_BANKS; index++) begin
      line_rank[index] = RANK_UNUSED;
      for (int texel = TEXELS_PER_PASS - 1; texel >= 0; texel--) begin
        if (check_q.entry.payload.texel[texel].valid && !check_q.entry.payload.texel[texel].border
            && !check_q.entry.payload.texel[texel].corner
            && check_q.entry.payload.texel[texel].line == TAG_BANK_W'(index)) begin
          line_rank[index] = RANK_W'(texel);
        end
      end
    end
    status = merge_status(status, check_q.entry.payload.info.status);
    for (int index = 0; index < TAG_BANKS; index++) begin
      if (check_q.line_error[index]) begin
        if (check_q.line_xlate[index]) begin
          status = merge_status(status, STATUS_XLATE_FAULT);
          if (line_rank[index] < xlate_rank_next) begin
            xlate_rank_next = line_rank[index];
            pass_next.xlate_fault = 1'b1;
            pass_next.fault_va = {check_q.line_va[index], LINE_OFS_W'(0)};
          end
        end else if (check_q.line_data_error[index]) begin
          status = merge_status(status, STATUS_DATA_ERROR);
          if (line_rank[index] < data_rank_next) begin
            data_rank_next = line_rank[index];
            data_va_next = check_q.line_tag_bad[index] ? '0
                                                       : {check_q.line_va[index], LINE_OFS_W'(0)};
          end
        end else begin
          status = merge_status(status, STATUS_BUS_ERROR);
          if (line_rank[index] < bus_rank_next) begin
            bus_rank_next = line_rank[index];
            bus_va_next   = {check_q.line_va[index], LINE_OFS_W'(0)};
          end
        end
      end
    end
    pass_next.info.status = status;

    pass_emit = pass_next;
    if (!pass_next.xlate_fault) begin
      pass_emit.fault_va = bus_va_next;
    end
  end

  always_ff @(posedge clk) begin
    if (check_retire && action == ACT_PASS) begin
      pass_q <= pass_next;
      xlate_rank_q <= xlate_rank_next;
      bus_rank_q <= bus_rank_next;
      bus_va_q <= bus_va_next;
      data_rank_q <= data_rank_next;
      data_va_q <= data_va_next;
    end
  end

  // A line closed with the data flag gives its quad one DATA record, made when the quad's last
  // entry retires and only if no translation fault or bus error decides the quad's status. The
  // VA is the first such line in pass order and, within a pass, in texel order.
  always_comb begin
    entry_other = 1'b0;
    entry_data  = 1'b0;
    for (int index = 0; index < TAG_BANKS; index++) begin
      if (check_q.line_error[index]) begin
        if (check_q.line_xlate[index] || !check_q.line_data_error[index]) begin
          entry_other = 1'b1;
        end else begin
          entry_data = 1'b1;
        end
      end
    end

    // Kept off the rank compare, because the record request feeds the retire decision
    pass_data = entry_data || (!check_q.entry.side.mark.first_sub && data_rank_q != RANK_NONE);
    data_record = (quad_data_q || pass_data) && !quad_other_q && !entry_other;
    data_record_va = quad_data_q ? quad_data_va_q : data_va_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quad_data_q  <= 1'b0;
      quad_other_q <= 1'b0;
    end else if (check_retire) begin
      if (end_of_quad) begin
        quad_data_q  <= 1'b0;
        quad_other_q <= 1'b0;
      end else if (action == ACT_PASS) begin
        quad_other_q <= quad_other_q || entry_other;
        if (check_q.entry.side.mark.last_sub && pass_data) begin
          quad_data_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_retire && action == ACT_PASS && check_q.entry.side.mark.last_sub && !quad_data_q) begin
      quad_data_va_q <= data_va_next;
    end
  end

  // Lost quad. Passes already sent carry their own status, and the filter merges them. The lines
  // of the sub-passes before the failing one in its pass, of the failing one and of every entry
  // skipped after it decide the status of the single pass that ends the quad, and its DATA record
  // is made at the end of the quad, only when no translation fault or bus error decides.
  always_comb begin
    logic [TAG_BANKS-1:0][RANK_W-1:0] entry_rank;
    logic [   RANK_W-1:0]             entry_xlate_rank;

    // Texel order as in the pass assembly, line order when the payload is lost
    for (int index = 0; index < TAG_BANKS; index++) begin
      entry_rank[index] = RANK_UNUSED;
      for (int texel = TEXELS_PER_PASS - 1; texel >= 0; texel--) begin
        if (!check_q.payload_bad && check_q.entry.payload.texel[texel].valid
            && !check_q.entry.payload.texel[texel].border
            && !check_q.entry.payload.texel[texel].corner
            && check_q.entry.payload.texel[texel].line == TAG_BANK_W'(index)) begin
          entry_rank[index] = RANK_W'(texel);
        end
      end
    end

    entry_xlate = 1'b0;
    entry_xlate_va = '0;
    entry_xlate_rank = RANK_NONE;
    entry_bus = 1'b0;
    for (int index = 0; index < TAG_BANKS; index++) begin
      if (check_q.line_error[index] && check_q.line_xlate[index]) begin
        entry_xlate = 1'b1;
        if (entry_rank[index] < entry_xlate_rank) begin
          entry_xlate_rank = entry_rank[index];
          entry_xlate_va   = {check_q.line_va[index], LINE_OFS_W'(0)};
        end
      end
      if (check_q.line_error[index] && !check_q.line_xlate[index]
          && !check_q.line_data_error[index]) begin
        entry_bus = 1'b1;
      end
    end

    if (quad_error_q) begin
      lost_xlate = lost_xlate_q || entry_xlate;
      lost_xlate_va = lost_xlate_q ? lost_xlate_va_q : entry_xlate_va;
      lost_bus = lost_bus_q || entry_bus;
      lost_record_va = lost_record_va_q;
    end else begin
      // The failing entry, after the earlier sub-passes of its pass
      if (!check_q.entry.side.mark.first_sub && pass_q.xlate_fault) begin
        lost_xlate = 1'b1;
        lost_xlate_va = pass_q.fault_va;
      end else begin
        lost_xlate = entry_xlate;
        lost_xlate_va = entry_xlate_va;
      end
      lost_bus = entry_bus
                 || (!check_q.entry.side.mark.first_sub && pass_q.info.status == STATUS_BUS_ERROR);
      lost_record_va = (action == ACT_DATA_ERROR && !check_q.line_tag_bad[fail_line])
                       ? {check_q.line_va[fail_line], LINE_OFS_W'(0)} : '0;
    end
    lost_record = !lost_xlate && !lost_bus && !quad_other_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_xlate_q <= 1'b0;
      lost_bus_q   <= 1'b0;
    end else if (check_retire && action != ACT_PASS) begin
      lost_xlate_q <= lost_xlate && !end_of_quad;
      lost_bus_q   <= lost_bus && !end_of_quad;
    end
  end

  always_ff @(posedge clk) begin
    if (check_retire && action != ACT_PASS) begin
      lost_xlate_va_q  <= lost_xlate_va;
      lost_record_va_q <= lost_record_va;
    end
  end

  // The single result of a quad whose data was lost
  always_comb begin
    error_pass = '0;
    error_pass.mark.first_sub = 1'b1;
    error_pass.mark.last_sub = 1'b1;
    error_pass.mark.last_pass = 1'b1;
    error_pass.mark.null_pass = 1'b1;
    error_pass.info.id = check_q.entry.side.id;
    error_pass.info.desc_entry = check_q.entry.side.desc_entry;
    error_pass.info.samp_entry = check_q.entry.side.samp_entry;
    error_pass.info.status = lost_xlate ? STATUS_XLATE_FAULT
                                        : (lost_bus ? STATUS_BUS_ERROR : STATUS_DATA_ERROR);
    error_pass.xlate_fault = lost_xlate;
    error_pass.fault_va = lost_xlate ? lost_xlate_va : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (check_go && need_out) begin
      out_valid_q <= 1'b1;
    end else if (pass_out.ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (check_go && need_out) begin
      out_q <= (action == ACT_PASS) ? pass_emit : error_pass;
    end
  end

  assign pass_out.valid = out_valid_q;
  assign pass_out.data  = out_q;

  // Fault record for a lost quad
  always_comb begin
    fault_next = '0;
    fault_next.kind = FAULT_DATA;
    fault_next.id = check_q.entry.side.id;
    fault_next.status = STATUS_DATA_ERROR;
    fault_next.address = (action == ACT_PASS) ? data_record_va : lost_record_va;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
    end else if (check_go && need_fault) begin
      fault_valid_q <= 1'b1;
    end else if (fault_out.ready) begin
      fault_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (check_go && need_fault) begin
      fault_q <= fault_next;
    end
  end

  assign fault_out.valid = fault_valid_q;
  assign fault_out.data  = fault_q;

  // Events, counted per word or line and registered; the miss table counts refetches as
  // it starts them
  logic       check_fail;
  err_count_t err_next;

  assign check_fail = check_go && (action == ACT_REFETCH || action == ACT_DATA_ERROR);

  always_comb begin
    err_next = '0;
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      for (int word = 0; word < 2; word++) begin
        err_next[CNT_DATA_SBE] += EVENT_W'(check_retire && action == ACT_PASS
                                            && check_q.bank_read[bank]
                                            && check_single_q[bank][word]);
      end
    end
    for (int index = 0; index < TAG_BANKS; index++) begin
      err_next[CNT_STATE_PARITY] += EVENT_W'(check_fail && check_q.line_bad[index]);
    end
    err_next[CNT_DATA_DBE] = EVENT_W'(check_fail && |bank_double);
    err_next[CNT_TAG_PARITY] = EVENT_W'(check_fail && check_q.line_tag_bad[fail_line]);
    err_next[CNT_FIFO_DBE] = EVENT_W'(check_retire && check_q.payload_bad)
                              + EVENT_W'(check_retire && check_q.side_repaired);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_event <= '0;
    end else begin
      err_event <= err_next;
    end
  end
endmodule
