// Miss table with an AXI slave, a micro-TLB and a descriptor client; one watched fill entry is
// followed from allocation to free and its burst from AR to last beat
module abt_fv_miss
  import abt_pkg::*;
  import abt_miss_pkg::*;
#(
    // Adds the fair environment and the bounded-response properties of miss_progress.sby
    parameter  bit          PROGRESS      = 1'b0,
    localparam int unsigned CLIENT_ID_LOW = AXI_ID_W - 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     alloc_valid,
    input logic [       SLOT_W-1:0] alloc_slot,
    input logic [    LINE_VA_W-1:0] alloc_line_va,
    input logic                     refetch_valid,
    input logic [       SLOT_W-1:0] refetch_slot,
    input logic [    LINE_VA_W-1:0] refetch_line_va,
    input logic                     refetch_va_bad,
    input logic                     xlate_req_ready,
    input logic                     xlate_rsp_valid,
    input logic [  REQUESTER_W-1:0] xlate_rsp_id,
    input logic [        PPN_W-1:0] xlate_rsp_ppn,
    input logic                     xlate_rsp_fault,
    input logic                     client_ar_valid,
    input logic [CLIENT_ID_LOW-1:0] client_ar_low,
    input logic [   AXI_ADDR_W-1:0] client_ar_addr,
    input logic                     m_axi_arready,
    input logic                     m_axi_rvalid,
    input logic [     AXI_ID_W-1:0] m_axi_rid,
    input logic [              1:0] m_axi_rresp,
    input logic                     fault_ready,
    input logic [   ECC_WORD_W-1:0] word_read_word,
    input logic [   ECC_WORD_W-1:0] ppn_read_word,
    input logic [      LINE_PA_W:0] pa_read_word,
    input logic [      ENTRY_W-1:0] watch_entry
);
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned REQUESTERS = 1 << REQUESTER_W;

  abt_line_if line (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_xlate_if xlate (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_axi_rd_if client (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fault_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                         m_axi_arvalid;
  logic        [  AXI_ID_W-1:0] m_axi_arid;
  logic        [AXI_ADDR_W-1:0] m_axi_araddr;
  logic        [           7:0] m_axi_arlen;
  logic        [           2:0] m_axi_arsize;
  logic        [           1:0] m_axi_arburst;
  logic                         m_axi_rready;
  logic                         m_axi_rlast;
  err_count_t                   err_event;
  perf_count_t                  perf_event;

  // Tag stage, data store, micro-TLB and descriptor client
  always_comb begin
    line.alloc_valid = alloc_valid;
    line.alloc_slot = alloc_slot;
    line.alloc_line_va = alloc_line_va;
    line.refetch_valid = refetch_valid;
    line.refetch_slot = refetch_slot;
    line.refetch_line_va = refetch_line_va;
    line.refetch_va_bad = refetch_va_bad;
    xlate.req_ready = xlate_req_ready;
    xlate.rsp_valid = xlate_rsp_valid;
    xlate.rsp_id = xlate_rsp_id;
    xlate.rsp_ppn = xlate_rsp_ppn;
    xlate.rsp_fault = xlate_rsp_fault;
    client.ar_valid = client_ar_valid;
    client.ar_id = {2'b11, client_ar_low};
    client.ar_addr = client_ar_addr;
    client.ar_len = '0;
    fault_out.ready = fault_ready;
  end

  abt_miss dut (
      .clk(clk),
      .rst_n(rst_n),
      .line(line.miss),
      .xlate(xlate.miss),
      .client(client.engine),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata('0),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .fault_out(fault_out.source),
      .err_event(err_event),
      .perf_event(perf_event)
  );

  // Every RAM read returns a free word, which covers every content the RAMs could hold
  assign dut.u_word_ram.read_word = word_read_word;
  assign dut.u_ar.u_ppn_ram.read_word = ppn_read_word;
  assign dut.u_slots.u_pa_ram.read_word = pa_read_word;

  // Reset in the first cycle, and one watched entry for the whole run
  logic               started = 1'b0;
  logic [ENTRY_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    watch_q <= watch_entry;
  end

  // AXI slave: bursts open from their AR to their last beat, which the slave marks
  logic           ar_fire;
  logic           r_fire;
  logic [IDS-1:0] open_q;
  logic [IDS-1:0] last_next_q;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign m_axi_rlast = last_next_q[m_axi_rid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      last_next_q <= '0;
    end else begin
      if (r_fire) begin
        last_next_q[m_axi_rid] <= 1'b1;
      end
      if (r_fire && m_axi_rlast) begin
        open_q[m_axi_rid] <= 1'b0;
      end
      if (ar_fire) begin
        open_q[m_axi_arid] <= 1'b1;
        last_next_q[m_axi_arid] <= (m_axi_arlen == 8'd0);
      end
    end
  end

  // Micro-TLB: one response for every request taken, in any order
  logic [REQUESTERS-1:0] asked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_q <= '0;
    end else begin
      if (xlate.rsp_valid) begin
        asked_q[xlate.rsp_id] <= 1'b0;
      end
      if (xlate.req_valid && xlate.req_ready) begin
        asked_q[xlate.req_id] <= 1'b1;
      end
    end
  end

  // Descriptor client: single beats, and an ID is used again only after its beat came back
  logic [(1 << CLIENT_ID_LOW)-1:0] client_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      client_busy_q <= '0;
    end else begin
      if (client.r_valid) begin
        client_busy_q[client.r_id[CLIENT_ID_LOW-1:0]] <= 1'b0;
      end
      if (client.ar_valid && client.ar_ready) begin
        client_busy_q[client_ar_low] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (!m_axi_rvalid || open_q[m_axi_rid]);
      assume (!xlate_rsp_valid || asked_q[xlate_rsp_id]);
      assume (!client_ar_valid || !client_busy_q[client_ar_low]);
      assume (watch_entry == watch_q);
    end
  end

  // Life of the watched entry and the bursts the slave owes it
  logic                watch_alloc;
  logic                watch_fill_freed;
  logic                watch_close_freed;
  logic                watch_ar;
  logic                watch_free;
  logic                watch_live_q;
  logic                watch_reused_q;
  logic [AXI_ID_W-1:0] watch_id;

  assign watch_alloc = dut.alloc_fire && (dut.alloc_entry == watch_entry);
  assign watch_fill_freed = dut.fill_freed && (dut.r_entry == watch_entry);
  assign watch_close_freed = dut.close_freed && (dut.close_entry[ENTRY_W-1:0] == watch_entry);
  assign watch_id = AXI_ID_W'(watch_entry);
  assign watch_ar = ar_fire && (m_axi_arid == watch_id);
  assign watch_free = dut.entry_free[watch_entry];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_live_q   <= 1'b0;
      watch_reused_q <= 1'b0;
    end else begin
      if (watch_fill_freed || watch_close_freed) begin
        watch_live_q   <= 1'b0;
        watch_reused_q <= 1'b1;
      end
      if (watch_alloc) begin
        watch_live_q <= 1'b1;
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      if (watch_alloc) begin
        assert (!watch_live_q);
      end
      if (watch_fill_freed || watch_close_freed) begin
        assert (watch_live_q);
      end
      assert (!(watch_fill_freed && watch_close_freed));
      assert (watch_live_q == !watch_free);

      if (watch_ar) begin
        assert (watch_live_q && !open_q[watch_id]);
      end
      if (ar_fire && (m_axi_arid == ARID_REFETCH)) begin
        assert (!open_q[ARID_REFETCH]);
      end
      assert (!open_q[watch_id] || watch_live_q);
    end
  end

  // Places that can hold the watched entry or the refetch. An entry waiting for its translation
  // sits in exactly one place up to the micro-TLB, and an entry in DATA in exactly one place up
  // to its last beat. The state codes are those of the unit's own enums.
  localparam logic [2:0] ENTRY_XLATE = 3'd1;
  localparam logic [2:0] ENTRY_XLATE_WAIT = 3'd2;
  localparam logic [2:0] ENTRY_AR = 3'd3;
  localparam logic [2:0] ENTRY_DATA = 3'd4;
  localparam logic [2:0] ENTRY_CLOSE = 3'd5;
  localparam logic [2:0] REFETCH_FREE = 3'd0;
  localparam logic [2:0] REFETCH_OWNER = 3'd1;
  localparam logic [2:0] REFETCH_DATA = 3'd6;
  localparam logic [2:0] REFETCH_CLOSE = 3'd7;
  localparam logic [1:0] CLOSE_IDLE = 2'd0;
  localparam logic [1:0] CLOSE_SEND = 2'd2;
  localparam logic [1:0] CLOSE_KIND_BUS = 2'd1;
  localparam logic [1:0] REFETCH_KIND_BUS = 2'd1;
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned PLACE_W = 3;

  logic [QUEUE_DEPTH-1:0] xlate_slot_valid;
  logic [QUEUE_DEPTH-1:0] ar_slot_valid;
  logic [            2:0] watch_state;
  logic [    PLACE_W-1:0] xlate_places;
  logic [    PLACE_W-1:0] data_places;
  logic                   beat_first;
  logic                   beat_last;
  logic                   closing;
  logic [            2:0] refetch_state;
  logic [    PLACE_W-1:0] refetch_places;
  logic                   refetch_first;
  logic                   refetch_last;
  logic                   refetch_closing;
  logic                   watch_queued;
  logic                   refetch_queued;
  logic [            7:0] watch_place_q;
  logic [            7:0] refetch_place_q;
  logic [            8:0] watch_ahead;
  logic [            8:0] refetch_ahead;
  logic [            7:0] close_end;

  // Write pointer of a three-entry queue
  function automatic logic [1:0] queue_end(input logic [1:0] read_ptr, input logic [1:0] count);
    logic [2:0] sum;
    sum = 3'(read_ptr) + 3'(count);
    return (sum >= 3'(QUEUE_DEPTH)) ? 2'(sum - 3'(QUEUE_DEPTH)) : 2'(sum);
  endfunction

  // Queue slots in use
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      xlate_slot_valid[i] = (i >= dut.u_xlate.u_queue.read_ptr)
          ? (32'(i) - 32'(dut.u_xlate.u_queue.read_ptr) < 32'(dut.u_xlate.u_queue.count))
          : (32'(i) + QUEUE_DEPTH - 32'(dut.u_xlate.u_queue.read_ptr)
             < 32'(dut.u_xlate.u_queue.count));
      ar_slot_valid[i] = (i >= dut.u_ar.u_queue.read_ptr)
          ? (32'(i) - 32'(dut.u_ar.u_queue.read_ptr) < 32'(dut.u_ar.u_queue.count))
          : (32'(i) + QUEUE_DEPTH - 32'(dut.u_ar.u_queue.read_ptr) < 32'(dut.u_ar.u_queue.count));
    end
  end

  // Places
  always_comb begin
    watch_state = dut.entry_state_q[watch_entry];
    xlate_places = PLACE_W'(dut.u_xlate.x1_valid_q && !dut.u_xlate.x1_refetch_q
                            && (dut.u_xlate.x1_entry_q == watch_entry))
                   + PLACE_W'(asked_q[REQUESTER_W'(watch_entry)])
                   + PLACE_W'(dut.u_ar.direct_valid_q && (dut.u_ar.direct_entry == watch_entry));
    beat_first = dut.u_route.valid_q && (dut.u_route.id_q == watch_id) && !dut.u_route.last_q;
    beat_last = dut.u_route.valid_q && (dut.u_route.id_q == watch_id) && dut.u_route.last_q;
    data_places = PLACE_W'(dut.u_ar.a1_valid_q && (dut.u_ar.check_entry == watch_entry))
                  + PLACE_W'(dut.u_ar.ar_valid_q && (dut.u_ar.ar_id_q == watch_id))
                  + PLACE_W'(open_q[watch_id]) + PLACE_W'(beat_last);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      xlate_places = xlate_places + PLACE_W'(xlate_slot_valid[i]
          && (dut.u_xlate.u_queue.storage[i].id == REQUESTER_W'(watch_entry)));
      data_places = data_places + PLACE_W'(ar_slot_valid[i]
          && (dut.u_ar.u_queue.storage[i].entry == watch_entry));
    end
    closing = (dut.u_close.state_q != CLOSE_IDLE) && (dut.u_close.entry == 8'(watch_entry));

    refetch_state = dut.u_refetch.state_q;
    refetch_first = dut.u_route.valid_q && (dut.u_route.id_q == ARID_REFETCH)
                    && !dut.u_route.last_q;
    refetch_last = dut.u_route.valid_q && (dut.u_route.id_q == ARID_REFETCH) && dut.u_route.last_q;
    refetch_places = PLACE_W'(dut.u_ar.ar_valid_q && (dut.u_ar.ar_id_q == ARID_REFETCH))
                     + PLACE_W'(open_q[ARID_REFETCH]) + PLACE_W'(refetch_last);
    refetch_closing = (dut.u_close.state_q != CLOSE_IDLE)
                      && (dut.u_close.entry == 8'(FILL_ENTRIES));

    // Marks of the bus close queue
    watch_queued = dut.u_close.queued_q[watch_entry];
    refetch_queued = dut.u_close.queued_q[FILL_ENTRIES];
  end

  // Places of the bus close queue: the places ahead of a place, the write place, and the places
  // where the watched entry and the refetch were last queued
  localparam int unsigned CLOSE_QUEUE_DEPTH = FILL_ENTRIES + 1;

  function automatic logic [8:0] close_ahead(input logic [7:0] place, input logic [7:0] read_ptr);
    return (place >= read_ptr) ? 9'(place - read_ptr)
                               : 9'(place) + 9'(CLOSE_QUEUE_DEPTH) - 9'(read_ptr);
  endfunction

  assign watch_ahead = close_ahead(watch_place_q, dut.u_close.u_queue.read_ptr);
  assign refetch_ahead = close_ahead(refetch_place_q, dut.u_close.u_queue.read_ptr);
  assign close_end = (9'(dut.u_close.u_queue.read_ptr) + 9'(dut.u_close.u_queue.count)
                      >= 9'(CLOSE_QUEUE_DEPTH))
      ? 8'(9'(dut.u_close.u_queue.read_ptr) + 9'(dut.u_close.u_queue.count) - 9'(CLOSE_QUEUE_DEPTH))
      : dut.u_close.u_queue.read_ptr + dut.u_close.u_queue.count;

  always_ff @(posedge clk) begin
    if (dut.u_close.queue_push && (dut.u_close.bus_close_entry == 8'(watch_entry))) begin
      watch_place_q <= dut.u_close.u_queue.write_ptr;
    end
    if (dut.u_close.queue_push && (dut.u_close.bus_close_entry == 8'(FILL_ENTRIES))) begin
      refetch_place_q <= dut.u_close.u_queue.write_ptr;
    end
  end

  // Idle flag for the tag stage's clear point: low in the cycle after an allocation or a
  // refetch is taken, and high only while the watched entry and the refetch entry are free
  logic taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= dut.alloc_fire || (line.refetch_valid && line.refetch_ready);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (taken_q) begin
        assert (!line.miss_idle);
      end
      if (line.miss_idle) begin
        assert (watch_free && (refetch_state == REFETCH_FREE));
        assert (!open_q[watch_id] && !open_q[ARID_REFETCH]);
      end
    end
  end

  // Invariants that make the properties inductive
  always_comb begin
    if (rst_n) begin
      // Queues keep their pointers and credits
      assert (dut.u_xlate.u_queue.count <= 2'(QUEUE_DEPTH));
      assert (dut.u_xlate.u_queue.read_ptr < 2'(QUEUE_DEPTH));
      assert (dut.u_xlate.u_queue.write_ptr == queue_end(
          dut.u_xlate.u_queue.read_ptr, dut.u_xlate.u_queue.count
      ));
      assert (32'(dut.u_xlate.u_queue.count) + 32'(dut.u_xlate.x1_valid_q) <= QUEUE_DEPTH);
      assert (dut.u_ar.u_queue.count <= 2'(QUEUE_DEPTH));
      assert (dut.u_ar.u_queue.read_ptr < 2'(QUEUE_DEPTH));
      assert (dut.u_ar.u_queue.write_ptr == queue_end(
          dut.u_ar.u_queue.read_ptr, dut.u_ar.u_queue.count
      ));
      assert (32'(dut.u_ar.u_queue.count) + 32'(dut.u_ar.a1_valid_q) <= QUEUE_DEPTH);

      // Line bursts are two beats, and a registered beat took its entry's fields
      if (dut.u_ar.ar_valid_q && (!dut.u_ar.ar_id_q[AXI_ID_W-1]
                                  || (dut.u_ar.ar_id_q == ARID_REFETCH))) begin
        assert (dut.u_ar.ar_len_q == 8'd1);
      end
      if (dut.u_route.valid_q && (dut.u_route.id_q == watch_id)) begin
        assert (dut.u_route.entry_wait_q);
        assert (dut.u_route.entry_second_q == dut.u_route.last_q);
      end

      // Watched entry
      if (watch_state == ENTRY_XLATE_WAIT) begin
        assert (xlate_places == PLACE_W'(1));
      end else begin
        assert (xlate_places == '0);
      end
      if (watch_state == ENTRY_DATA) begin
        assert (data_places == PLACE_W'(1));
        if (beat_first) begin
          assert (open_q[watch_id] && last_next_q[watch_id] && !dut.entry_beat_q[watch_entry]);
        end else if (open_q[watch_id]) begin
          assert (last_next_q[watch_id] == dut.entry_beat_q[watch_entry]);
        end else if (beat_last) begin
          assert (dut.entry_beat_q[watch_entry]);
        end else begin
          assert (!dut.entry_beat_q[watch_entry]);
        end
      end else begin
        assert (data_places == '0);
        assert (!beat_first);
      end
      if ((watch_state == ENTRY_XLATE) || (watch_state == ENTRY_XLATE_WAIT)
          || (watch_state == ENTRY_AR)) begin
        assert (!dut.entry_beat_q[watch_entry]);
      end
      if (closing) begin
        assert (watch_state == ENTRY_CLOSE);
      end

      // Bus close queue: the queue keeps its pointers, and a candidate is marked queued only
      // while it waits in CLOSE for a bus error, is not under close, and is held in the place it
      // was queued in
      assert (dut.u_close.u_queue.count <= 8'(CLOSE_QUEUE_DEPTH));
      assert (dut.u_close.u_queue.read_ptr < 8'(CLOSE_QUEUE_DEPTH));
      assert (dut.u_close.u_queue.write_ptr == close_end);
      if (watch_queued) begin
        assert ((watch_state == ENTRY_CLOSE)
                && (dut.entry_close_kind_q[watch_entry] == CLOSE_KIND_BUS) && !closing);
        assert ((watch_place_q < 8'(CLOSE_QUEUE_DEPTH))
                && (watch_ahead < 9'(dut.u_close.u_queue.count)));
        assert (dut.u_close.u_queue.storage[watch_place_q] == 8'(watch_entry));
      end
      if (refetch_queued) begin
        assert ((refetch_state == REFETCH_CLOSE) && (dut.u_refetch.kind_q == REFETCH_KIND_BUS)
                && !refetch_closing);
        assert ((refetch_place_q < 8'(CLOSE_QUEUE_DEPTH))
                && (refetch_ahead < 9'(dut.u_close.u_queue.count)));
        assert (dut.u_close.u_queue.storage[refetch_place_q] == 8'(FILL_ENTRIES));
      end

      // Refetch entry
      if (dut.u_close.state_q != CLOSE_IDLE) begin
        assert (dut.u_close.entry <= 8'(FILL_ENTRIES));
        if (dut.u_close.entry == 8'(FILL_ENTRIES)) begin
          assert (refetch_state == REFETCH_CLOSE);
        end
      end
      if (refetch_state != REFETCH_FREE) begin
        assert (!dut.u_refetch.word_bad);
      end
      if (refetch_state == REFETCH_DATA) begin
        assert (refetch_places == PLACE_W'(1));
        if (refetch_first) begin
          assert (open_q[ARID_REFETCH] && last_next_q[ARID_REFETCH] && !dut.u_refetch.beat_q);
        end else if (open_q[ARID_REFETCH]) begin
          assert (last_next_q[ARID_REFETCH] == dut.u_refetch.beat_q);
        end else if (refetch_last) begin
          assert (dut.u_refetch.beat_q);
        end else begin
          assert (!dut.u_refetch.beat_q);
        end
      end else begin
        assert (refetch_places == '0);
        assert (!refetch_first);
      end

      // A held PENDING belongs to a refetch past its update and before its first R beat, and a
      // refetch close waiting with it is not one of a bus error
      if (dut.u_update.pending_valid_q) begin
        assert ((refetch_state != REFETCH_FREE) && (refetch_state != REFETCH_OWNER));
        assert (!dut.u_refetch.drop_q);
        if ((dut.u_close.state_q == CLOSE_SEND) && (dut.u_close.entry == 8'(FILL_ENTRIES))) begin
          assert (dut.u_close.update_valid);
        end
        if (refetch_state == REFETCH_DATA) begin
          assert (!dut.u_refetch.beat_q);
        end
        if (refetch_state == REFETCH_CLOSE) begin
          assert (dut.u_refetch.kind_q != REFETCH_KIND_BUS);
        end
      end

      // A held refetch close belongs to the entry's last refetch, which has ended, so no PENDING
      // can be sent ahead of it
      if (dut.u_close.update_valid) begin
        assert (dut.u_close.state_q == CLOSE_SEND);
        assert (!dut.u_close.record_valid_q);
      end
      if (dut.u_update.close_valid_q && !dut.u_update.close_fill_q) begin
        assert (refetch_state == REFETCH_FREE);
        assert (!dut.u_update.pending_valid_q);
      end

      // Wait flop, decided a cycle early
      assert (dut.u_update.close_wait_q == (dut.u_update.close_valid_q
                                            && !dut.u_update.close_fill_q
                                            && dut.u_route.valid_q));
    end
  end

  // Refetch order: its PENDING is taken when wanted, its AR is loaded in the first cycle the
  // AR register can take it, and neither its last beat nor its close update is chosen while the
  // PENDING waits
  always_comb begin
    if (rst_n) begin
      if (dut.refetch_update_want) begin
        assert (dut.update_from_refetch);
      end
      if (dut.refetch_ar_want && (!m_axi_arvalid || m_axi_arready)) begin
        assert (dut.refetch_ar_go);
      end
      if (dut.u_update.pending_valid_q) begin
        assert (!(dut.r_done && dut.r_refetch));
        assert (!(dut.update_from_close && dut.close_is_refetch));
      end
      if (dut.u_update.close_valid_q && !dut.u_update.close_fill_q) begin
        assert (line.refetch_ready == dut.u_update.close_send);
      end
    end
  end

  // Bounded response (miss_progress.sby). Under a fair environment every allocated entry is live
  // for at most BOUND cycles after the cycle of its allocation. The bound is the sum of one bound per state of the watched entry, and
  // each state's bound is proved with a measure of the work that can still go ahead of it: the
  // distance to the entry in a round-robin pick, its place in a queue, and what is left of the
  // close under way.
  if (PROGRESS) begin : g_progress
    // Environment bounds
    localparam int unsigned XLATE_LATENCY = 3;  // cycles from the TLB taking a request to its answer
    localparam int unsigned BEAT_LATENCY = 3;  // cycles from the AR, or the first beat, to a beat
    localparam int unsigned R_RUN = 4;  // R beats in consecutive cycles at most

    // Cycles one close takes from its start to the next cycle the engine can start another
    localparam int unsigned CLOSE_SPAN = 2 * R_RUN + 5;
    // Bounds of the states: cycles in the state, counted from 0 in the first cycle
    localparam int unsigned XLATE_BOUND = 3 * (FILL_ENTRIES - 1) + 2;
    localparam int unsigned XLATE_WAIT_BOUND = XLATE_LATENCY + 3;
    localparam int unsigned AR_BOUND = 4 * (FILL_ENTRIES - 1) + 3;
    localparam int unsigned DATA_BOUND = 2 * BEAT_LATENCY + 16;
    localparam int unsigned QUEUED_MEASURE = 4 * CLOSE_SPAN * (FILL_ENTRIES + 1) - 1;
    localparam int unsigned PICKED_MEASURE = 4 * CLOSE_SPAN * FILL_ENTRIES - 1;
    localparam int unsigned CLOSE_BOUND = QUEUED_MEASURE + CLOSE_SPAN;
    // Cycles the entry can have spent before it enters each state
    localparam int unsigned BEFORE_XLATE_WAIT = XLATE_BOUND + 1;
    localparam int unsigned BEFORE_AR = BEFORE_XLATE_WAIT + XLATE_WAIT_BOUND + 1;
    localparam int unsigned BEFORE_DATA = BEFORE_AR + AR_BOUND + 1;
    localparam int unsigned BEFORE_CLOSE = BEFORE_DATA + DATA_BOUND + 1;
    // Cycles from the allocation to the last cycle the entry is live
    localparam int unsigned BOUND = BEFORE_CLOSE + CLOSE_BOUND;
    localparam int unsigned COUNT_W = 13;

    logic [        2:0] state_q;
    logic [COUNT_W-1:0] time_q;
    logic [COUNT_W-1:0] in_state;
    logic [COUNT_W-1:0] age_q;
    logic [COUNT_W-1:0] earlier;
    logic [        2:0] since_pick;
    logic [        2:0] since_pick_q;
    logic               pick_event;
    logic [COUNT_W-1:0] asked_age_q;
    logic [COUNT_W-1:0] beat_age_q;
    logic [COUNT_W-1:0] run_q;
    logic               client_taken_q;
    logic               run_started_q;
    logic [ENTRY_W-1:0] xlate_distance;
    logic [ENTRY_W-1:0] ar_distance;
    logic [ENTRY_W-1:0] close_distance;
    logic [        1:0] ar_place;
    logic               ar_queued;
    logic               xlate_queued;
    logic [COUNT_W-1:0] left;
    logic               watch_waits;
    logic               refetch_last_q;
    logic               refetch_ar_q;
    logic               refetch_ar_q2;
    logic               client_taken_q2;
    logic               ar_stall;
    logic [        2:0] ar_stall_run_q;
    logic [        2:0] ar_stall_prev_q;
    logic [PLACE_W-1:0] refetch_xlate_places;
    logic [        2:0] ar_credit_used;

    // Cycles in the present state, and since the allocation
    assign in_state = (watch_state == state_q) ? time_q : '0;

    always_ff @(posedge clk) begin
      state_q <= watch_state;
      time_q  <= in_state + 1'b1;
      age_q   <= watch_alloc ? '0 : age_q + 1'b1;
    end

    // Cycles since the pick of the watched entry's state last took an entry, or since it entered
    assign pick_event = (watch_state == ENTRY_XLATE) ? dut.x0_fill : dut.a0_go;
    assign since_pick = (in_state == '0) ? '0 : since_pick_q;

    always_ff @(posedge clk) begin
      since_pick_q <= pick_event ? '0 : since_pick + 1'b1;
    end

    // Cycles since the TLB took the watched entry's request, and since its AR or its last beat
    always_ff @(posedge clk) begin
      asked_age_q <= (xlate.req_valid && xlate.req_ready
                      && (xlate.req_id == REQUESTER_W'(watch_entry))) ? '0 : asked_age_q + 1'b1;
      beat_age_q <= (watch_ar || (r_fire && (m_axi_rid == watch_id))) ? '0 : beat_age_q + 1'b1;
    end

    // R beats in a run up to the last cycle, and a descriptor client AR in the last cycle
    always_ff @(posedge clk) begin
      run_started_q <= rst_n;
      if (!rst_n) begin
        run_q <= '0;
        client_taken_q <= 1'b0;
      end else begin
        run_q <= r_fire ? run_q + 1'b1 : '0;
        client_taken_q <= client.ar_valid && client.ar_ready;
      end
    end

    // Fair environment: the TLB, the AR channel and the fault port are always ready, the TLB
    // answers the watched entry and the slave sends its beats within their latencies, a
    // descriptor client AR is followed by a cycle without one, and the R channel rests after
    // R_RUN beats. Refetches, allocations and every answer to other requests stay free.
    always_comb begin
      if (started) begin
        assume (xlate_req_ready);
        assume (m_axi_arready);
        assume (fault_ready);
        if (asked_q[REQUESTER_W'(watch_entry)] && (asked_age_q >= COUNT_W'(XLATE_LATENCY))) begin
          assume (xlate_rsp_valid && (xlate_rsp_id == REQUESTER_W'(watch_entry)));
        end
        if (open_q[watch_id] && (beat_age_q >= COUNT_W'(BEAT_LATENCY))) begin
          assume (m_axi_rvalid && (m_axi_rid == watch_id));
        end
        if (client_taken_q) begin
          assume (!client_ar_valid);
        end
        if (run_q >= COUNT_W'(R_RUN)) begin
          assume (!m_axi_rvalid);
        end
      end
    end

    // The AR queue waits in a cycle in which it holds an AR and the refetch or a client AR takes
    // the AR register; the harness counts such cycles in a row and keeps the last two causes
    assign ar_stall = dut.u_ar.queue_valid && !dut.u_ar.queue_go;

    always_ff @(posedge clk) begin
      refetch_ar_q <= rst_n && dut.refetch_ar_go;
      refetch_ar_q2 <= rst_n && refetch_ar_q;
      client_taken_q2 <= rst_n && client_taken_q;
      ar_stall_run_q <= (rst_n && ar_stall) ? ar_stall_run_q + 1'b1 : '0;
      ar_stall_prev_q <= rst_n ? ar_stall_run_q : '0;
    end

    // A refetch close was the engine's last start, with no other action since
    always_ff @(posedge clk) begin
      if (dut.u_close.state_q == CLOSE_IDLE) begin
        refetch_last_q <= dut.u_close.start && dut.u_close.refetch_first;
      end
    end

    // Places of the refetch's translation request
    always_comb begin
      refetch_xlate_places = PLACE_W'(dut.u_xlate.x1_valid_q && dut.u_xlate.x1_refetch_q)
                             + PLACE_W'(asked_q[FILL_ENTRIES]);
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        refetch_xlate_places = refetch_xlate_places + PLACE_W'(xlate_slot_valid[i]
            && (dut.u_xlate.u_queue.storage[i].id == REQUESTER_W'(FILL_ENTRIES)));
      end
    end

    // Measures
    assign xlate_distance = watch_entry - dut.u_xlate.u_pick.g_rotate.pointer_q;
    assign ar_distance = watch_entry - dut.u_ar.u_pick.g_rotate.pointer_q;
    assign close_distance = watch_entry - dut.u_close.u_pick.g_rotate.pointer_q;
    assign ar_credit_used = 3'(dut.u_ar.u_queue.count) + 3'(dut.u_ar.a1_valid_q);

    always_comb begin
      xlate_queued = 1'b0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (xlate_slot_valid[i]
            && (dut.u_xlate.u_queue.storage[i].id == REQUESTER_W'(watch_entry))) begin
          xlate_queued = 1'b1;
        end
      end
    end

    always_comb begin
      ar_queued = 1'b0;
      ar_place  = '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (ar_slot_valid[i] && (dut.u_ar.u_queue.storage[i].entry == watch_entry)) begin
          ar_queued = 1'b1;
          ar_place = (i >= dut.u_ar.u_queue.read_ptr) ? 2'(i - dut.u_ar.u_queue.read_ptr)
                                                      : 2'(i + QUEUE_DEPTH - dut.u_ar.u_queue.read_ptr);
        end
      end
    end

    // A refetch PENDING that is held, or that the refetch entry can still take before the close
    // hands its update over. It goes out in the first cycle without a completed burst and takes
    // that cycle from the close, at most once per close: once it has gone, the refetch cannot end
    // before its first beat, and that beat's cycle lets the close through.
    logic pending_ahead;

    assign pending_ahead = dut.u_update.pending_valid_q || (refetch_state == REFETCH_FREE)
                           || (refetch_state == REFETCH_OWNER)
                           || ((refetch_state == REFETCH_DATA) && dut.u_refetch.beat_q);

    // Cycles left of the close under way until the engine is idle again
    always_comb begin
      unique case (dut.u_close.state_q)
        2'd1: left = COUNT_W'(2 * R_RUN + 4);
        2'd2: begin
          left = dut.u_route.valid_q ? COUNT_W'(R_RUN + 2) - run_q : COUNT_W'(1);
          if (pending_ahead) begin
            left = left + COUNT_W'(R_RUN + 2);
          end
        end
        default: left = '0;
      endcase
    end

    always_comb begin
      unique case (watch_state)
        ENTRY_XLATE: earlier = '0;
        ENTRY_XLATE_WAIT: earlier = COUNT_W'(BEFORE_XLATE_WAIT);
        ENTRY_AR: earlier = COUNT_W'(BEFORE_AR);
        ENTRY_DATA: earlier = COUNT_W'(BEFORE_DATA);
        default: earlier = COUNT_W'(BEFORE_CLOSE);
      endcase
    end

    assign watch_waits = (watch_state == ENTRY_CLOSE) && !closing;

    always_comb begin
      if (rst_n) begin
        // Every allocated entry frees within BOUND + 1 cycles of its allocation
        assert (watch_state <= ENTRY_CLOSE);
        if (watch_live_q) begin
          assert (age_q <= COUNT_W'(BOUND));
          assert (age_q <= earlier + in_state);
        end

        // The environment's resources: the translation queue holds at most one request, the AR
        // queue waits at most three cycles running, for a client AR, the refetch's AR and a
        // client AR, and its check stage and the queue are full only while it waits, the beat
        // register holds a beat exactly after a beat, the refetch's request is in one place while
        // it translates, and a refetch close is followed by another action of the close engine
        assert (dut.u_xlate.u_queue.count <= 2'd1);
        assert (ar_credit_used <= 3'd3);
        if (ar_credit_used == 3'd3) begin
          assert (ar_stall_run_q != '0);
        end
        if (ar_stall_run_q != '0) begin
          assert (client_taken_q || refetch_ar_q);
        end
        assert (ar_stall_run_q <= 3'd3);
        assert (ar_stall_prev_q <= 3'd3);
        if (ar_stall_run_q != '0) begin
          assert (ar_stall_run_q == ar_stall_prev_q + 1'b1);
        end
        if (ar_stall_run_q == 3'd2) begin
          assert ((refetch_ar_q && client_taken_q2) || (client_taken_q && refetch_ar_q2));
        end
        if (ar_stall_run_q == 3'd3) begin
          assert (client_taken_q && refetch_ar_q2);
        end
        if (refetch_ar_q) begin
          assert ((refetch_state == REFETCH_DATA) && dut.u_ar.ar_valid_q
                  && (dut.u_ar.ar_id_q == ARID_REFETCH));
        end
        if (refetch_ar_q2) begin
          assert ((refetch_state == REFETCH_DATA) && open_q[ARID_REFETCH] && !dut.u_refetch.beat_q
                  && !(dut.u_route.valid_q && (dut.u_route.id_q == ARID_REFETCH)));
        end
        if (run_started_q) begin
          assert (dut.u_route.rready_q);
        end else begin
          assert ((watch_state == 3'd0) && (open_q == '0));
        end
        assert (run_q <= COUNT_W'(R_RUN));
        assert (dut.u_route.valid_q == (run_q != '0));
        assert (!dut.u_refetch.drop_q);
        assert (refetch_xlate_places == PLACE_W'(refetch_state == 3'd4));
        if (refetch_last_q && (dut.u_close.state_q == CLOSE_IDLE)) begin
          assert (refetch_state == REFETCH_FREE);
        end
        if (refetch_last_q && (dut.u_close.state_q != CLOSE_IDLE)) begin
          assert (refetch_closing);
        end

        // Translation pick: one pick at least every third cycle, each one nearer, because a close
        // start and the refetch's request can each hold it for a cycle
        if (watch_state == ENTRY_XLATE) begin
          assert (since_pick <= 3'd2);
          if (since_pick >= 3'd1) begin
            assert ((dut.u_close.state_q == 2'd1)
                    || (dut.u_xlate.x1_valid_q && dut.u_xlate.x1_refetch_q));
          end
          if (since_pick == 3'd2) begin
            assert ((dut.u_close.state_q != CLOSE_IDLE) && (refetch_state == 3'd4));
          end
          assert (32'(in_state) - 32'(since_pick) + 3 * 32'(xlate_distance)
                  <= 3 * (FILL_ENTRIES - 1));
        end

        // Translation: the stage after the pick, the queue, the TLB and the direct stage
        if (watch_state == ENTRY_XLATE_WAIT) begin
          if (dut.u_xlate.x1_valid_q && !dut.u_xlate.x1_refetch_q
              && (dut.u_xlate.x1_entry_q == watch_entry)) begin
            assert (in_state == '0);
          end
          if (xlate_queued) begin
            assert (in_state == COUNT_W'(1));
          end
          if (asked_q[REQUESTER_W'(watch_entry)]) begin
            assert (asked_age_q <= COUNT_W'(XLATE_LATENCY));
            assert (in_state <= asked_age_q + 2'd2);
          end
          assert (in_state <= COUNT_W'(XLATE_WAIT_BOUND));
        end

        // AR pick: one pick at least every fourth cycle, because the AR queue is full only while
        // it waits
        if (watch_state == ENTRY_AR) begin
          assert (since_pick <= ar_stall_prev_q);
          assert (32'(in_state) - 32'(since_pick) + 4 * 32'(ar_distance) <= 4 * (FILL_ENTRIES - 1));
        end

        // Fill: check stage, AR queue, AR register, burst and beat register
        if (watch_state == ENTRY_DATA) begin
          if (dut.u_ar.a1_valid_q && (dut.u_ar.check_entry == watch_entry)) begin
            assert (in_state == '0);
          end
          if (ar_queued) begin
            assert (32'(in_state) + 4 * 32'(ar_place) <= 32'd9 + 32'(ar_stall_run_q));
          end
          if (dut.u_ar.ar_valid_q && (dut.u_ar.ar_id_q == watch_id)) begin
            assert (in_state <= COUNT_W'(13));
          end
          if (open_q[watch_id]) begin
            assert (beat_age_q <= COUNT_W'(BEAT_LATENCY));
            if (last_next_q[watch_id]) begin
              assert (in_state <= COUNT_W'(BEAT_LATENCY + 15) + beat_age_q);
            end else begin
              assert (in_state <= COUNT_W'(14) + beat_age_q);
            end
          end
          if (beat_first) begin
            assert (in_state <= COUNT_W'(BEAT_LATENCY + 15));
          end
          assert (in_state <= COUNT_W'(DATA_BOUND));
        end

        // Close: the engine's remaining work, the turn, and the distance in the round-robin
        // pick or the places ahead in the bus close queue
        assert (dut.u_close.state_q != 2'd3);
        assert (left <= COUNT_W'(CLOSE_SPAN - 1));
        if (watch_queued) begin
          assert (32'(in_state) + 4 * CLOSE_SPAN * 32'(watch_ahead)
                  + 2 * CLOSE_SPAN * 32'(dut.u_close.queue_turn_q) + 32'(left)
                  + CLOSE_SPAN * 32'(!refetch_last_q) <= QUEUED_MEASURE);
        end else if (watch_waits) begin
          assert (32'(in_state) + 4 * CLOSE_SPAN * 32'(close_distance)
                  + 2 * CLOSE_SPAN * 32'(!dut.u_close.queue_turn_q) + 32'(left)
                  + CLOSE_SPAN * 32'(!refetch_last_q) <= PICKED_MEASURE);
        end
        if (closing) begin
          assert (32'(in_state) + 32'(left) <= CLOSE_BOUND);
        end
        if (watch_state == ENTRY_CLOSE) begin
          assert (in_state <= COUNT_W'(CLOSE_BOUND));
        end
      end
    end
  end

  // The environment reaches every step of the watched entry's life
  always_comb begin
    if (rst_n) begin
      cover (watch_fill_freed);
      cover (watch_close_freed);
      cover (watch_close_freed && (dut.entry_close_kind_q[watch_entry] == CLOSE_KIND_BUS));
      cover (watch_ar && watch_reused_q);
      cover (line.miss_idle && watch_reused_q);
      if (!PROGRESS) begin
        cover (ar_fire && (m_axi_arid == ARID_REFETCH));
        cover (r_fire && m_axi_rlast && (m_axi_rid == ARID_REFETCH));
      end
    end
  end
endmodule
