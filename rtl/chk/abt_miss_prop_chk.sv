// Life of the fill entries and the ARIDs they own, the bus close queue, and the order and
// fairness of the close pick, as in the miss table proofs
module abt_miss_prop_chk
  import abt_pkg::*;
  import abt_miss_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      alloc_fire,
    input logic [       ENTRY_W-1:0] alloc_entry,
    input logic [  FILL_ENTRIES-1:0] entry_free,
    input logic                      fill_freed,
    input logic [       ENTRY_W-1:0] fill_entry,
    input logic                      close_freed,
    input logic [       ENTRY_W-1:0] close_entry,
    input logic                      ar_fire,
    input logic [      AXI_ID_W-1:0] ar_id,
    input logic                      r_fire,
    input logic [      AXI_ID_W-1:0] r_id,
    input logic                      r_last,
    input logic [  FILL_ENTRIES-1:0] entry_closing,
    input logic                      close_start,
    input logic [       ENTRY_W-1:0] close_start_entry,
    input logic [    FILL_ENTRIES:0] close_request,
    input logic [2*FILL_ENTRIES-1:0] close_kind,
    input logic                      refetch_close_bus,
    input logic                      close_busy,
    input logic [         ENTRY_W:0] close_entry_any,
    input logic                      close_take,
    input logic [         ENTRY_W:0] close_take_entry,
    input logic                      close_take_queue,
    input logic                      bus_close,
    input logic [         ENTRY_W:0] bus_close_entry,
    input logic                      queue_ready,
    input logic [    FILL_ENTRIES:0] queued,
    input logic [         ENTRY_W:0] queue_count,
    input logic [         ENTRY_W:0] queue_read_ptr,
    input logic [         ENTRY_W:0] queue_write_ptr,
    input logic [  FILL_ENTRIES-1:0] xlate_waiting,
    input logic                      xlate_take,
    input logic [       ENTRY_W-1:0] xlate_take_entry,
    input logic [  FILL_ENTRIES-1:0] ar_waiting,
    input logic                      ar_take,
    input logic [       ENTRY_W-1:0] ar_take_entry,
    input logic [         ENTRY_W:0] queue_storage    [FILL_ENTRIES+1]
);
  localparam int unsigned CANDIDATES = FILL_ENTRIES + 1;
  localparam logic [1:0] CLOSE_KIND_BUS = 2'd1;

  logic [FILL_ENTRIES-1:0] live_q;
  logic [FILL_ENTRIES-1:0] burst_open_q;
  logic [FILL_ENTRIES-1:0] issued_q;
  logic                    refetch_open_q;
  logic                    ar_fill;
  logic                    r_fill;
  logic [     ENTRY_W-1:0] ar_entry;
  logic [     ENTRY_W-1:0] r_entry;
  logic [FILL_ENTRIES-1:0] close_started_q;
  logic [     ENTRY_W+1:0] close_passed_q  [FILL_ENTRIES];
  logic [FILL_ENTRIES-1:0] close_overtaken;

  assign ar_fill  = ar_fire && !ar_id[AXI_ID_W-1];
  assign r_fill   = r_fire && !r_id[AXI_ID_W-1];
  assign ar_entry = ar_id[ENTRY_W-1:0];
  assign r_entry  = r_id[ENTRY_W-1:0];

  // Shadow of the live entries, and of the bursts the slave still owes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      burst_open_q <= '0;
      issued_q <= '0;
      refetch_open_q <= 1'b0;
    end else begin
      if (fill_freed) begin
        live_q[fill_entry] <= 1'b0;
      end
      if (close_freed) begin
        live_q[close_entry] <= 1'b0;
      end
      if (alloc_fire) begin
        live_q[alloc_entry] <= 1'b1;
      end

      if (alloc_fire) begin
        issued_q[alloc_entry] <= 1'b0;
      end
      if (ar_fill) begin
        issued_q[ar_entry] <= 1'b1;
      end

      if (r_fill && r_last) begin
        burst_open_q[r_entry] <= 1'b0;
      end
      if (ar_fill) begin
        burst_open_q[ar_entry] <= 1'b1;
      end

      if (r_fire && (r_id == ARID_REFETCH) && r_last) begin
        refetch_open_q <= 1'b0;
      end
      if (ar_fire && (ar_id == ARID_REFETCH)) begin
        refetch_open_q <= 1'b1;
      end
    end
  end

  // Entries: allocated only when free, completed exactly once, and free in the table
  // exactly when the shadow says so
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> !live_q[alloc_entry]);
  a_fill_live :
  assert property (@(posedge clk) disable iff (!rst_n) fill_freed |-> live_q[fill_entry]);
  a_close_live :
  assert property (@(posedge clk) disable iff (!rst_n) close_freed |-> live_q[close_entry]);
  a_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fill_freed && close_freed) |-> (fill_entry != close_entry));
  a_live_table :
  assert property (@(posedge clk) disable iff (!rst_n) live_q == ~entry_free);

  // ARIDs: a fill's ARID is its live entry, sent once per allocation and reused only
  // after both beats came back
  a_ar_fill_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fill |-> (live_q[ar_entry] && !burst_open_q[ar_entry]));
  a_ar_fill_once :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fill |-> !issued_q[ar_entry]);
  a_ar_refetch_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_fire && (ar_id == ARID_REFETCH)) |-> !refetch_open_q);
  a_r_fill_owed :
  assert property (@(posedge clk) disable iff (!rst_n) r_fill |-> burst_open_q[r_entry]);
  a_r_refetch_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_fire && (r_id == ARID_REFETCH)) |-> refetch_open_q);
  a_burst_live :
  assert property (@(posedge clk) disable iff (!rst_n) (burst_open_q & ~live_q) == '0);

  // Closes of other fills started while an entry waits in CLOSE. The bus close queue and the
  // round-robin pick of the other fills take turns, so at most 257 go ahead of a waiting entry:
  // 128 queued ahead of it and a pick before each of their turns and its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_started_q <= '0;
      for (int e = 0; e < FILL_ENTRIES; e++) begin
        close_passed_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < FILL_ENTRIES; e++) begin
        if (!entry_closing[e]) begin
          close_started_q[e] <= 1'b0;
          close_passed_q[e]  <= '0;
        end else if (close_start && (close_start_entry == ENTRY_W'(e))) begin
          close_started_q[e] <= 1'b1;
        end else if (close_start && !close_started_q[e]) begin
          close_passed_q[e] <= close_passed_q[e] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < FILL_ENTRIES; e++) begin
      close_overtaken[e] = entry_closing[e] && !close_started_q[e] && close_start
                           && (close_start_entry != ENTRY_W'(e))
                           && (close_passed_q[e] == (ENTRY_W + 2)'(2 * FILL_ENTRIES + 1));
    end
  end

  a_close_fair :
  assert property (@(posedge clk) disable iff (!rst_n) close_overtaken == '0);

  // Bus close queue. A candidate (a fill entry, or the refetch as candidate 128) is closing for a
  // bus error from the edge its burst's last beat ends it until its close is done. It is queued
  // from that edge until the engine takes it, and it is held in one place of the queue exactly
  // while it is queued. The proofs state these for the watched entry and the refetch, and as the
  // watched entry is any entry they hold for all; the count and the room follow from them.
  logic [CANDIDATES-1:0] bus_closing;
  logic [CANDIDATES-1:0] under_close;
  logic [CANDIDATES-1:0] held_once;
  logic [CANDIDATES-1:0] held_twice;
  logic                  slot_range_bad;
  logic [   ENTRY_W+1:0] queue_index;
  logic [     ENTRY_W:0] slot;

  always_comb begin
    for (int e = 0; e < FILL_ENTRIES; e++) begin
      bus_closing[e] = close_request[e] && (close_kind[2*(FILL_ENTRIES-1-e)+:2] == CLOSE_KIND_BUS);
    end
    bus_closing[FILL_ENTRIES] = close_request[FILL_ENTRIES] && refetch_close_bus;
    under_close = '0;
    if (close_busy && (close_entry_any <= (ENTRY_W + 1)'(FILL_ENTRIES))) begin
      under_close[close_entry_any] = 1'b1;
    end
    held_once = '0;
    held_twice = '0;
    queue_index = '0;
    slot = '0;
    slot_range_bad = 1'b0;
    for (int i = 0; i < CANDIDATES; i++) begin
      if ((ENTRY_W + 1)'(i) < queue_count) begin
        queue_index = (ENTRY_W + 2)'(queue_read_ptr) + (ENTRY_W + 2)'(i);
        if (queue_index >= (ENTRY_W + 2)'(CANDIDATES)) begin
          queue_index = queue_index - (ENTRY_W + 2)'(CANDIDATES);
        end
        slot = queue_storage[(ENTRY_W+1)'(queue_index)];
        if (slot > (ENTRY_W + 1)'(FILL_ENTRIES)) begin
          slot_range_bad = 1'b1;
        end else begin
          held_twice[slot] = held_twice[slot] || held_once[slot];
          held_once[slot]  = 1'b1;
        end
      end
    end
  end

  a_close_queue_range :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_range_bad);
  a_close_queue_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) held_twice == '0);
  a_close_queue_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_once == queued);
  a_close_queue_state :
  assert property (@(posedge clk) disable iff (!rst_n) (queued & ~bus_closing) == '0);
  a_close_queue_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (queued & under_close) == '0);
  a_close_queue_complete :
  assert property (@(posedge clk) disable iff (!rst_n) (bus_closing & ~queued & ~under_close) == '0);
  a_close_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) (ENTRY_W + 1)'($countones(
      queued
  )) == queue_count);
  a_close_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) bus_close |-> (queue_ready && !queued[bus_close_entry]));

  // Bus closes start in the order their bursts ended: each candidate takes a stamp as it is
  // queued, and the engine takes no queued candidate while an older one waits
  logic [31:0] stamp_now_q;
  logic [31:0] stamp_q      [CANDIDATES];
  logic        order_broken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_now_q <= '0;
    end else begin
      stamp_now_q <= stamp_now_q + 32'(bus_close);
      if (bus_close) begin
        stamp_q[bus_close_entry] <= stamp_now_q;
      end
    end
  end

  always_comb begin
    order_broken = close_take && !close_take_queue && queued[close_take_entry];
    if (close_take && close_take_queue) begin
      for (int e = 0; e < CANDIDATES; e++) begin
        if (queued[e] && (stamp_q[e] < stamp_q[close_take_entry])) begin
          order_broken = 1'b1;
        end
      end
    end
  end

  a_close_bus_order :
  assert property (@(posedge clk) disable iff (!rst_n) close_take |-> !order_broken);

  // The queue's count and pointers agree
  logic [ENTRY_W+1:0] queue_end;

  assign queue_end = ((ENTRY_W + 2)'(queue_read_ptr) + (ENTRY_W + 2)'(queue_count)
                      >= (ENTRY_W + 2)'(CANDIDATES))
      ? (ENTRY_W + 2)'(queue_read_ptr) + (ENTRY_W + 2)'(queue_count) - (ENTRY_W + 2)'(CANDIDATES)
      : (ENTRY_W + 2)'(queue_read_ptr) + (ENTRY_W + 2)'(queue_count);

  a_close_queue_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_count <= (ENTRY_W + 1)'(CANDIDATES)) && (queue_read_ptr < (ENTRY_W + 1)'(CANDIDATES))
      && ((ENTRY_W + 2)'(queue_write_ptr) == queue_end));

  // The round-robin picks that the progress proof measures: while an entry waits for its
  // translation or for the AR queue, at most 127 other entries are picked ahead of it
  logic [ENTRY_W-1:0] xlate_passed_q[FILL_ENTRIES];
  logic [ENTRY_W-1:0] ar_passed_q   [FILL_ENTRIES];
  logic [FILL_ENTRIES-1:0] xlate_overtaken;
  logic [FILL_ENTRIES-1:0] ar_overtaken;

  always_ff @(posedge clk) begin
    for (int e = 0; e < FILL_ENTRIES; e++) begin
      if (!rst_n || !xlate_waiting[e]) begin
        xlate_passed_q[e] <= '0;
      end else if (xlate_take && (xlate_take_entry != ENTRY_W'(e))) begin
        xlate_passed_q[e] <= xlate_passed_q[e] + 1'b1;
      end
      if (!rst_n || !ar_waiting[e]) begin
        ar_passed_q[e] <= '0;
      end else if (ar_take && (ar_take_entry != ENTRY_W'(e))) begin
        ar_passed_q[e] <= ar_passed_q[e] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < FILL_ENTRIES; e++) begin
      xlate_overtaken[e] = xlate_waiting[e] && xlate_take && (xlate_take_entry != ENTRY_W'(e))
                           && (xlate_passed_q[e] == ENTRY_W'(FILL_ENTRIES - 1));
      ar_overtaken[e] = ar_waiting[e] && ar_take && (ar_take_entry != ENTRY_W'(e))
                        && (ar_passed_q[e] == ENTRY_W'(FILL_ENTRIES - 1));
    end
  end

  a_xlate_pick_fair :
  assert property (@(posedge clk) disable iff (!rst_n) xlate_overtaken == '0);
  a_ar_pick_fair :
  assert property (@(posedge clk) disable iff (!rst_n) ar_overtaken == '0);
endmodule

bind abt_miss abt_miss_prop_chk u_prop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_fire(alloc_fire),
    .alloc_entry(alloc_entry),
    .entry_free(entry_free),
    .fill_freed(fill_freed),
    .fill_entry(r_entry),
    .close_freed(close_freed),
    .close_entry(close_entry[ENTRY_W-1:0]),
    .ar_fire(m_axi_arvalid && m_axi_arready),
    .ar_id(m_axi_arid),
    .r_fire(m_axi_rvalid && m_axi_rready),
    .r_id(m_axi_rid),
    .r_last(m_axi_rlast),
    .entry_closing(entry_close[FILL_ENTRIES-1:0]),
    .close_start(close_word_read),
    .close_start_entry(close_word_entry),
    .close_request(entry_close),
    .close_kind({>>{entry_close_kind_q}}),
    .refetch_close_bus(refetch_close_bus),
    .close_busy(u_close.state_q != 2'd0),
    .close_entry_any(close_entry),
    .close_take(u_close.start),
    .close_take_entry(u_close.pick),
    .close_take_queue(u_close.take_queue),
    .bus_close(close_bus),
    .bus_close_entry(close_bus_entry),
    .queue_ready(u_close.queue_ready),
    .queued(u_close.queued_q),
    .queue_count(u_close.queue_count),
    .queue_read_ptr(u_close.u_queue.read_ptr),
    .queue_write_ptr(u_close.u_queue.write_ptr),
    .xlate_waiting(entry_xlate),
    .xlate_take(x0_fill),
    .xlate_take_entry(x_entry),
    .ar_waiting(entry_ar),
    .ar_take(a0_go),
    .ar_take_entry(a_entry),
    .queue_storage(u_close.u_queue.storage)
);
