// Assertions for the miss table and AXI fill engine
module abt_miss_chk
  import abt_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  arvalid,
    input logic                                                  arready,
    input logic        [          AXI_ID_W-1:0]                  arid,
    input logic        [        AXI_ADDR_W-1:0]                  araddr,
    input logic        [                   7:0]                  arlen,
    input logic        [                   2:0]                  arsize,
    input logic        [                   1:0]                  arburst,
    input logic                                                  rvalid,
    input logic                                                  rready,
    input logic        [          AXI_ID_W-1:0]                  rid,
    input logic                                                  rlast,
    input logic                                                  client_ar_valid,
    input logic                                                  client_ar_ready,
    input logic        [          AXI_ID_W-1:0]                  client_ar_id,
    input logic        [        AXI_ADDR_W-1:0]                  client_ar_addr,
    input logic        [                   7:0]                  client_ar_len,
    input logic                                                  client_r_valid,
    input logic        [                   1:0]                  client_r_id_top,
    input logic                                                  xlate_req_valid,
    input logic                                                  xlate_req_ready,
    input logic        [                   7:0]                  xlate_req_id,
    input logic        [             VPN_W-1:0]                  xlate_req_vpn,
    input logic                                                  xlate_rsp_valid,
    input logic        [                   7:0]                  xlate_rsp_id,
    input logic                                                  alloc_valid,
    input logic                                                  alloc_ready,
    input logic                                                  alloc_spare,
    input logic        [            SLOT_W-1:0]                  alloc_slot,
    input logic                                                  miss_idle,
    input logic        [      FILL_ENTRIES-1:0]                  entry_free,
    input logic        [$clog2(FILL_ENTRIES):0]                  free_count,
    input logic                                                  update_valid,
    input logic        [            SLOT_W-1:0]                  update_slot,
    input line_state_e                                           update_state,
    input logic        [         TAG_BANKS-1:0]                  line_update_valid,
    input logic        [         TAG_BANKS-1:0][TAG_INDEX_W-1:0] line_update_index,
    input line_state_e [         TAG_BANKS-1:0]                  line_update_state,
    input logic                                                  fill_valid,
    input logic        [            SLOT_W-1:0]                  fill_slot,
    input logic                                                  refetch_valid,
    input logic                                                  refetch_ready,
    input logic        [            SLOT_W-1:0]                  refetch_slot,
    input logic                                                  fault_valid,
    input logic                                                  fault_ready,
    input fault_rec_t                                            fault_data,
    input logic                                                  alloc_direct,
    input logic                                                  direct_valid,
    input logic                                                  direct_go,
    input logic                                                  direct_park,
    input logic                                                  direct_meta,
    input logic                                                  burst_update,
    input logic                                                  held_valid,
    input logic                                                  pending_held,
    input logic        [            SLOT_W-1:0]                  pending_slot,
    input logic                                                  close_held,
    input logic        [            SLOT_W-1:0]                  close_slot,
    input logic                                                  close_held_fill,
    input logic                                                  close_wait,
    input logic                                                  beat_held,
    input logic                                                  close_taken,
    input logic                                                  close_taken_refetch,
    input logic                                                  burst_refetch,
    input logic                                                  refetch_update_want,
    input logic                                                  refetch_update_taken,
    input logic                                                  refetch_ar_want
);

  logic reset_seen;

  abt_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned REQUESTERS = 256;
  localparam logic [2:0] SIZE_64B = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic                   ar_fire;
  logic                   r_fire;
  logic                   xlate_req_fire;
  logic                   alloc_fire;
  logic [        IDS-1:0] burst_open_q;
  logic [            8:0] beats_left_q           [IDS];
  logic [ REQUESTERS-1:0] asked_q;
  logic [CACHE_LINES-1:0] busy_q;
  logic                   line_id;
  logic                   refetch_open_q;
  logic [     SLOT_W-1:0] refetch_taken_slot_q;
  logic                   refetch_marked_q;
  logic                   refetch_pending_sent_q;
  logic                   update_burst;
  logic                   update_pending;
  logic                   update_close;
  logic                   owned_q;
  logic [     SLOT_W-1:0] owned_slot_q;
  logic                   owned_close_q;

  assign ar_fire = arvalid && arready;
  assign r_fire = rvalid && rready;
  assign xlate_req_fire = xlate_req_valid && xlate_req_ready;
  assign alloc_fire = alloc_valid && alloc_ready;
  assign line_id = !arid[AXI_ID_W-1] || (arid == ARID_REFETCH);

  // Bursts the slave still owes, with their beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open_q <= '0;
      asked_q <= '0;
      busy_q <= '0;
    end else begin
      if (r_fire && (beats_left_q[rid] == 9'd1)) begin
        burst_open_q[rid] <= 1'b0;
      end
      if (ar_fire) begin
        burst_open_q[arid] <= 1'b1;
      end
      if (xlate_rsp_valid) begin
        asked_q[xlate_rsp_id] <= 1'b0;
      end
      if (xlate_req_fire) begin
        asked_q[xlate_req_id] <= 1'b1;
      end
      if (update_valid) begin
        busy_q[update_slot] <= (update_state == LINE_PENDING);
      end
      if (alloc_fire) begin
        busy_q[alloc_slot] <= 1'b1;
      end
    end
  end

  // Slot of the refetch under way; a refetch whose own word is lost closes it without PENDING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refetch_open_q <= 1'b0;
    end else if (refetch_valid && refetch_ready) begin
      refetch_open_q <= 1'b1;
    end else if (refetch_ready) begin
      refetch_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (refetch_valid && refetch_ready) begin
      refetch_taken_slot_q <= refetch_slot;
    end
  end

  // The refetch's PENDING, taken and then chosen for the output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refetch_marked_q <= 1'b0;
      refetch_pending_sent_q <= 1'b0;
    end else if (refetch_valid && refetch_ready) begin
      refetch_marked_q <= 1'b0;
      refetch_pending_sent_q <= 1'b0;
    end else begin
      if (refetch_update_taken) begin
        refetch_marked_q <= 1'b1;
      end
      if (update_valid && (update_state == LINE_PENDING)) begin
        refetch_pending_sent_q <= 1'b1;
      end
    end
  end

  // Source of the chosen update, in send order
  assign update_burst   = update_valid && burst_update;
  assign update_pending = update_valid && !burst_update && pending_held;
  assign update_close   = update_valid && !burst_update && !pending_held && close_held;

  // Slot marked by the last PENDING sent, until the next update for it. A refetch close counts
  // as its own only if the close engine handed it over after that PENDING.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q <= 1'b0;
      owned_slot_q <= '0;
      owned_close_q <= 1'b0;
    end else begin
      if (close_taken && close_taken_refetch) begin
        owned_close_q <= 1'b1;
      end
      if (update_pending) begin
        owned_q <= 1'b1;
        owned_slot_q <= pending_slot;
        owned_close_q <= 1'b0;
      end else if ((update_valid && update_slot == owned_slot_q) || (refetch_valid && refetch_ready)) begin
        owned_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      beats_left_q[rid] <= beats_left_q[rid] - 1'b1;
    end
    if (ar_fire) begin
      beats_left_q[arid] <= {1'b0, arlen} + 9'd1;
    end
  end

  // AR channel
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arvalid && !arready) |=> (arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ) && $stable(
      arsize
  ) && $stable(
      arburst
  )));
  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> ((arsize == SIZE_64B) && (arburst == BURST_INCR)));
  a_ar_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arvalid && line_id) |-> ((arlen == 8'd1) && (araddr[LINE_OFS_W-1:0] == '0)));
  a_ar_id_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> (line_id || (arid[AXI_ID_W-1 -: 2] == 2'b11)));
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !burst_open_q[arid]);

  // R channel
  a_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> burst_open_q[rid]);
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> (rlast == (beats_left_q[rid] == 9'd1)));
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> rready);
  a_axi_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> (!arvalid && !rready));
  a_client_r_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      client_r_valid |-> (client_r_id_top == 2'b11));

  // Descriptor client
  a_client_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (client_ar_valid && !client_ar_ready) |=> (client_ar_valid && $stable(
      client_ar_id
  ) && $stable(
      client_ar_addr
  ) && $stable(
      client_ar_len
  )));

  // Translation requests
  a_xlate_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (xlate_req_valid && !xlate_req_ready) |=> (xlate_req_valid && $stable(
      xlate_req_id
  ) && $stable(
      xlate_req_vpn
  )));
  a_xlate_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) xlate_req_fire |-> !asked_q[xlate_req_id]);
  a_xlate_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) xlate_rsp_valid |-> asked_q[xlate_rsp_id]);

  // Lines: a fill or refetch owns its slot from allocation or PENDING until READY or ERROR
  a_alloc_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> !busy_q[alloc_slot]);

  // Free entry count and the promise the tag stage claims victims on
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == ($clog2(
      FILL_ENTRIES
  ) + 1)'($countones(
      entry_free
  )));
  a_alloc_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ready == (free_count != '0));
  a_spare_kept :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_spare |=> alloc_ready);
  a_ready_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_ready && !alloc_valid) |=> alloc_ready);
  // The refetch's first beat can be written in the cycle its held PENDING goes out
  a_fill_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> (busy_q[fill_slot] || (refetch_marked_q && fill_slot == refetch_taken_slot_q)));
  a_update_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_valid && (update_state != LINE_PENDING))
      |-> (busy_q[update_slot]
           || (refetch_open_q && update_slot == refetch_taken_slot_q && update_state == LINE_ERROR)));
  // The line interface carries the chosen update a cycle later, in its bank's copy only
  a_update_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |=> (line_update_valid == (TAG_BANKS'(1) << $past(
      update_slot[SLOT_W-1-:TAG_BANK_W]
  ))) && line_update_index[$past(
      update_slot[SLOT_W-1-:TAG_BANK_W]
  )] == $past(
      update_slot[TAG_INDEX_W-1:0]
  ) && line_update_state[$past(
      update_slot[SLOT_W-1-:TAG_BANK_W]
  )] == $past(
      update_state
  ));
  a_update_register_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !update_valid |=> (line_update_valid == '0));

  a_update_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> (update_state != LINE_INVALID));
  a_refetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (refetch_valid && !refetch_ready) |=> (refetch_valid && $stable(
      refetch_slot
  )));

  // Direct paths: an allocation's request is only offered when it is taken, and every
  // registered translation leaves the direct stage one way
  a_direct_request_taken :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_direct |-> (alloc_fire && xlate_req_ready));
  a_direct_resolved :
  assert property (@(posedge clk) disable iff (!rst_n) direct_valid |-> $onehot(
      {direct_go, direct_park, direct_meta}
  ));
  a_direct_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !direct_valid |-> !(direct_go || direct_park || direct_meta));

  // A held PENDING waits unchanged only behind a burst's update, a held close also behind it
  a_pending_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pending_held && burst_update) |=> (pending_held && $stable(
      pending_slot
  )));
  a_pending_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pending_held && !burst_update) |-> (update_valid && (update_state == LINE_PENDING)
                                           && (update_slot == pending_slot)));
  a_close_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (close_held && (burst_update || pending_held)) |=> (close_held && $stable(
      close_slot
  )));

  // Refetch order: the PENDING is taken as soon as it is wanted, the AR is loaded in the first
  // cycle the AR register can take it, and no READY or ERROR for the slot follows the PENDING's
  // taking before the PENDING itself has gone out
  a_pending_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) refetch_update_want |-> refetch_update_taken);
  a_refetch_ar_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      (refetch_ar_want && (!arvalid || arready)) |=> (arvalid && (arid == ARID_REFETCH)));
  a_pending_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (refetch_marked_q && update_valid && (update_slot == refetch_taken_slot_q)
       && (update_state != LINE_PENDING))
      |-> refetch_pending_sent_q);
  // A new refetch waits until the last refetch close has left, so its PENDING cannot pass that
  // close, and after a PENDING the next update for the slot is that refetch's READY or ERROR
  a_refetch_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      (refetch_valid && refetch_ready)
      |-> !(close_held && !close_held_fill && (burst_update || pending_held)));
  // The wait flop matches a held refetch close behind a registered beat, and the entry is ready
  // exactly in the cycle that close leaves
  a_refetch_close_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_wait == (close_held && !close_held_fill && beat_held));
  a_refetch_close_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      (close_held && !close_held_fill) |-> (refetch_ready == update_close));
  a_refetch_owns_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (owned_q && update_valid && update_slot == owned_slot_q)
      |-> ((update_burst && burst_refetch)
           || (update_close && !close_held_fill && owned_close_q && update_state == LINE_ERROR)));
  a_pending_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (refetch_marked_q && refetch_ready) |-> refetch_pending_sent_q);

  // Idle flag for the clear point: up only with nothing allocated, no slot owned, no line
  // burst open and nothing to send to the tag stage, and up again a cycle after the last
  // entry ends
  a_idle_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_idle |-> (entry_free == '1 && refetch_ready && !held_valid));
  a_idle_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n) miss_idle |-> (busy_q == '0));
  a_idle_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_idle |-> (burst_open_q[ARID_REFETCH:0] == '0));
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_idle |-> (!fill_valid && line_update_valid == '0 && !fault_valid));
  a_idle_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |=> !miss_idle);
  a_idle_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_free == '1 && refetch_ready && !refetch_valid && !held_valid && !alloc_fire)
      |=> miss_idle);

  // Fault records
  a_fault_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fault_valid && !fault_ready) |=> (fault_valid && $stable(
      fault_data
  )));

