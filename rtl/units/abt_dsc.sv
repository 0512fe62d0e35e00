// Descriptor and sampler cache. A quad looks up its descriptor and sampler tags
// in parallel, reads the payload RAMs of both hits, and leaves a cycle later with
// its texture and sampler state. Quads wait in order in a short queue while the
// fetches of their missing entries are in flight, and prefetch hints from the
// front end start fetches before the quads arrive. A quad that fails a check
// goes on as a null DESC_ERROR quad with a fault record.
module abt_dsc
  import abt_pkg::*;
  import abt_dsc_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
           abt_stream_if.sink   quad_in,
           abt_stream_if.source quad_out,
           abt_prefetch_if.dsc  prefetch,
           abt_axi_rd_if.client axi,
           abt_dsc_side_if.dsc  side,
           abt_ctrl_if.dsc      ctrl,
           abt_stream_if.source fault_out,
    output err_count_t          err_event
);

  localparam logic [3:0] OP_LAST_DEFINED = 4'd3;

  typedef enum logic [1:0] {
    LOOK_PASS  = 2'd0,
    LOOK_ERROR = 2'd1,
    LOOK_HIT   = 2'd2,
    LOOK_FETCH = 2'd3
  } look_e;

  typedef struct packed {
    look_e                  kind;
    quad_req_t              quad;
    logic [DSC_ENTRY_W-1:0] desc_entry;
    logic [DSC_ENTRY_W-1:0] samp_entry;
    fault_type_e            fault_kind;
    logic [VA_W-1:0]        fault_address;
  } look_t;

  // Input queue
  logic queue_valid;
  logic queue_pop;
  logic queue_room;
  quad_req_t queue_quad;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, the ready flags are enough
  logic [$clog2(DSC_LOOKAHEAD+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lookup
  logic look_valid;
  quad_req_t look_quad;
  look_t look;
  logic look_go;
  logic desc_hit;
  logic samp_hit;
  logic [DSC_ENTRY_W-1:0] desc_hit_entry;
  logic [DSC_ENTRY_W-1:0] samp_hit_entry;
  entry_state_e desc_hit_state;
  entry_state_e samp_hit_state;
  logic desc_wait;
  logic samp_wait;
  logic [PA_W-1:0] desc_pa;
  logic [PA_W-1:0] samp_pa;
  logic look_want_desc;
  logic look_want_samp;

  // Read stage
  logic read_valid;
  logic read_retry;
  look_t read;
  logic read_move;
  logic read_free;
  logic parity_bad;
  logic desc_word_bad;
  logic level_word_bad;
  logic samp_word_bad;
  logic desc_parity_bad;
  logic samp_parity_bad;
  quad_dsc_t read_out;
  fault_rec_t read_fault;

  // RAMs
  logic ram_enable;
  logic ram_write_desc;
  logic ram_write_samp;
  logic [DSC_ENTRY_W-1:0] desc_addr;
  logic [DSC_ENTRY_W-1:0] samp_addr;
  logic [DESC_RAM_W-1:0] desc_wdata;
  logic [DESC_RAM_W-1:0] desc_rdata;
  logic [LEVEL_RAM_W-1:0] level_wdata;
  logic [LEVEL_RAM_W-1:0] level_rdata;
  logic [SAMP_RAM_W-1:0] samp_wdata;
  logic [SAMP_RAM_W-1:0] samp_rdata;
  desc_word_t desc_word;
  level_word_t level_word;
  samp_state_t samp_word;

  // Prefetch hints
  logic hint_desc_valid;
  logic hint_samp_valid;
  logic [DESC_INDEX_W-1:0] hint_desc_index;
  logic [SAMP_INDEX_W-1:0] hint_samp_index;
  logic hint_desc_known;
  logic hint_samp_known;
  logic hint_desc_want;
  logic hint_samp_want;
  logic hint_desc_pop;
  logic hint_samp_pop;
  logic [PA_W-1:SAMP_BYTES_LOG2] hint_desc_pa;
  logic [PA_W-1:SAMP_BYTES_LOG2] hint_samp_pa;

  // Fetch starts and fills
  logic desc_fetch_free;
  logic samp_fetch_free;
  logic fetch_busy;
  logic desc_start;
  logic samp_start;
  logic [DESC_INDEX_W-1:0] desc_start_index;
  logic [SAMP_INDEX_W-1:0] samp_start_index;
  logic [PA_W-1:SAMP_BYTES_LOG2] desc_start_pa;
  logic [PA_W-1:SAMP_BYTES_LOG2] samp_start_pa;
  logic [DSC_ENTRY_W-1:0] desc_victim;
  logic [DSC_ENTRY_W-1:0] samp_victim;
  logic desc_victim_found;
  logic samp_victim_found;
  logic fetch_done;
  logic fetch_samp;
  logic [DSC_ENTRY_W-1:0] fetch_entry;
  entry_state_e fetch_result;
  logic fetch_keep;
  logic fetch_write_allowed;
  logic [63:0] fill_border;
  logic bus_error;

  // Invalidate
  logic inval_wait;
  logic inval_busy;
  logic inval_clear;
  logic inval_done;

  // Fault records
  logic fault_push;
  logic fault_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // The filter names the descriptor entry too, but only the sampler is dropped
  logic unused_border_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // Events
  logic [EVENT_W-1:0] meta_parity_events;
  logic [EVENT_W-1:0] meta_lost_events;

  assign unused_border_desc = ^side.border_error_desc_entry;

  // Input queue; quads leave it in order through the lookup
  abt_fifo #(
      .payload_t(quad_req_t),
      .DEPTH(DSC_LOOKAHEAD)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(quad_in.valid),
      .in_ready(queue_room),
      .in_data(quad_in.data),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_quad),
      .count(queue_count)
  );

  assign quad_in.ready = quad_in.valid && queue_room;

  // Tag compare
  assign look_valid = read_retry || queue_valid;
  assign look_quad = read_retry ? read.quad : queue_quad;
  assign desc_pa = ctrl.cfg.desc_base + (PA_W'(look_quad.desc_index) << DESC_BYTES_LOG2);
  assign samp_pa = ctrl.cfg.samp_base + (PA_W'(look_quad.samp_index) << SAMP_BYTES_LOG2);

  // Checks in priority order: op, indices, descriptor, sampler. A quad waiting
  // for its descriptor also fetches its sampler, unless the descriptor has failed.
  // A quad with a failed descriptor still waits for a fetch of its sampler, so
  // that no fetch it started is outstanding once every quad has left.
  always_comb begin
    look.quad = look_quad;
    look.kind = LOOK_HIT;
    look.desc_entry = desc_hit_entry;
    look.samp_entry = samp_hit_entry;
    look.fault_kind = FAULT_DESC_INVALID;
    look.fault_address = '0;
    look_want_desc = 1'b0;
    look_want_samp = 1'b0;
    if (look_quad.null_quad || look_quad.id.lane_mask == '0) begin
      look.kind = LOOK_PASS;
      look.quad.null_quad = 1'b1;
    end else if (look_quad.op > OP_LAST_DEFINED) begin
      look.kind = LOOK_ERROR;
    end else if ({1'b0, look_quad.desc_index} >= ctrl.cfg.desc_count) begin
      look.kind = LOOK_ERROR;
      look.fault_kind = FAULT_DESC_INDEX;
      look.fault_address = VA_W'(look_quad.desc_index);
    end else if ({1'b0, look_quad.samp_index} >= ctrl.cfg.samp_count) begin
      look.kind = LOOK_ERROR;
      look.fault_kind = FAULT_SAMP_INDEX;
      look.fault_address = VA_W'(look_quad.samp_index);
    end else if (!desc_hit) begin
      look.kind = LOOK_FETCH;
      look_want_desc = look_valid && !desc_wait;
      look_want_samp = look_valid && !samp_hit && !samp_wait;
    end else if (desc_hit_state != ENTRY_GOOD && samp_wait) begin
      look.kind = LOOK_FETCH;
    end else if (desc_hit_state != ENTRY_GOOD) begin
      look.kind = LOOK_ERROR;
      look.fault_kind = (desc_hit_state == ENTRY_BUS) ? FAULT_DESC_BUS : FAULT_DESC_INVALID;
      look.fault_address = VA_W'(desc_pa);
    end else if (!samp_hit) begin
      look.kind = LOOK_FETCH;
      look_want_samp = look_valid && !samp_wait;
    end else if (samp_hit_state != ENTRY_GOOD) begin
      look.kind = LOOK_ERROR;
      look.fault_kind = FAULT_SAMP_INVALID;
      look.fault_address = VA_W'(samp_pa);
    end
  end

  // A lookup moves into the read stage when that stage frees up and the RAMs are not being filled
  assign read_free = !read_valid || read_move || read_retry;
  assign look_go = look_valid && (look.kind != LOOK_FETCH) && read_free && !parity_bad
                   && !ram_write_desc && !ram_write_samp;
  assign queue_pop = look_go && !read_retry;

  // Read stage
  assign desc_word = desc_word_t'(desc_rdata[DESC_RAM_W-2:0]);
  assign level_word = level_word_t'(level_rdata[LEVEL_RAM_W-2:0]);
  assign samp_word = samp_state_t'(samp_rdata[SAMP_RAM_W-2:0]);
  assign desc_word_bad = ^desc_rdata;
  assign level_word_bad = ^level_rdata;
  assign samp_word_bad = ^samp_rdata;
  assign desc_parity_bad = desc_word_bad || level_word_bad;
  assign samp_parity_bad = samp_word_bad;
  assign parity_bad = read_valid && !read_retry && (read.kind == LOOK_HIT)
                      && (desc_parity_bad || samp_parity_bad);
  assign read_move = read_valid && !read_retry && !parity_bad && (!quad_out.valid || quad_out.ready)
                     && ((read.kind != LOOK_ERROR) || fault_ready);

  always_comb begin
    read_out = '0;
    read_out.req = read.quad;
    if (read.kind == LOOK_HIT) begin
      read_out.desc_entry = read.desc_entry;
      read_out.samp_entry = read.samp_entry;
      read_out.tex.level_offset = level_word.level_offset;
      read_out.tex.layer_stride = level_word.layer_stride;
      read_out.tex.base_line = desc_word.base_line;
      read_out.tex.format = desc_word.format;
      read_out.tex.srgb = desc_word.srgb;
      read_out.tex.view = desc_word.view;
      read_out.tex.width_m1 = desc_word.width_m1;
      read_out.tex.height_m1 = desc_word.height_m1;
      read_out.tex.layers_m1 = desc_word.layers_m1;
      read_out.tex.levels_m1 = desc_word.levels_m1;
      read_out.samp = samp_word;
    end
    if (read.kind == LOOK_ERROR) begin
      read_out.req.null_quad = 1'b1;
      read_out.req.status = STATUS_DESC_ERROR;
    end
  end

  always_comb begin
    read_fault = '0;
    read_fault.kind = read.fault_kind;
    read_fault.id = read.quad.id;
    read_fault.status = STATUS_DESC_ERROR;
    read_fault.address = read.fault_address;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_retry <= 1'b0;
      quad_out.valid <= 1'b0;
    end else begin
      if (look_go) begin
        read_valid <= 1'b1;
        read_retry <= 1'b0;
      end else if (parity_bad) begin
        read_retry <= 1'b1;
      end else if (read_move) begin
        read_valid <= 1'b0;
      end
      if (read_move) begin
        quad_out.valid <= 1'b1;
      end else if (quad_out.ready) begin
        quad_out.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (look_go) begin
      read <= look;
    end
    if (read_move) begin
      quad_out.data <= read_out;
    end
  end

  // Fault records wait in a small queue
  assign fault_push = read_move && (read.kind == LOOK_ERROR);

  abt_dsc_faults u_faults (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_push(fault_push),
      .lookup_ready(fault_ready),
      .lookup_record(read_fault),
      .border_push(side.border_error_valid && side.border_error_record),
      .border_id(side.border_error_id),
      .fault_out(fault_out)
  );

  // Payload RAMs share one address per cache and are written only by fills
  assign ram_enable = look_go || ram_write_desc || ram_write_samp;
  assign desc_addr  = ram_write_desc ? fetch_entry : look.desc_entry;
  assign samp_addr  = ram_write_samp ? fetch_entry : look.samp_entry;

  abt_ram_1p #(
      .DEPTH(DSC_ENTRIES),
      .WIDTH(DESC_RAM_W)
  ) u_desc_ram (
      .clk(clk),
      .enable(ram_enable),
      .write(ram_write_desc),
      .addr(desc_addr),
      .wdata(desc_wdata),
      .rdata(desc_rdata)
  );

  abt_ram_1p #(
      .DEPTH(DSC_ENTRIES),
      .WIDTH(LEVEL_RAM_W)
  ) u_level_ram (
      .clk(clk),
      .enable(ram_enable),
      .write(ram_write_desc),
      .addr(desc_addr),
      .wdata(level_wdata),
      .rdata(level_rdata)
  );

  abt_ram_1p #(
      .DEPTH(DSC_ENTRIES),
      .WIDTH(SAMP_RAM_W)
  ) u_samp_ram (
      .clk(clk),
      .enable(ram_enable),
      .write(ram_write_samp),
      .addr(samp_addr),
      .wdata(samp_wdata),
      .rdata(samp_rdata)
  );

  // Invalidate: no fetch starts after go, the fetches in flight finish into
  // entries that the clear then drops, and done follows the clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inval_wait <= 1'b0;
      inval_done <= 1'b0;
    end else begin
      inval_wait <= (inval_wait || ctrl.desc_inval_go) && !inval_clear;
      inval_done <= inval_clear;
    end
  end

  assign inval_busy = inval_wait || ctrl.desc_inval_go;
  assign inval_clear = inval_wait && !fetch_busy;
  assign ctrl.desc_inval_done = inval_done;
  assign ctrl.desc_busy = fetch_busy || hint_desc_valid || hint_samp_valid;

  // Prefetch hints
  abt_dsc_prefetch u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .prefetch(prefetch),
      .desc_count(ctrl.cfg.desc_count),
      .samp_count(ctrl.cfg.samp_count),
      .forget(inval_clear),
      .desc_valid(hint_desc_valid),
      .desc_index(hint_desc_index),
      .desc_pop(hint_desc_pop),
      .samp_valid(hint_samp_valid),
      .samp_index(hint_samp_index),
      .samp_pop(hint_samp_pop)
  );

  assign hint_desc_pa = ctrl.cfg.desc_base[PA_W-1:SAMP_BYTES_LOG2]
                        + ((PA_W - SAMP_BYTES_LOG2)'(hint_desc_index) << (DESC_BYTES_LOG2 - SAMP_BYTES_LOG2));
  assign hint_samp_pa = ctrl.cfg.samp_base[PA_W-1:SAMP_BYTES_LOG2]
                        + (PA_W - SAMP_BYTES_LOG2)'(hint_samp_index);

  // Fetch starts, one per cache and cycle; the quad in the lookup goes first.
  // Hints wait while the invalidate waits, and start after the clear.
  assign hint_desc_want = hint_desc_valid && !inval_busy && !hint_desc_known;
  assign hint_samp_want = hint_samp_valid && !inval_busy && !hint_samp_known;
  assign desc_start = (look_want_desc || hint_desc_want) && desc_fetch_free && desc_victim_found
                      && !inval_busy;
  assign samp_start = (look_want_samp || hint_samp_want) && samp_fetch_free && samp_victim_found
                      && !inval_busy;
  assign desc_start_index = look_want_desc ? look_quad.desc_index : hint_desc_index;
  assign samp_start_index = look_want_samp ? look_quad.samp_index : hint_samp_index;
  assign desc_start_pa = look_want_desc ? desc_pa[PA_W-1:SAMP_BYTES_LOG2] : hint_desc_pa;
  assign samp_start_pa = look_want_samp ? samp_pa[PA_W-1:SAMP_BYTES_LOG2] : hint_samp_pa;
  assign hint_desc_pop = hint_desc_valid && !inval_busy
                         && (hint_desc_known || (desc_start && !look_want_desc));
  assign hint_samp_pop = hint_samp_valid && !inval_busy
                         && (hint_samp_known || (samp_start && !look_want_samp));

  // The RAM write waits until the read stage no longer holds RAM output
  assign fetch_write_allowed = !(read_valid && !read_retry && read.kind == LOOK_HIT);
  assign ram_write_desc = fetch_done && !fetch_samp && (fetch_result == ENTRY_GOOD);
  assign ram_write_samp = fetch_done && fetch_samp && (fetch_result == ENTRY_GOOD);

  abt_dsc_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .desc_start(desc_start),
      .desc_start_prefetch(!look_want_desc),
      .desc_start_entry(desc_victim),
      .desc_start_pa(desc_start_pa),
      .samp_start(samp_start),
      .samp_start_prefetch(!look_want_samp),
      .samp_start_entry(samp_victim),
      .samp_start_pa(samp_start_pa),
      .desc_free(desc_fetch_free),
      .samp_free(samp_fetch_free),
      .busy(fetch_busy),
      .axi(axi),
      .write_allowed(fetch_write_allowed),
      .done(fetch_done),
      .fill_samp(fetch_samp),
      .fill_entry(fetch_entry),
      .fill_result(fetch_result),
      .fill_keep(fetch_keep),
      .desc_wdata(desc_wdata),
      .level_wdata(level_wdata),
      .samp_wdata(samp_wdata),
      .fill_border(fill_border),
      .bus_error(bus_error)
  );

  // Border colour to the filter's copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side.border_valid <= 1'b0;
    end else begin
      side.border_valid <= ram_write_samp;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write_samp) begin
      side.border_entry <= fetch_entry;
      side.border_color <= fill_border;
    end
  end

  // Tags, valid bits, pins and victims. Every quad pins its two entries and the
  // filter releases them when the result leaves, so a quad without entries pins
  // entry 0. A parity retry releases its pins at once.
  abt_dsc_meta u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .look_valid(look_valid),
      .look_desc_index(look_quad.desc_index),
      .look_samp_index(look_quad.samp_index),
      .look_desc_hit(desc_hit),
      .look_samp_hit(samp_hit),
      .look_desc_entry(desc_hit_entry),
      .look_samp_entry(samp_hit_entry),
      .look_desc_state(desc_hit_state),
      .look_samp_state(samp_hit_state),
      .look_desc_wait(desc_wait),
      .look_samp_wait(samp_wait),
      .hint_desc_index(hint_desc_index),
      .hint_samp_index(hint_samp_index),
      .hint_desc_known(hint_desc_known),
      .hint_samp_known(hint_samp_known),
      .desc_victim(desc_victim),
      .samp_victim(samp_victim),
      .desc_victim_found(desc_victim_found),
      .samp_victim_found(samp_victim_found),
      .desc_start(desc_start),
      .samp_start(samp_start),
      .desc_start_index(desc_start_index),
      .samp_start_index(samp_start_index),
      .fill_done(fetch_done),
      .fill_samp(fetch_samp),
      .fill_entry(fetch_entry),
      .fill_result(fetch_result),
      .fill_keep(fetch_keep),
      .drop_desc(parity_bad && desc_parity_bad),
      .drop_desc_entry(read.desc_entry),
      .drop_samp(parity_bad && samp_parity_bad),
      .drop_samp_entry(read.samp_entry),
      .border_drop(side.border_error_valid),
      .border_drop_entry(side.border_error_samp_entry),
      .inval_clear(inval_clear),
      .pin_valid(look_go),
      .pin_desc_entry((look.kind == LOOK_HIT) ? look.desc_entry : '0),
      .pin_samp_entry((look.kind == LOOK_HIT) ? look.samp_entry : '0),
      .unpin_valid(side.unpin_valid),
      .unpin_desc_entry(side.unpin_desc_entry),
      .unpin_samp_entry(side.unpin_samp_entry),
      .flush_valid(parity_bad),
      .flush_desc_entry(read.desc_entry),
      .flush_samp_entry(read.samp_entry),
      .parity_events(meta_parity_events),
      .meta_events(meta_lost_events)
  );

  // Events; every bad payload word counts, and so does every bad tag entry
  always_comb begin
    err_event = '0;
    err_event[CNT_DESC_PARITY] = meta_parity_events + EVENT_W'(side.border_error_valid)
        + (parity_bad ? EVENT_W'(desc_word_bad) + EVENT_W'(level_word_bad) + EVENT_W'(samp_word_bad) : '0);
    err_event[CNT_BUS_ERROR] = EVENT_W'(bus_error);
    err_event[CNT_META_ERROR] = meta_lost_events;
  end

endmodule
