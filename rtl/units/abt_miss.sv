// Miss table and AXI fill engine. Each of the 128 fill entries takes an allocated line through
// translation, one two-beat AR and its R beats, which go straight into the data store, and then
// sets the line state. One more entry refetches a slot after an uncorrectable error, and the
// descriptor client shares the AR channel. Entry fields are kept with SECDED, and an entry whose
// word cannot be corrected drops its fill and leaves its line in ERROR with the data flag.
module abt_miss
  import abt_pkg::*;
  import abt_miss_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           abt_line_if.miss                      line,
           abt_xlate_if.miss                     xlate,
           abt_axi_rd_if.engine                  client,
    output logic                                 m_axi_arvalid,
    input  logic                                 m_axi_arready,
    output logic                [  AXI_ID_W-1:0] m_axi_arid,
    output logic                [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic                [           7:0] m_axi_arlen,
    output logic                [           2:0] m_axi_arsize,
    output logic                [           1:0] m_axi_arburst,
    input  logic                                 m_axi_rvalid,
    output logic                                 m_axi_rready,
    input  logic                [  AXI_ID_W-1:0] m_axi_rid,
    input  logic                [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic                [           1:0] m_axi_rresp,
    input  logic                                 m_axi_rlast,
           abt_stream_if.source                  fault_out,
    output err_count_t                           err_event,
    output perf_count_t                          perf_event
);
  localparam int unsigned COUNT_W = ENTRY_W + 1;
  localparam int unsigned CLOSE_CANDIDATES = FILL_ENTRIES + 1;
  localparam int unsigned CLOSE_INDEX_W = $clog2(CLOSE_CANDIDATES);
  localparam int unsigned META_SOURCES = 6;

  typedef enum logic [2:0] {
    ENTRY_FREE       = 3'd0,
    ENTRY_XLATE      = 3'd1,
    ENTRY_XLATE_WAIT = 3'd2,
    ENTRY_AR         = 3'd3,
    ENTRY_DATA       = 3'd4,
    ENTRY_CLOSE      = 3'd5
  } entry_state_e;

  typedef enum logic [1:0] {
    CLOSE_XLATE = 2'd0,
    CLOSE_BUS   = 2'd1,
    CLOSE_META  = 2'd2
  } close_kind_e;

  // Slot and line VA of an entry, kept in RAM
  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [LINE_VA_W-1:0] line_va;
  } entry_word_t;

  localparam int unsigned ENTRY_WORD_W = $bits(entry_word_t);

  // Entry table
  entry_state_e                        entry_state_q           [FILL_ENTRIES];
  close_kind_e                         entry_close_kind_q      [FILL_ENTRIES];
  logic         [    FILL_ENTRIES-1:0] entry_beat_q;
  logic         [    FILL_ENTRIES-1:0] entry_error_q;
  logic         [    FILL_ENTRIES-1:0] entry_drop_q;
  stored_ref_t                         entry_ref_q             [FILL_ENTRIES];
  logic         [    FILL_ENTRIES-1:0] entry_free;
  logic         [    FILL_ENTRIES-1:0] entry_xlate;
  logic         [    FILL_ENTRIES-1:0] entry_ar;
  logic         [CLOSE_CANDIDATES-1:0] entry_close;

  // Slot owners and recorded physical addresses
  logic                                slot_release;
  logic         [          SLOT_W-1:0] slot_release_slot;
  logic                                pa_good;
  logic         [       LINE_PA_W-1:0] pa_lookup;
  logic                                record;
  logic         [          SLOT_W-1:0] record_slot;
  logic         [       LINE_PA_W-1:0] record_pa;

  // Allocation
  logic                                alloc_found;
  logic         [         ENTRY_W-1:0] alloc_entry;
  logic                                alloc_fire;
  logic                                alloc_direct;
  logic         [         COUNT_W-1:0] free_count_q;
  logic                                fill_freed;
  logic                                close_freed;
  logic         [      ECC_WORD_W-1:0] alloc_ref_code;
  logic         [      ECC_WORD_W-1:0] alloc_word_code;

  // Entry word RAM, shared by translation issue and entry close
  logic                                word_read;
  logic         [         ENTRY_W-1:0] word_raddr;
  logic         [      ECC_WORD_W-1:0] word_rdata;
  logic         [      ECC_DATA_W-1:0] word_data;
  logic                                word_bad;
  entry_word_t                         word_fields;

  // Translation issue
  logic                                x0_fill;
  logic         [         ENTRY_W-1:0] x_entry;
  logic                                x0_refetch;
  logic                                x1_meta;
  logic         [         ENTRY_W-1:0] x1_entry;

  // Translation response
  logic                                rsp_fill;
  logic         [         ENTRY_W-1:0] rsp_entry;

  // AR issue of fills
  logic                                direct_go;
  logic                                direct_park;
  logic                                direct_meta;
  logic         [         ENTRY_W-1:0] direct_entry;
  logic                                a0_go;
  logic         [         ENTRY_W-1:0] a_entry;
  logic         [         ENTRY_W-1:0] a1_entry;
  logic                                a1_meta;
  logic                                refetch_ar_go;

  // R beats
  logic         [         ENTRY_W-1:0] r_next_entry;
  logic         [         ENTRY_W-1:0] r_entry;
  logic                                r_valid;
  logic                                r_fill;
  logic                                r_refetch;
  logic                                r_error;
  logic                                r_last;
  logic                                r_drop;
  logic                                r_new_drop;
  logic                                r_line_error;
  logic                                r_done;
  logic         [          SLOT_W-1:0] r_slot;

  // Line state updates
  logic                                update_from_r;
  logic                                update_from_close;
  logic                                update_from_refetch;
  logic                                close_release;
  logic         [          SLOT_W-1:0] close_release_slot;
  logic                                held_update;
  logic                                refetch_close_wait;
  logic                                r_next_valid;

  // Nothing allocated, for the tag stage's clear point
  logic                                idle_q;

  // Refetch entry
  logic         [          SLOT_W-1:0] refetch_slot;
  logic                                refetch_owned;
  logic                                refetch_update_want;
  logic                                refetch_xlate_want;
  logic         [       LINE_VA_W-1:0] refetch_va;
  logic                                refetch_rsp;
  logic                                refetch_ar_want;
  logic         [       LINE_PA_W-1:0] refetch_pa;
  logic                                refetch_beat_wait;
  logic                                refetch_beat_second;
  logic                                refetch_beat_drop;
  logic                                refetch_error_held;
  logic                                refetch_close;
  logic                                refetch_close_bus;
  logic                                refetch_close_xlate;
  logic                                refetch_slot_good;
  logic                                refetch_va_good;
  logic                                refetch_lost;

  // Entry close: line ERROR and fault record
  logic                                close_word_read;
  logic         [         ENTRY_W-1:0] close_word_entry;
  logic         [   CLOSE_INDEX_W-1:0] close_entry;
  logic                                close_bus;
  logic         [   CLOSE_INDEX_W-1:0] close_bus_entry;
  logic                                close_is_refetch;
  close_kind_e                         close_kind;
  logic         [      ECC_DATA_W-1:0] close_ref_data;
  logic                                close_ref_bad;
  entry_ref_t                          close_ref;
  logic                                close_update_valid;
  logic         [          SLOT_W-1:0] close_update_slot;
  logic                                close_update_xlate;
  logic                                close_update_data_error;
  logic                                close_done;
  logic                                close_meta;

  // Corrections need no action
  logic                                word_corrected;
  logic                                close_ref_corrected;

  // Events
  logic         [    META_SOURCES-1:0] meta_sources;
  err_count_t                          err_event_q;
  perf_count_t                         perf_event_q;

  always_comb begin
    for (int e = 0; e < FILL_ENTRIES; e++) begin
      entry_free[e] = (entry_state_q[e] == ENTRY_FREE);
      entry_xlate[e] = (entry_state_q[e] == ENTRY_XLATE);
      entry_ar[e] = (entry_state_q[e] == ENTRY_AR);
      entry_close[e] = (entry_state_q[e] == ENTRY_CLOSE);
    end
    entry_close[FILL_ENTRIES] = refetch_close;
  end

  // Allocation
  abt_miss_pick #(
      .WIDTH (FILL_ENTRIES),
      .ROTATE(1'b0)
  ) u_free_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(entry_free),
      .take(alloc_fire),
      .found(alloc_found),
      .index(alloc_entry)
  );

  assign line.alloc_ready = alloc_found;
  assign alloc_fire = line.alloc_valid && alloc_found;

  // Free entries are counted so that the tag stage can claim a victim a cycle ahead
  assign fill_freed = r_fill && r_last && !r_drop && !r_line_error;
  assign close_freed = close_done && !close_is_refetch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count_q <= COUNT_W'(FILL_ENTRIES);
    end else begin
      free_count_q <= free_count_q - COUNT_W'(alloc_fire) + COUNT_W'(fill_freed)
                      + COUNT_W'(close_freed);
    end
  end

  assign line.alloc_spare = free_count_q >= COUNT_W'(2);

  abt_secded_enc u_ref_enc (
      .data(ECC_DATA_W'({line.alloc_line_va[PAGE_LINE_W-1:0], line.alloc_slot})),
      .code(alloc_ref_code)
  );

  abt_secded_enc u_word_enc (
      .data(ECC_DATA_W'({line.alloc_slot, line.alloc_line_va})),
      .code(alloc_word_code)
  );

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      entry_ref_q[alloc_entry] <= ref_store(alloc_ref_code);
    end
  end

  abt_ram_1r1w #(
      .DEPTH(FILL_ENTRIES),
      .WIDTH(ECC_WORD_W)
  ) u_word_ram (
      .clk  (clk),
      .read (word_read),
      .raddr(word_raddr),
      .rdata(word_rdata),
      .write(alloc_fire),
      .waddr(alloc_entry),
      .wdata(alloc_word_code)
  );

  abt_secded_dec u_word_dec (
      .code(word_rdata),
      .data(word_data),
      .single_error(word_corrected),
      .double_error(word_bad)
  );

  assign word_fields = word_data[ENTRY_WORD_W-1:0];
  assign word_read   = x0_fill || close_word_read;
  assign word_raddr  = close_word_read ? close_word_entry : x_entry;

  // Translation requests
  abt_miss_xlate u_xlate (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_offer(alloc_fire),
      .alloc_entry(alloc_entry),
      .alloc_vpn(line.alloc_line_va[LINE_VA_W-1:PAGE_LINE_W]),
      .alloc_direct(alloc_direct),
      .waiting(entry_xlate),
      .word_busy(close_word_read),
      .word_read(x0_fill),
      .word_entry(x_entry),
      .word_bad(word_bad),
      .word_vpn(word_fields.line_va[LINE_VA_W-1:PAGE_LINE_W]),
      .meta_error(x1_meta),
      .meta_entry(x1_entry),
      .refetch_want(refetch_xlate_want),
      .refetch_go(x0_refetch),
      .refetch_vpn(refetch_va[LINE_VA_W-1:PAGE_LINE_W]),
      .req_valid(xlate.req_valid),
      .req_ready(xlate.req_ready),
      .req_id(xlate.req_id),
      .req_vpn(xlate.req_vpn)
  );

  // Translation responses
  assign rsp_entry = xlate.rsp_id[ENTRY_W-1:0];
  assign rsp_fill = xlate.rsp_valid && !xlate.rsp_id[REQUESTER_W-1]
                    && (entry_state_q[rsp_entry] == ENTRY_XLATE_WAIT);
  assign refetch_rsp = xlate.rsp_valid && (xlate.rsp_id == REQUESTER_W'(FILL_ENTRIES));

  // AR issue and the AR channel
  abt_miss_ar u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .rsp_valid(rsp_fill && !xlate.rsp_fault),
      .rsp_entry(rsp_entry),
      .rsp_ppn(xlate.rsp_ppn),
      .rsp_ref(entry_ref_q[rsp_entry]),
      .direct_go(direct_go),
      .direct_park(direct_park),
      .direct_meta(direct_meta),
      .direct_entry(direct_entry),
      .waiting(entry_ar),
      .pick_go(a0_go),
      .pick_entry(a_entry),
      .check_entry(a1_entry),
      .check_ref(entry_ref_q[a1_entry]),
      .check_meta(a1_meta),
      .record(record),
      .record_slot(record_slot),
      .record_pa(record_pa),
      .refetch_want(refetch_ar_want),
      .refetch_go(refetch_ar_go),
      .refetch_pa(refetch_pa),
      .client_valid(client.ar_valid),
      .client_ready(client.ar_ready),
      .client_id(client.ar_id),
      .client_addr(client.ar_addr),
      .client_len(client.ar_len),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst)
  );

  // Slot table; a fill records its address as its AR is loaded, and a closed fill releases its
  // slot as the ERROR leaves
  assign slot_release = (update_from_r && r_fill) || close_release;
  assign slot_release_slot = update_from_r ? r_slot : close_release_slot;

  abt_miss_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc_fire),
      .alloc_slot(line.alloc_slot),
      .release_owner(slot_release),
      .release_slot(slot_release_slot),
      .record(record),
      .record_slot(record_slot),
      .record_pa(record_pa),
      .query_slot(refetch_slot),
      .query_owned(refetch_owned),
      .lookup(update_from_refetch),
      .lookup_good(pa_good),
      .lookup_pa(pa_lookup)
  );

  // R channel
  abt_miss_route #(
      .ENTRIES(FILL_ENTRIES)
  ) u_route (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .next_entry(r_next_entry),
      .next_wait(entry_state_q[r_next_entry] == ENTRY_DATA),
      .next_ref(entry_ref_q[r_next_entry]),
      .next_second(entry_beat_q[r_next_entry]),
      .next_error_held(entry_error_q[r_next_entry]),
      .next_drop_held(entry_drop_q[r_next_entry]),
      .entry(r_entry),
      .refetch_wait(refetch_beat_wait),
      .refetch_second(refetch_beat_second),
      .refetch_drop(refetch_beat_drop),
      .refetch_error_held(refetch_error_held),
      .refetch_slot(refetch_slot),
      .beat_valid(r_valid),
      .fill_beat(r_fill),
      .refetch_beat(r_refetch),
      .beat_error(r_error),
      .beat_last(r_last),
      .beat_drop(r_drop),
      .beat_new_drop(r_new_drop),
      .burst_error(r_line_error),
      .burst_done(r_done),
      .beat_slot(r_slot),
      .fill_valid(line.fill_valid),
      .fill_slot(line.fill_slot),
      .fill_half(line.fill_half),
      .fill_data(line.fill_data),
      .client_valid(client.r_valid),
      .client_id(client.r_id),
      .client_data(client.r_data),
      .client_resp(client.r_resp),
      .client_last(client.r_last)
  );

  // Line state updates. The refetch's AR does not wait for its PENDING to go out. The PENDING
  // leaves at the latest with the refetch's first R beat, a cycle without a completed burst, so
  // it still reaches the tag stage ahead of the refetch's READY or ERROR.

  assign update_from_r = r_done;
  assign r_next_valid  = m_axi_rvalid && m_axi_rready;

  abt_miss_update u_update (
      .clk(clk),
      .rst_n(rst_n),
      .burst_done(r_done),
      .beat_next(r_next_valid),
      .burst_slot(r_slot),
      .burst_error(r_line_error),
      .close_valid(close_update_valid),
      .close_taken(update_from_close),
      .close_slot(close_update_slot),
      .close_xlate(close_update_xlate),
      .close_data_error(close_update_data_error),
      .close_fill(!close_is_refetch),
      .close_release(close_release),
      .close_release_slot(close_release_slot),
      .refetch_want(refetch_update_want),
      .refetch_taken(update_from_refetch),
      .refetch_slot(refetch_slot),
      .held_valid(held_update),
      .refetch_close_wait(refetch_close_wait),
      .update_valid(line.update_valid),
      .update_index(line.update_index),
      .update_state(line.update_state),
      .update_xlate(line.update_xlate),
      .update_data_error(line.update_data_error)
  );

  // Idle flag for the tag stage's clear point. It counts this cycle's allocation and refetch
  // request, so it is low from the cycle after either is taken. A held close or refetch update
  // counts too, because it reaches the tag stage a cycle after its entry is free.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= &entry_free && !alloc_fire && line.refetch_ready && !line.refetch_valid
                && !held_update;
    end
  end

  assign line.miss_idle = idle_q;

  // Fill entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < FILL_ENTRIES; e++) begin
        entry_state_q[e] <= ENTRY_FREE;
        entry_close_kind_q[e] <= CLOSE_XLATE;
      end
      entry_beat_q  <= '0;
      entry_error_q <= '0;
      entry_drop_q  <= '0;
    end else begin
      for (int e = 0; e < FILL_ENTRIES; e++) begin
        if (alloc_fire && (alloc_entry == ENTRY_W'(e))) begin
          entry_state_q[e] <= alloc_direct ? ENTRY_XLATE_WAIT : ENTRY_XLATE;
          entry_beat_q[e]  <= 1'b0;
          entry_error_q[e] <= 1'b0;
          entry_drop_q[e]  <= 1'b0;
        end

        if (x0_fill && (x_entry == ENTRY_W'(e))) begin
          entry_state_q[e] <= ENTRY_XLATE_WAIT;
        end

        if (x1_meta && (x1_entry == ENTRY_W'(e))) begin
          entry_state_q[e] <= ENTRY_CLOSE;
          entry_close_kind_q[e] <= CLOSE_META;
        end

        // A good translation stays in XLATE_WAIT for the direct stage, which decides
        if (rsp_fill && xlate.rsp_fault && (rsp_entry == ENTRY_W'(e))) begin
          entry_state_q[e] <= ENTRY_CLOSE;
          entry_close_kind_q[e] <= CLOSE_XLATE;
        end

        if (direct_entry == ENTRY_W'(e)) begin
          if (direct_go) begin
            entry_state_q[e] <= ENTRY_DATA;
          end
          if (direct_park) begin
            entry_state_q[e] <= ENTRY_AR;
          end
          if (direct_meta) begin
            entry_state_q[e] <= ENTRY_CLOSE;
            entry_close_kind_q[e] <= CLOSE_META;
          end
        end

        if (a0_go && (a_entry == ENTRY_W'(e))) begin
          entry_state_q[e] <= ENTRY_DATA;
        end

        if (a1_meta && (a1_entry == ENTRY_W'(e))) begin
          entry_state_q[e] <= ENTRY_CLOSE;
          entry_close_kind_q[e] <= CLOSE_META;
        end

        if (r_fill && (r_entry == ENTRY_W'(e))) begin
          entry_beat_q[e]  <= 1'b1;
          entry_error_q[e] <= entry_error_q[e] || r_error;
          entry_drop_q[e]  <= r_drop;
          if (r_last) begin
            if (r_drop) begin
              entry_state_q[e] <= ENTRY_CLOSE;
              entry_close_kind_q[e] <= CLOSE_META;
            end else if (r_line_error) begin
              entry_state_q[e] <= ENTRY_CLOSE;
              entry_close_kind_q[e] <= CLOSE_BUS;
            end else begin
              entry_state_q[e] <= ENTRY_FREE;
            end
          end
        end

        if (close_done && (close_entry == CLOSE_INDEX_W'(e))) begin
          entry_state_q[e] <= ENTRY_FREE;
        end
      end
    end
  end

  // Refetch entry
  abt_miss_refetch u_refetch (
      .clk(clk),
      .rst_n(rst_n),
      .request_valid(line.refetch_valid),
      .request_ready(line.refetch_ready),
      .request_slot(line.refetch_slot),
      .request_va(line.refetch_line_va),
      .request_va_bad(line.refetch_va_bad),
      .close_wait(refetch_close_wait),
      .slot(refetch_slot),
      .slot_owned(refetch_owned),
      .pa_good(pa_good),
      .pa_lookup(pa_lookup),
      .update_want(refetch_update_want),
      .update_taken(update_from_refetch),
      .xlate_want(refetch_xlate_want),
      .xlate_go(x0_refetch),
      .line_va(refetch_va),
      .rsp_valid(refetch_rsp),
      .rsp_fault(xlate.rsp_fault),
      .rsp_ppn(xlate.rsp_ppn),
      .ar_want(refetch_ar_want),
      .ar_go(refetch_ar_go),
      .ar_line_pa(refetch_pa),
      .beat_wait(refetch_beat_wait),
      .beat_valid(r_refetch),
      .beat_error(r_error),
      .beat_second(refetch_beat_second),
      .beat_drop(refetch_beat_drop),
      .beat_error_held(refetch_error_held),
      .close_request(refetch_close),
      .close_bus(refetch_close_bus),
      .close_xlate(refetch_close_xlate),
      .close_slot_good(refetch_slot_good),
      .close_va_good(refetch_va_good),
      .close_done(close_done && close_is_refetch),
      .lost(refetch_lost)
  );

  // Entry close: read the entry word, then set the line ERROR and send the fault record
  assign close_is_refetch = close_entry[ENTRY_W];
  assign close_kind = entry_close_kind_q[close_entry[ENTRY_W-1:0]];

  abt_secded_dec u_close_ref_dec (
      .code(ref_code(entry_ref_q[close_entry[ENTRY_W-1:0]])),
      .data(close_ref_data),
      .single_error(close_ref_corrected),
      .double_error(close_ref_bad)
  );

  assign close_ref = close_ref_data[REF_W-1:0];

  // A burst that ends with a bus error closes its entry, a fill or the refetch, at the next edge
  assign close_bus = r_done && r_line_error;
  assign close_bus_entry = r_refetch ? CLOSE_INDEX_W'(FILL_ENTRIES) : CLOSE_INDEX_W'(r_entry);

  abt_miss_close #(
      .ENTRIES(FILL_ENTRIES)
  ) u_close (
      .clk(clk),
      .rst_n(rst_n),
      .request(entry_close),
      .bus_close(close_bus),
      .bus_close_entry(close_bus_entry),
      .word_read(close_word_read),
      .word_entry(close_word_entry),
      .entry(close_entry),
      .kind_bus(close_is_refetch ? refetch_close_bus : close_kind == CLOSE_BUS),
      .kind_xlate(close_is_refetch ? refetch_close_xlate : close_kind == CLOSE_XLATE),
      .slot_good(close_is_refetch ? refetch_slot_good : !close_ref_bad),
      .slot_flops(close_is_refetch ? refetch_slot : close_ref.slot),
      .word_good(close_is_refetch ? refetch_va_good : !word_bad),
      .word_slot(close_is_refetch ? refetch_slot : word_fields.slot),
      .word_va(close_is_refetch ? refetch_va : word_fields.line_va),
      .update_valid(close_update_valid),
      .update_ready(update_from_close),
      .update_slot(close_update_slot),
      .update_xlate(close_update_xlate),
      .update_data_error(close_update_data_error),
      .fault_out(fault_out),
      .done(close_done),
      .meta_error(close_meta)
  );

  // Events; uncorrectable words found in one cycle are each counted. The refetch entry's own
  // word is counted when it is lost, so its close counts nothing more, and a VA from a bad tag
  // is no miss-entry error.
  assign meta_sources = {
    x1_meta, direct_meta, a1_meta, r_new_drop, refetch_lost, close_meta && !close_is_refetch
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_event_q  <= '0;
      perf_event_q <= '0;
    end else begin
      err_event_q <= '0;
      err_event_q[CNT_BUS_ERROR] <= EVENT_W'(r_done && r_line_error);
      err_event_q[CNT_REFETCH] <= EVENT_W'(update_from_refetch);
      err_event_q[CNT_META_ERROR] <= EVENT_W'($countones(meta_sources));
      perf_event_q <= '0;
      perf_event_q[PERF_RBEATS] <= EVENT_W'(r_valid);
    end
  end

  assign err_event  = err_event_q;
  assign perf_event = perf_event_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Padding bits carry no information and corrections are silent
  logic unused_bits;
  assign unused_bits = ^{word_corrected, close_ref_corrected, word_data[ECC_DATA_W-1:ENTRY_WORD_W],
                         close_ref_data[ECC_DATA_W-1:REF_W], close_ref.page_line,
                         alloc_ref_code[ECC_DATA_W-1:REF_W]};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