endmodule

bind abt_miss abt_miss_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .arid(m_axi_arid),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .arsize(m_axi_arsize),
    .arburst(m_axi_arburst),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .rid(m_axi_rid),
    .rlast(m_axi_rlast),
    .client_ar_valid(client.ar_valid),
    .client_ar_ready(client.ar_ready),
    .client_ar_id(client.ar_id),
    .client_ar_addr(client.ar_addr),
    .client_ar_len(client.ar_len),
    .client_r_valid(client.r_valid),
    .client_r_id_top(client.r_id[AXI_ID_W-1-:2]),
    .xlate_req_valid(xlate.req_valid),
    .xlate_req_ready(xlate.req_ready),
    .xlate_req_id(xlate.req_id),
    .xlate_req_vpn(xlate.req_vpn),
    .xlate_rsp_valid(xlate.rsp_valid),
    .xlate_rsp_id(xlate.rsp_id),
    .alloc_valid(line.alloc_valid),
    .alloc_ready(line.alloc_ready),
    .alloc_spare(line.alloc_spare),
    .alloc_slot(line.alloc_slot),
    .miss_idle(line.miss_idle),
    .entry_free(entry_free),
    .free_count(free_count_q),
    .update_valid(u_update.next_valid),
    .update_slot(u_update.next_slot),
    .update_state(u_update.next_state),
    .line_update_valid(line.update_valid),
    .line_update_index(line.update_index),
    .line_update_state(line.update_state),
    .fill_valid(line.fill_valid),
    .fill_slot(line.fill_slot),
    .refetch_valid(line.refetch_valid),
    .refetch_ready(line.refetch_ready),
    .refetch_slot(line.refetch_slot),
    .fault_valid(fault_out.valid),
    .fault_ready(fault_out.ready),
    .fault_data(fault_out.data),
    .alloc_direct(alloc_direct),
    .direct_valid(u_ar.direct_valid_q),
    .direct_go(direct_go),
    .direct_park(direct_park),
    .direct_meta(direct_meta),
    .burst_update(update_from_r),
    .held_valid(held_update),
    .pending_held(u_update.pending_valid_q),
    .pending_slot(u_update.pending_slot_q),
    .close_held(u_update.close_valid_q),
    .close_slot(u_update.close_slot_q),
    .close_held_fill(u_update.close_fill_q),
    .close_wait(refetch_close_wait),
    .beat_held(r_valid),
    .close_taken(update_from_close),
    .close_taken_refetch(close_is_refetch),
    .burst_refetch(r_refetch),
    .refetch_update_want(refetch_update_want),
    .refetch_update_taken(update_from_refetch),
    .refetch_ar_want(refetch_ar_want)
);
