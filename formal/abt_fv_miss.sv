// Miss table with an AXI slave, a micro-TLB and a descriptor client; one watched fill entry is
// followed from allocation to free and its burst from AR to last beat
module abt_fv_miss
  import abt_pkg::*;
  import abt_miss_pkg::*;
#(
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
  localparam logic [2:0] REFETCH_DATA = 3'd6;
  localparam logic [2:0] REFETCH_CLOSE = 3'd7;
  localparam logic [1:0] CLOSE_IDLE = 2'd0;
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

      // A candidate is marked queued only while it waits in CLOSE for a bus error and is not
      // under close
      if (watch_queued) begin
        assert ((watch_state == ENTRY_CLOSE)
                && (dut.entry_close_kind_q[watch_entry] == CLOSE_KIND_BUS) && !closing);
      end
      if (refetch_queued) begin
        assert ((refetch_state == REFETCH_CLOSE) && (dut.u_refetch.kind_q == REFETCH_KIND_BUS)
                && !refetch_closing);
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
    end
  end

  // The environment reaches every step of the watched entry's life
  always_comb begin
    if (rst_n) begin
      cover (watch_fill_freed);
      cover (watch_close_freed);
      cover (watch_ar && watch_reused_q);
      cover (ar_fire && (m_axi_arid == ARID_REFETCH));
      cover (r_fire && m_axi_rlast && (m_axi_rid == ARID_REFETCH));
    end
  end
endmodule
