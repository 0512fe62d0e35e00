// Miss table and AXI fill engine. Each of the 128 fill entries takes an allocated line through
// translation, one two-beat AR and its R beats, which go straight into the data store, and then
// sets the line state. One more entry refetches a slot after an uncorrectable error, and the
// descriptor client shares the AR channel. Entry fields are kept with SECDED, and an entry whose
// word cannot be corrected drops its fill and leaves its line in ERROR with the data flag.
module abt_miss
  import abt_pkg::*;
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
  localparam int unsigned ENTRY_W = $clog2(FILL_ENTRIES);
  localparam int unsigned COUNT_W = ENTRY_W + 1;
  localparam int unsigned REQUESTER_W = 8;
  localparam int unsigned PAGE_OFS_W = 12;
  localparam int unsigned PAGE_LINE_W = PAGE_OFS_W - LINE_OFS_W;
  localparam int unsigned ECC_DATA_W = 64;
  localparam int unsigned ECC_CHECK_W = ECC_WORD_W - ECC_DATA_W;
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CLOSE_CANDIDATES = FILL_ENTRIES + 1;
  localparam int unsigned CLOSE_INDEX_W = $clog2(CLOSE_CANDIDATES);
  localparam logic [REQUESTER_W-1:0] REFETCH_REQUESTER = REQUESTER_W'(FILL_ENTRIES);
  localparam logic [2:0] AR_SIZE_64B = 3'd6;
  localparam logic [1:0] AR_BURST_INCR = 2'b01;
  localparam logic [7:0] AR_LEN_LINE = 8'd1;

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

  // Slot and line-in-page of an entry, kept in flops beside its check bits. The slot is also
  // in the RAM word, so a line can still be closed when one copy cannot be corrected
  typedef struct packed {
    logic [PAGE_LINE_W-1:0] page_line;
    logic [SLOT_W-1:0]      slot;
  } entry_ref_t;

  // Slot and line VA of an entry, kept in RAM
  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [LINE_VA_W-1:0] line_va;
  } entry_word_t;

  typedef struct packed {
    logic [REQUESTER_W-1:0] id;
    logic [VPN_W-1:0]       vpn;
  } xlate_req_t;

  typedef struct packed {
    logic [ENTRY_W-1:0]   entry;
    logic [LINE_PA_W-1:0] line_pa;
  } fill_ar_t;

  localparam int unsigned REF_W = $bits(entry_ref_t);
  localparam int unsigned STORED_REF_W = ECC_CHECK_W + REF_W;
  localparam int unsigned ENTRY_WORD_W = $bits(entry_word_t);

  // Reference words held in flops keep only their check and data bits; the zero padding is
  // put back for the decoder
  function automatic logic [ECC_WORD_W-1:0] ref_code(input logic [STORED_REF_W-1:0] stored);
    return {stored[STORED_REF_W-1:REF_W], (ECC_DATA_W - REF_W)'(0), stored[REF_W-1:0]};
  endfunction

  // Entry table
  entry_state_e                        entry_state_q           [FILL_ENTRIES];
  close_kind_e                         entry_close_kind_q      [FILL_ENTRIES];
  logic         [    FILL_ENTRIES-1:0] entry_beat_q;
  logic         [    FILL_ENTRIES-1:0] entry_error_q;
  logic         [    FILL_ENTRIES-1:0] entry_drop_q;
  logic         [    STORED_REF_W-1:0] entry_ref_q             [FILL_ENTRIES];
  logic         [    FILL_ENTRIES-1:0] entry_free;
  logic         [    FILL_ENTRIES-1:0] entry_xlate;
  logic         [    FILL_ENTRIES-1:0] entry_ar;
  logic         [CLOSE_CANDIDATES-1:0] entry_close;

  // Slot owners and recorded physical addresses
  logic                                slot_release;
  logic         [          SLOT_W-1:0] slot_release_slot;
  logic                                pa_good;
  logic         [       LINE_PA_W-1:0] pa_lookup;

  // Allocation
  logic                                alloc_found;
  logic         [         ENTRY_W-1:0] alloc_entry;
  logic                                alloc_fire;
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
  logic                                x_found;
  logic         [         ENTRY_W-1:0] x_entry;
  logic                                x_credit;
  logic                                x0_refetch;
  logic                                x0_fill;
  logic                                x1_valid_q;
  logic                                x1_refetch_q;
  logic         [         ENTRY_W-1:0] x1_entry_q;
  logic                                x1_push;
  logic                                x1_meta;
  xlate_req_t                          x1_request;
  xlate_req_t                          xq_out;
  logic         [   QUEUE_COUNT_W-1:0] xq_count;

  // Translation response
  logic                                rsp_fill;
  logic         [         ENTRY_W-1:0] rsp_entry;
  logic         [      ECC_WORD_W-1:0] rsp_ppn_code;

  // AR issue of fills
  logic                                a_found;
  logic         [         ENTRY_W-1:0] a_entry;
  logic                                a_credit;
  logic                                a0_go;
  logic                                a1_valid_q;
  logic         [         ENTRY_W-1:0] a1_entry_q;
  logic         [      ECC_WORD_W-1:0] ppn_rdata;
  logic         [      ECC_DATA_W-1:0] ppn_data;
  logic                                ppn_bad;
  logic         [      ECC_DATA_W-1:0] a1_ref_data;
  logic                                a1_ref_bad;
  entry_ref_t                          a1_ref;
  logic         [       LINE_PA_W-1:0] a1_line_pa;
  logic                                a1_push;
  logic                                a1_meta;
  fill_ar_t                            aq_out;
  logic                                aq_valid;
  logic         [   QUEUE_COUNT_W-1:0] aq_count;

  // AR channel
  logic                                ar_valid_q;
  logic         [        AXI_ID_W-1:0] ar_id_q;
  logic         [      AXI_ADDR_W-1:0] ar_addr_q;
  logic         [                 7:0] ar_len_q;
  logic         [                 2:0] ar_size_q;
  logic         [                 1:0] ar_burst_q;
  logic                                ar_load;
  logic                                refetch_ar_go;
  logic                                client_ar_go;
  logic                                fill_ar_go;

  // R beats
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
  logic                                update_valid_q;
  logic         [          SLOT_W-1:0] update_slot_q;
  line_state_e                         update_state_q;
  logic                                update_xlate_q;
  logic                                update_data_error_q;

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

  // Corrected words and queue space need no action
  logic                                word_corrected;
  logic                                ppn_corrected;
  logic                                a1_ref_corrected;
  logic                                close_ref_corrected;
  logic                                xq_ready;
  logic                                aq_ready;

  // Events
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
      entry_ref_q[alloc_entry] <= {
        alloc_ref_code[ECC_WORD_W-1:ECC_DATA_W], alloc_ref_code[REF_W-1:0]
      };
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

  // Translation issue: pick, read the line VA, queue the request
  abt_miss_pick #(
      .WIDTH (FILL_ENTRIES),
      .ROTATE(1'b1)
  ) u_xlate_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(entry_xlate),
      .take(x0_fill),
      .found(x_found),
      .index(x_entry)
  );

  assign x_credit = (QUEUE_COUNT_W'(xq_count) + QUEUE_COUNT_W'(x1_valid_q)) < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign x0_refetch = refetch_xlate_want && x_credit;
  assign x0_fill = !x0_refetch && x_found && x_credit && !close_word_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x1_valid_q <= 1'b0;
    end else begin
      x1_valid_q <= x0_refetch || x0_fill;
    end
  end

  always_ff @(posedge clk) begin
    x1_refetch_q <= x0_refetch;
    x1_entry_q   <= x_entry;
  end

  assign x1_meta = x1_valid_q && !x1_refetch_q && word_bad;
  assign x1_push = x1_valid_q && !x1_meta;

  always_comb begin
    if (x1_refetch_q) begin
      x1_request.id  = REFETCH_REQUESTER;
      x1_request.vpn = refetch_va[LINE_VA_W-1:PAGE_LINE_W];
    end else begin
      x1_request.id  = REQUESTER_W'(x1_entry_q);
      x1_request.vpn = word_fields.line_va[LINE_VA_W-1:PAGE_LINE_W];
    end
  end

  abt_fifo #(
      .payload_t(xlate_req_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_xlate_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(x1_push),
      .in_ready(xq_ready),
      .in_data(x1_request),
      .out_valid(xlate.req_valid),
      .out_ready(xlate.req_ready),
      .out_data(xq_out),
      .count(xq_count)
  );

  assign xlate.req_id = xq_out.id;
  assign xlate.req_vpn = xq_out.vpn;

  // Translation response
  assign rsp_entry = xlate.rsp_id[ENTRY_W-1:0];
  assign rsp_fill = xlate.rsp_valid && !xlate.rsp_id[REQUESTER_W-1]
                    && (entry_state_q[rsp_entry] == ENTRY_XLATE_WAIT);
  assign refetch_rsp = xlate.rsp_valid && (xlate.rsp_id == REFETCH_REQUESTER);

  abt_secded_enc u_ppn_enc (
      .data(ECC_DATA_W'(xlate.rsp_ppn)),
      .code(rsp_ppn_code)
  );

  abt_ram_1r1w #(
      .DEPTH(FILL_ENTRIES),
      .WIDTH(ECC_WORD_W)
  ) u_ppn_ram (
      .clk  (clk),
      .read (a0_go),
      .raddr(a_entry),
      .rdata(ppn_rdata),
      .write(rsp_fill && !xlate.rsp_fault),
      .waddr(rsp_entry),
      .wdata(rsp_ppn_code)
  );

  // AR issue of fills: pick, read the page, record the slot address, queue the AR
  abt_miss_pick #(
      .WIDTH (FILL_ENTRIES),
      .ROTATE(1'b1)
  ) u_ar_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(entry_ar),
      .take(a0_go),
      .found(a_found),
      .index(a_entry)
  );

  assign a_credit = (QUEUE_COUNT_W'(aq_count) + QUEUE_COUNT_W'(a1_valid_q)) < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign a0_go = a_found && a_credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a1_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= a0_go;
    end
  end

  always_ff @(posedge clk) begin
    a1_entry_q <= a_entry;
  end

  abt_secded_dec u_ppn_dec (
      .code(ppn_rdata),
      .data(ppn_data),
      .single_error(ppn_corrected),
      .double_error(ppn_bad)
  );

  abt_secded_dec u_a1_ref_dec (
      .code(ref_code(entry_ref_q[a1_entry_q])),
      .data(a1_ref_data),
      .single_error(a1_ref_corrected),
      .double_error(a1_ref_bad)
  );

  assign a1_ref = a1_ref_data[REF_W-1:0];
  assign a1_line_pa = {ppn_data[PPN_W-1:0], a1_ref.page_line};
  assign a1_meta = a1_valid_q && (ppn_bad || a1_ref_bad);
  assign a1_push = a1_valid_q && !a1_meta;

  abt_fifo #(
      .payload_t(fill_ar_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_ar_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(a1_push),
      .in_ready(aq_ready),
      .in_data({a1_entry_q, a1_line_pa}),
      .out_valid(aq_valid),
      .out_ready(fill_ar_go),
      .out_data(aq_out),
      .count(aq_count)
  );

  // Slot table; a fill records its address as its AR is queued
  assign slot_release = (update_from_r && r_fill) || (update_from_close && !close_is_refetch);
  assign slot_release_slot = update_from_r ? r_slot : close_update_slot;

  abt_miss_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc_fire),
      .alloc_slot(line.alloc_slot),
      .release_owner(slot_release),
      .release_slot(slot_release_slot),
      .record(a1_push),
      .record_slot(a1_ref.slot),
      .record_pa(a1_line_pa),
      .query_slot(refetch_slot),
      .query_owned(refetch_owned),
      .lookup(update_from_refetch),
      .lookup_good(pa_good),
      .lookup_pa(pa_lookup)
  );

  // AR channel: refetch, then the descriptor client, then fills
  assign ar_load = !ar_valid_q || m_axi_arready;
  assign refetch_ar_go = ar_load && refetch_ar_want;
  assign client_ar_go = ar_load && !refetch_ar_want && client.ar_valid;
  assign fill_ar_go = ar_load && !refetch_ar_want && !client.ar_valid && aq_valid;
  assign client.ar_ready = ar_load && !refetch_ar_want;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
      ar_size_q <= '0;
      ar_burst_q <= '0;
    end else if (ar_load) begin
      ar_valid_q <= refetch_ar_go || client_ar_go || fill_ar_go;
      ar_size_q  <= AR_SIZE_64B;
      ar_burst_q <= AR_BURST_INCR;
      if (refetch_ar_go) begin
        ar_id_q   <= ARID_REFETCH;
        ar_addr_q <= {refetch_pa, LINE_OFS_W'(0)};
        ar_len_q  <= AR_LEN_LINE;
      end else if (client_ar_go) begin
        ar_id_q   <= client.ar_id;
        ar_addr_q <= client.ar_addr;
        ar_len_q  <= client.ar_len;
      end else if (fill_ar_go) begin
        ar_id_q   <= AXI_ID_W'(aq_out.entry);
        ar_addr_q <= {aq_out.line_pa, LINE_OFS_W'(0)};
        ar_len_q  <= AR_LEN_LINE;
      end
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = ar_id_q;
  assign m_axi_araddr = ar_addr_q;
  assign m_axi_arlen = ar_len_q;
  assign m_axi_arsize = ar_size_q;
  assign m_axi_arburst = ar_burst_q;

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
      .entry(r_entry),
      .entry_wait(entry_state_q[r_entry] == ENTRY_DATA),
      .entry_ref_code(ref_code(entry_ref_q[r_entry])),
      .entry_second(entry_beat_q[r_entry]),
      .entry_error_held(entry_error_q[r_entry]),
      .entry_drop_held(entry_drop_q[r_entry]),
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

  // Line state updates: a completed burst, then an entry close, then a refetch start
  assign update_from_r = r_done;
  assign update_from_close = close_update_valid && !update_from_r;
  assign update_from_refetch = refetch_update_want && !update_from_r && !update_from_close;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
      update_slot_q <= '0;
      update_state_q <= LINE_INVALID;
      update_xlate_q <= 1'b0;
      update_data_error_q <= 1'b0;
    end else begin
      update_valid_q <= update_from_r || update_from_close || update_from_refetch;
      if (update_from_r) begin
        update_slot_q <= r_slot;
        update_state_q <= r_line_error ? LINE_ERROR : LINE_READY;
        update_xlate_q <= 1'b0;
        update_data_error_q <= 1'b0;
      end else if (update_from_close) begin
        update_slot_q <= close_update_slot;
        update_state_q <= LINE_ERROR;
        update_xlate_q <= close_update_xlate;
        update_data_error_q <= close_update_data_error;
      end else if (update_from_refetch) begin
        update_slot_q <= refetch_slot;
        update_state_q <= LINE_PENDING;
        update_xlate_q <= 1'b0;
        update_data_error_q <= 1'b0;
      end
    end
  end

  assign line.update_valid = update_valid_q;
  assign line.update_slot = update_slot_q;
  assign line.update_state = update_state_q;
  assign line.update_xlate = update_xlate_q;
  assign line.update_data_error = update_data_error_q;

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
          entry_state_q[e] <= ENTRY_XLATE;
          entry_beat_q[e]  <= 1'b0;
          entry_error_q[e] <= 1'b0;
          entry_drop_q[e]  <= 1'b0;
        end

        if (x0_fill && (x_entry == ENTRY_W'(e))) begin
          entry_state_q[e] <= ENTRY_XLATE_WAIT;
        end

        if (x1_meta && (x1_entry_q == ENTRY_W'(e))) begin
          entry_state_q[e] <= ENTRY_CLOSE;
          entry_close_kind_q[e] <= CLOSE_META;
        end

        if (rsp_fill && (rsp_entry == ENTRY_W'(e))) begin
          if (xlate.rsp_fault) begin
            entry_state_q[e] <= ENTRY_CLOSE;
            entry_close_kind_q[e] <= CLOSE_XLATE;
          end else begin
            entry_state_q[e] <= ENTRY_AR;
          end
        end

        if (a0_go && (a_entry == ENTRY_W'(e))) begin
          entry_state_q[e] <= ENTRY_DATA;
        end

        if (a1_meta && (a1_entry_q == ENTRY_W'(e))) begin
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

  abt_miss_close #(
      .ENTRIES(FILL_ENTRIES)
  ) u_close (
      .clk(clk),
      .rst_n(rst_n),
      .request(entry_close),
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
      .update_ready(!update_from_r),
      .update_slot(close_update_slot),
      .update_xlate(close_update_xlate),
      .update_data_error(close_update_data_error),
      .fault_out(fault_out),
      .done(close_done),
      .meta_error(close_meta)
  );

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_event_q  <= '0;
      perf_event_q <= '0;
    end else begin
      err_event_q <= '0;
      err_event_q[CNT_BUS_ERROR] <= EVENT_W'(r_done && r_line_error);
      err_event_q[CNT_REFETCH] <= EVENT_W'(update_from_refetch);
      err_event_q[CNT_META_ERROR] <= EVENT_W'(x1_meta || a1_meta || r_new_drop || refetch_lost || close_meta);
      perf_event_q <= '0;
      perf_event_q[PERF_RBEATS] <= EVENT_W'(r_valid);
    end
  end

  assign err_event  = err_event_q;
  assign perf_event = perf_event_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Padding bits carry no information, corrections are silent and the queues never fill
  // because their writers hold credits
  logic unused_bits;
  assign unused_bits = ^{word_corrected, ppn_corrected, a1_ref_corrected, close_ref_corrected,
                         xq_ready, aq_ready, word_data[ECC_DATA_W-1:ENTRY_WORD_W],
                         ppn_data[ECC_DATA_W-1:PPN_W], a1_ref_data[ECC_DATA_W-1:REF_W],
                         close_ref_data[ECC_DATA_W-1:REF_W], close_ref.page_line,
                         alloc_ref_code[ECC_DATA_W-1:REF_W]};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
