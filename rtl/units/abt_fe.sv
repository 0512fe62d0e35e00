// Request front end. Accepted beats go into the request RAM under a warp slot,
// and one quad per clock is issued from the oldest slot whose next beat has
// arrived and that is neither on hold nor behind an older slot with the same
// shader warp id. A slot and its request credit come back when the result of
// beat 7 has been returned.
module abt_fe
  import abt_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     req_valid,
    input  logic                [     WARP_ID_W-1:0] req_warp_id,
    input  logic                [        BEAT_W-1:0] req_beat,
    input  logic                [               3:0] req_op,
    input  logic                [  DESC_INDEX_W-1:0] req_desc_index,
    input  logic                [  SAMP_INDEX_W-1:0] req_samp_index,
    input  logic                [         LANES-1:0] req_lane_mask,
    input  logic                [  LANES*FP32_W-1:0] req_coord_s,
    input  logic                [  LANES*FP32_W-1:0] req_coord_t,
    input  logic                [  LANES*FP32_W-1:0] req_coord_r,
    input  logic                [  LANES*FP32_W-1:0] req_lod,
    input  logic                [LANES*6*FP32_W-1:0] req_grad,
    output logic                                     req_credit,
           abt_stream_if.source                      quad_out,
           abt_prefetch_if.fe                        prefetch,
           abt_warp_if.fe                            warp,
           abt_ctrl_if.fe                            ctrl,
           abt_stream_if.source                      fault_out,
    output logic                                     quiet,
    output err_count_t                               err_event,
    output perf_count_t                              perf_event
);

  localparam int unsigned COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned CREDIT_W = $clog2(WARP_SLOTS + 1);
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned FAULT_DEPTH = 2;
  localparam int unsigned FAULT_COUNT_W = $clog2(FAULT_DEPTH + 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);
  localparam int unsigned GRADIENTS = 6;

  // What the request RAM keeps of a beat
  typedef struct packed {
    logic [3:0]              op;
    logic [DESC_INDEX_W-1:0] desc_index;
    logic [SAMP_INDEX_W-1:0] samp_index;
    lane_req_t [LANES-1:0]   lane;
  } beat_data_t;

  localparam int unsigned BEAT_DATA_W = $bits(beat_data_t);

  // Per-slot state
  logic       [ WARP_SLOTS-1:0]                            slot_valid;
  logic       [ WARP_SLOTS-1:0]                            hold;
  logic       [ WARP_SLOTS-1:0]                            cancel;
  logic       [ WARP_SLOTS-1:0][   COUNT_W-1:0]            accepted;
  logic       [ WARP_SLOTS-1:0][   COUNT_W-1:0]            pointer;
  logic       [ WARP_SLOTS-1:0][   COUNT_W-1:0]            inflight;
  logic       [ WARP_SLOTS-1:0][ WARP_ID_W-1:0]            slot_warp_id;
  logic       [ WARP_SLOTS-1:0][     BEATS-1:0][LANES-1:0] slot_mask;

  // Row i holds the slots allocated before slot i, and of those the ones with
  // the same shader warp id; a retiring slot clears its column
  logic       [ WARP_SLOTS-1:0][WARP_SLOTS-1:0]            older;
  logic       [ WARP_SLOTS-1:0][WARP_SLOTS-1:0]            same_id;

  logic       [WARP_SLOT_W-1:0]                            arriving_slot;
  logic       [   CREDIT_W-1:0]                            credit_pending;

  // Beat acceptance
  beat_data_t                                              beat_data;
  logic                                                    first_beat;
  logic       [WARP_SLOT_W-1:0]                            free_slot;
  logic       [WARP_SLOT_W-1:0]                            write_slot;

  always_comb begin
    beat_data.op = req_op;
    beat_data.desc_index = req_desc_index;
    beat_data.samp_index = req_samp_index;
    for (int lane_index = 0; lane_index < LANES; lane_index++) begin
      beat_data.lane[lane_index].s   = req_coord_s[lane_index*FP32_W+:FP32_W];
      beat_data.lane[lane_index].t   = req_coord_t[lane_index*FP32_W+:FP32_W];
      beat_data.lane[lane_index].r   = req_coord_r[lane_index*FP32_W+:FP32_W];
      beat_data.lane[lane_index].lod = req_lod[lane_index*FP32_W+:FP32_W];
      for (int component = 0; component < GRADIENTS; component++) begin
        beat_data.lane[lane_index].grad[component] =
            req_grad[(lane_index*GRADIENTS+component)*FP32_W +: FP32_W];
      end
    end
  end

  // The free slot is chosen a cycle ahead to keep the search off the write
  // path. Beat 0s are at least eight cycles apart, so the choice is never stale.
  logic [WARP_SLOT_W-1:0] lowest_free;

  always_comb begin
    lowest_free = '0;
    for (int slot = WARP_SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_valid[slot]) begin
        lowest_free = WARP_SLOT_W'(slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_slot <= '0;
    end else begin
      free_slot <= lowest_free;
    end
  end

  assign first_beat = req_valid && (req_beat == '0);
  assign write_slot = first_beat ? free_slot : arriving_slot;

  // A new warp's row of slot state, decoded once per slot so that the beat
  // inputs reach each row through a gate of its own
  logic [WARP_SLOTS-1:0] load_row;

  for (genvar slot = 0; slot < WARP_SLOTS; slot++) begin : g_load_row
    assign load_row[slot] = first_beat && (free_slot == WARP_SLOT_W'(slot));
  end

  // Retirement
  logic                   retire;
  logic [WARP_SLOT_W-1:0] retire_slot;
  logic [ WARP_SLOTS-1:0] retire_mask;

  assign retire = warp.done_valid && !warp.done_dropped && (warp.done_tag.beat == LAST_BEAT);
  assign retire_slot = warp.done_tag.slot;
  assign retire_mask = retire ? (WARP_SLOTS'(1) << retire_slot) : '0;

  // Issue selection
  logic [ WARP_SLOTS-1:0] eligible;
  logic [ WARP_SLOTS-1:0] oldest;
  logic [WARP_SLOT_W-1:0] pick_slot;
  logic [     BEAT_W-1:0] pick_beat;
  logic                   pick_any;
  logic                   issue_enable;
  logic                   bank_blocked;
  logic                   issue;
  logic [OUT_COUNT_W-1:0] out_count;
  logic                   stage_valid;
  logic                   ram_blocked_valid;
  logic                   ram_blocked_bank;
  logic                   fault_room;

  for (genvar slot = 0; slot < WARP_SLOTS; slot++) begin : g_pick
    assign eligible[slot] = slot_valid[slot] && !hold[slot] && (pointer[slot] < accepted[slot])
                            && (same_id[slot] == '0);
    assign oldest[slot] = eligible[slot] && ((older[slot] & eligible) == '0);
  end

  // Exactly one eligible slot is the oldest, so a plain OR encodes it. The
  // slot's own fields are picked with the one-hot oldest vector, so the
  // encoded pick reaches only the RAM address and the stage register.
  logic [WARP_ID_W-1:0] pick_warp_id;
  logic [BEATS-1:0][LANES-1:0] pick_masks;
  logic pick_cancel;

  always_comb begin
    pick_slot = '0;
    pick_beat = '0;
    pick_warp_id = '0;
    pick_masks = '0;
    pick_cancel = 1'b0;
    for (int slot = 0; slot < WARP_SLOTS; slot++) begin
      pick_slot |= oldest[slot] ? WARP_SLOT_W'(slot) : '0;
      pick_beat |= oldest[slot] ? pointer[slot][BEAT_W-1:0] : '0;
      pick_warp_id |= oldest[slot] ? slot_warp_id[slot] : '0;
      pick_masks |= oldest[slot] ? slot_mask[slot] : '0;
      pick_cancel |= oldest[slot] && cancel[slot];
    end
  end

  // Issue needs room in the output FIFO for the quad in the RAM stage too
  assign pick_any = |eligible;
  assign bank_blocked = ram_blocked_valid && (ram_blocked_bank == pick_beat[0]);
  assign issue_enable = ctrl.cfg.enable && !ctrl.desc_inval_pending
                        && (({1'b0, out_count} + (OUT_COUNT_W+1)'(stage_valid)) < (OUT_COUNT_W+1)'(OUT_DEPTH))
                        && fault_room;
  assign issue = issue_enable && pick_any && !bank_blocked;

  // Slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      hold <= '0;
      cancel <= '0;
      accepted <= '0;
      pointer <= '0;
      inflight <= '0;
      older <= '0;
      same_id <= '0;
      arriving_slot <= '0;
    end else begin
      // Beat arrival
      if (req_valid) begin
        accepted[write_slot] <= COUNT_W'(req_beat) + 1'b1;
      end
      if (first_beat) begin
        arriving_slot <= free_slot;
      end
      for (int slot = 0; slot < WARP_SLOTS; slot++) begin
        if (load_row[slot]) begin
          slot_valid[slot] <= 1'b1;
          hold[slot] <= 1'b0;
          cancel[slot] <= 1'b0;
          pointer[slot] <= '0;
        end
      end

      // Issue advances the pointer, a hold rewinds it
      for (int slot = 0; slot < WARP_SLOTS; slot++) begin
        if (issue && oldest[slot]) begin
          pointer[slot] <= pointer[slot] + 1'b1;
        end
      end
      if (warp.hold_valid) begin
        hold[warp.hold_slot] <= 1'b1;
        pointer[warp.hold_slot] <= COUNT_W'(warp.hold_beat);
      end

      // Commands arrive only for an idle warp
      if (warp.cmd_valid) begin
        if (warp.cmd == PARK_CMD_REPLAY) begin
          hold[warp.cmd_slot] <= 1'b0;
        end
        if (warp.cmd == PARK_CMD_CANCEL) begin
          hold[warp.cmd_slot]   <= 1'b0;
          cancel[warp.cmd_slot] <= 1'b1;
        end
      end

      // Beats in flight
      for (int slot = 0; slot < WARP_SLOTS; slot++) begin
        inflight[slot] <= inflight[slot]
                          + COUNT_W'(issue && oldest[slot])
                          - COUNT_W'(warp.done_valid && (warp.done_tag.slot == WARP_SLOT_W'(slot)));
      end

      // Retirement frees the slot and every ordering bit it set; a new row
      // takes the slots that hold a warp
      if (retire) begin
        slot_valid[retire_slot] <= 1'b0;
      end
      for (int row = 0; row < WARP_SLOTS; row++) begin
        for (int column = 0; column < WARP_SLOTS; column++) begin
          if (retire_mask[column]) begin
            older[row][column]   <= 1'b0;
            same_id[row][column] <= 1'b0;
          end else if (load_row[row]) begin
            older[row][column]   <= slot_valid[column];
            same_id[row][column] <= slot_valid[column] && (slot_warp_id[column] == req_warp_id);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_beat) begin
      slot_warp_id[free_slot] <= req_warp_id;
    end
    if (req_valid) begin
      slot_mask[write_slot][req_beat] <= req_lane_mask;
    end
  end

  // Descriptor prefetch for beats with work
  logic                    prefetch_valid;
  logic [DESC_INDEX_W-1:0] prefetch_desc_index;
  logic [SAMP_INDEX_W-1:0] prefetch_samp_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch_valid <= 1'b0;
    end else begin
      prefetch_valid <= req_valid && (req_lane_mask != '0) && (first_beat || !cancel[write_slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      prefetch_desc_index <= req_desc_index;
      prefetch_samp_index <= req_samp_index;
    end
  end

  assign prefetch.valid = prefetch_valid;
  assign prefetch.desc_index = prefetch_desc_index;
  assign prefetch.samp_index = prefetch_samp_index;

  // Request credits. A retiring slot returns its credit in the next cycle
  // unless reset credits are still queued, which it then joins.
  logic credit_send;

  assign credit_send = (credit_pending != '0) || retire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_pending <= CREDIT_W'(WARP_SLOTS);
      req_credit <= 1'b0;
    end else begin
      req_credit <= credit_send;
      credit_pending <= credit_pending + CREDIT_W'(retire) - CREDIT_W'(credit_send);
    end
  end

  // Request RAM
  logic [BEAT_DATA_W-1:0] ram_read_data;
  logic                   ram_single_error;
  logic                   ram_double_error;

  abt_fe_reqram #(
      .DATA_W(BEAT_DATA_W)
  ) u_reqram (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(req_valid),
      .write_slot(write_slot),
      .write_beat(req_beat),
      .write_data(beat_data),
      .blocked_valid(ram_blocked_valid),
      .blocked_bank(ram_blocked_bank),
      .read_valid(issue),
      .read_slot(pick_slot),
      .read_beat(pick_beat),
      .read_data(ram_read_data),
      .read_single_error(ram_single_error),
      .read_double_error(ram_double_error)
  );

  // RAM stage
  quad_id_t stage_id;
  logic     stage_cancel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      stage_id.tag.slot <= pick_slot;
      stage_id.tag.beat <= pick_beat;
      stage_id.warp_id <= pick_warp_id;
      stage_id.lane_mask <= pick_masks[pick_beat];
      stage_id.desc_index <= '0;
      stage_cancel <= pick_cancel;
    end
  end

  // Quad build
  // A corrected single-bit error needs no action, the decoder has fixed it
  beat_data_t                  stage_data;
  quad_req_t                   stage_quad;
  logic                        stage_data_error;
  logic                        stage_empty;

  // Cancel and empty flags of the RAM stage, copied per lane for the lane zeroing
  logic       [LANES-1:0][1:0] null_copy;

  abt_reg_copies #(
      .COPIES(LANES),
      .WIDTH (2)
  ) u_null_copies (
      .clk  (clk),
      .rst_n(rst_n),
      .next (issue ? {pick_cancel, pick_masks[pick_beat] == '0} : null_copy[0]),
      .copy (null_copy)
  );

  assign stage_data = beat_data_t'(ram_read_data);
  assign stage_empty = (stage_id.lane_mask == '0);
  assign stage_data_error = stage_valid && !stage_cancel && !stage_empty && ram_double_error;

  always_comb begin
    stage_quad.id = stage_id;
    stage_quad.op = op_e'(stage_data.op);
    stage_quad.desc_index = stage_data.desc_index;
    stage_quad.samp_index = stage_data.samp_index;
    stage_quad.lane = stage_data.lane;
    stage_quad.null_quad = 1'b0;
    stage_quad.status = STATUS_OK;
    if (stage_cancel || stage_empty || ram_double_error) begin
      stage_quad.op = OP_SAMPLE;
      stage_quad.desc_index = '0;
      stage_quad.samp_index = '0;
      stage_quad.null_quad = 1'b1;
      if (stage_cancel) begin
        stage_quad.status = STATUS_XLATE_FAULT;
      end else if (!stage_empty) begin
        stage_quad.status = STATUS_DATA_ERROR;
      end
    end

    for (int lane = 0; lane < LANES; lane++) begin
      if (null_copy[lane] != '0 || ram_double_error) begin
        stage_quad.lane[lane] = '0;
      end
    end

    // Fault records name the descriptor, which only the RAM stage knows
    stage_quad.id.desc_index = stage_quad.desc_index;
  end

  // Output FIFO; issue reserves its entry, so the push always finds room
  logic out_in_ready;

  abt_fifo #(
      .payload_t(quad_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_valid),
      .in_ready(out_in_ready),
      .in_data(stage_quad),
      .out_valid(quad_out.valid),
      .out_ready(quad_out.ready),
      .out_data(quad_out.data),
      .count(out_count)
  );

  // Fault records of the request RAM. The fault manager can hold its port off for
  // as long as translation faults keep coming, so issue also reserves room for a
  // record, and no record is ever dropped.
  fault_rec_t                     data_record;
  logic                           fault_in_ready;
  logic       [FAULT_COUNT_W-1:0] fault_count;

  assign fault_room = (({1'b0, fault_count} + (FAULT_COUNT_W+1)'(stage_valid))
                       < (FAULT_COUNT_W+1)'(FAULT_DEPTH));

  always_comb begin
    data_record = '0;
    data_record.kind = FAULT_DATA;
    data_record.id = stage_id;
    data_record.status = STATUS_DATA_ERROR;
  end

  abt_fifo #(
      .payload_t(fault_rec_t),
      .DEPTH(FAULT_DEPTH)
  ) u_fault_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_data_error),
      .in_ready(fault_in_ready),
      .in_data(data_record),
      .out_valid(fault_out.valid),
      .out_ready(fault_out.ready),
      .out_data(fault_out.data),
      .count(fault_count)
  );

  // Status and events
  logic [WARP_SLOTS-1:0] busy;

  for (genvar slot = 0; slot < WARP_SLOTS; slot++) begin : g_idle
    assign busy[slot] = (inflight[slot] != '0);
  end

  assign warp.idle = ~busy;
  assign ctrl.warps_idle = (slot_valid == '0);
  assign quiet = (busy == '0) && !issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_event  <= '0;
      perf_event <= '0;
    end else begin
      err_event <= '0;
      err_event[CNT_REQ_DBE] <= EVENT_W'(stage_data_error);
      perf_event <= '0;
      perf_event[PERF_QUADS] <= EVENT_W'(warp.done_valid && !warp.done_dropped);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Single-bit errors are corrected silently and the fill levels are only seen by the checker
  logic unused;
  assign unused = ram_single_error ^ out_in_ready ^ fault_in_ready ^ (^fault_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
