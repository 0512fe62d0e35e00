// AR issue of the miss table. A fill's translation is registered with its entry reference, and
// in the next cycle the fill's AR is loaded straight into the AR register when nothing else
// wants the channel. Otherwise the entry waits with its page in the PPN RAM, is picked later
// and joins a short queue. The AR register takes the refetch first, then the descriptor client,
// then the queue, then the direct fill, and the slot's address is recorded as its AR is loaded.
module abt_miss_ar
  import abt_pkg::*;
  import abt_miss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Translation of a fill and the reference of its entry
    input  logic                      rsp_valid,
    input  logic        [ENTRY_W-1:0] rsp_entry,
    input  logic        [  PPN_W-1:0] rsp_ppn,
    input  stored_ref_t               rsp_ref,
    output logic                      direct_go,
    output logic                      direct_park,
    output logic                      direct_meta,
    output logic        [ENTRY_W-1:0] direct_entry,

    // Entries waiting for the channel
    input  logic        [FILL_ENTRIES-1:0] waiting,
    output logic                           pick_go,
    output logic        [     ENTRY_W-1:0] pick_entry,
    output logic        [     ENTRY_W-1:0] check_entry,
    input  stored_ref_t                    check_ref,
    output logic                           check_meta,

    // Address recorded for the slot
    output logic                 record,
    output logic [   SLOT_W-1:0] record_slot,
    output logic [LINE_PA_W-1:0] record_pa,

    // Refetch and descriptor client
    input  logic                  refetch_want,
    output logic                  refetch_go,
    input  logic [ LINE_PA_W-1:0] refetch_pa,
    input  logic                  client_valid,
    output logic                  client_ready,
    input  logic [  AXI_ID_W-1:0] client_id,
    input  logic [AXI_ADDR_W-1:0] client_addr,
    input  logic [           7:0] client_len,

    // AXI AR channel
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst
);
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [2:0] AR_SIZE_64B = 3'd6;
  localparam logic [1:0] AR_BURST_INCR = 2'b01;
  localparam logic [7:0] AR_LEN_LINE = 8'd1;

  typedef struct packed {
    logic [ENTRY_W-1:0]   entry;
    logic [SLOT_W-1:0]    slot;
    logic [LINE_PA_W-1:0] line_pa;
  } fill_ar_t;

  // Direct stage
  logic                            direct_valid_q;
  logic        [        PPN_W-1:0] direct_ppn_q;
  stored_ref_t                     direct_ref_q;
  logic        [   ECC_DATA_W-1:0] direct_ref_data;
  logic                            direct_ref_corrected;
  logic                            direct_ref_bad;
  entry_ref_t                      direct_fields;
  logic                            direct_ok;
  logic        [    LINE_PA_W-1:0] direct_pa;

  // Picked entries
  logic                            found;
  logic                            credit;
  logic                            a1_valid_q;
  logic        [   ECC_WORD_W-1:0] ppn_code;
  logic        [   ECC_WORD_W-1:0] ppn_rdata;
  logic        [   ECC_DATA_W-1:0] ppn_data;
  logic                            ppn_corrected;
  logic                            ppn_bad;
  logic        [   ECC_DATA_W-1:0] check_data;
  logic                            check_corrected;
  logic                            check_bad;
  entry_ref_t                      check_fields;
  logic                            a1_push;
  fill_ar_t                        queue_in;
  fill_ar_t                        queue_out;
  logic                            queue_valid;
  logic                            queue_ready;
  logic        [QUEUE_COUNT_W-1:0] queue_count;

  // AR register
  logic                            ar_load;
  logic                            client_go;
  logic                            queue_go;
  logic                            ar_valid_q;
  logic        [     AXI_ID_W-1:0] ar_id_q;
  logic        [   AXI_ADDR_W-1:0] ar_addr_q;
  logic        [              7:0] ar_len_q;
  logic        [              2:0] ar_size_q;
  logic        [              1:0] ar_burst_q;

  // Direct stage: the translation and the entry reference, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_valid_q <= 1'b0;
    end else begin
      direct_valid_q <= rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      direct_entry <= rsp_entry;
      direct_ppn_q <= rsp_ppn;
      direct_ref_q <= rsp_ref;
    end
  end

  abt_secded_dec u_direct_ref_dec (
      .code(ref_code(direct_ref_q)),
      .data(direct_ref_data),
      .single_error(direct_ref_corrected),
      .double_error(direct_ref_bad)
  );

  assign direct_fields = direct_ref_data[REF_W-1:0];
  assign direct_pa = {direct_ppn_q, direct_fields.page_line};
  assign direct_meta = direct_valid_q && direct_ref_bad;
  assign direct_ok = direct_valid_q && !direct_ref_bad;
  assign direct_park = direct_ok && !direct_go;

  // Every translated fill keeps its page, in case it has to wait
  abt_secded_enc u_ppn_enc (
      .data(ECC_DATA_W'(rsp_ppn)),
      .code(ppn_code)
  );

  abt_ram_1r1w #(
      .DEPTH(FILL_ENTRIES),
      .WIDTH(ECC_WORD_W)
  ) u_ppn_ram (
      .clk  (clk),
      .read (pick_go),
      .raddr(pick_entry),
      .rdata(ppn_rdata),
      .write(rsp_valid),
      .waddr(rsp_entry),
      .wdata(ppn_code)
  );

  // Picked entries: read the page, check the reference, queue the AR
  abt_miss_pick #(
      .WIDTH (FILL_ENTRIES),
      .ROTATE(1'b1)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(waiting),
      .take(pick_go),
      .found(found),
      .index(pick_entry)
  );

  assign credit = (QUEUE_COUNT_W'(queue_count) + QUEUE_COUNT_W'(a1_valid_q)) < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign pick_go = found && credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a1_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= pick_go;
    end
  end

  always_ff @(posedge clk) begin
    check_entry <= pick_entry;
  end

  abt_secded_dec u_ppn_dec (
      .code(ppn_rdata),
      .data(ppn_data),
      .single_error(ppn_corrected),
      .double_error(ppn_bad)
  );

  abt_secded_dec u_check_dec (
      .code(ref_code(check_ref)),
      .data(check_data),
      .single_error(check_corrected),
      .double_error(check_bad)
  );

  assign check_fields = check_data[REF_W-1:0];
  assign check_meta = a1_valid_q && (ppn_bad || check_bad);
  assign a1_push = a1_valid_q && !check_meta;
  assign queue_in = '{
          entry: check_entry,
          slot: check_fields.slot,
          line_pa: {ppn_data[PPN_W-1:0], check_fields.page_line}
      };

  abt_fifo #(
      .payload_t(fill_ar_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(a1_push),
      .in_ready(queue_ready),
      .in_data(queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_go),
      .out_data(queue_out),
      .count(queue_count)
  );

  // AR register: refetch, descriptor client, queue, direct fill
  assign ar_load = !ar_valid_q || m_axi_arready;
  assign refetch_go = ar_load && refetch_want;
  assign client_go = ar_load && !refetch_want && client_valid;
  assign queue_go = ar_load && !refetch_want && !client_valid && queue_valid;
  assign direct_go = ar_load && !refetch_want && !client_valid && !queue_valid && direct_ok;
  assign client_ready = ar_load && !refetch_want;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
      ar_size_q <= '0;
      ar_burst_q <= '0;
    end else if (ar_load) begin
      ar_valid_q <= refetch_go || client_go || queue_go || direct_go;
      ar_size_q  <= AR_SIZE_64B;
      ar_burst_q <= AR_BURST_INCR;
      if (refetch_go) begin
        ar_id_q   <= ARID_REFETCH;
        ar_addr_q <= {refetch_pa, LINE_OFS_W'(0)};
        ar_len_q  <= AR_LEN_LINE;
      end else if (client_go) begin
        ar_id_q   <= client_id;
        ar_addr_q <= client_addr;
        ar_len_q  <= client_len;
      end else if (queue_go) begin
        ar_id_q   <= AXI_ID_W'(queue_out.entry);
        ar_addr_q <= {queue_out.line_pa, LINE_OFS_W'(0)};
        ar_len_q  <= AR_LEN_LINE;
      end else if (direct_go) begin
        ar_id_q   <= AXI_ID_W'(direct_entry);
        ar_addr_q <= {direct_pa, LINE_OFS_W'(0)};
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

  assign record = queue_go || direct_go;
  assign record_slot = queue_go ? queue_out.slot : direct_fields.slot;
  assign record_pa = queue_go ? queue_out.line_pa : direct_pa;

  /* verilator lint_off UNUSEDSIGNAL */
  // Padding bits carry no information, corrections are silent and the queue never fills
  // because its writer holds credits
  logic unused_bits;
  assign unused_bits = ^{direct_ref_corrected, ppn_corrected, check_corrected, queue_ready,
                         direct_ref_data[ECC_DATA_W-1:REF_W], ppn_data[ECC_DATA_W-1:PPN_W],
                         check_data[ECC_DATA_W-1:REF_W]};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
