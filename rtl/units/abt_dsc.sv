// Descriptor and sampler cache. A quad looks up its descriptor and sampler tags
// in parallel, reads the payload RAMs of both hits, and leaves a cycle later with
// its texture and sampler state. Quads wait in order in a short queue, and the
// quad offered at the input already starts the fetches of its missing entries,
// so the misses of several quads are in flight while the oldest one waits. A
// quad that fails a check goes on as a null DESC_ERROR quad with a fault record.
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
           abt_ctrl_if.unit     ctrl,
           abt_stream_if.source fault_out,
    output err_count_t          err_event
);

  // Invalidate answer
  logic desc_inval_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_inval_done_q <= 1'b0;
    end else begin
      desc_inval_done_q <= ctrl.desc_inval_go;
    end
  end

  assign ctrl.desc_inval_done = desc_inval_done_q;

  // Prefetch hints are not used yet
  logic unused_prefetch;
  assign unused_prefetch = ^{prefetch.valid, prefetch.desc_index, prefetch.samp_index,
                            side.border_error_desc_entry};

  localparam int unsigned PIN_W = 9;
  localparam int unsigned FAULT_DEPTH = 2;
  localparam int unsigned BORDER_FAULT_DEPTH = 4;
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

  // Tags, states and pins
  logic [DSC_ENTRIES-1:0] desc_valid;
  logic [DSC_ENTRIES-1:0][DESC_INDEX_W-1:0] desc_tag;
  entry_state_e desc_state[DSC_ENTRIES];
  logic [DSC_ENTRIES-1:0][PIN_W-1:0] desc_pins;
  logic [DSC_ENTRIES-1:0] samp_valid;
  logic [DSC_ENTRIES-1:0][SAMP_INDEX_W-1:0] samp_tag;
  entry_state_e samp_state[DSC_ENTRIES];
  logic [DSC_ENTRIES-1:0][PIN_W-1:0] samp_pins;

  // Input queue and early fetches
  logic queue_valid;
  logic queue_pop;
  logic queue_room;
  quad_req_t queue_quad;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, the ready flags are enough
  logic [$clog2(DSC_LOOKAHEAD+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DESC_INDEX_W-1:0] probe_desc_index;
  logic [SAMP_INDEX_W-1:0] probe_samp_index;
  logic probe_usable;
  logic [DSC_ENTRIES-1:0] probe_desc_hit_vec;
  logic [DSC_ENTRIES-1:0] probe_samp_hit_vec;
  logic [DSC_ENTRIES-1:0] probe_desc_wait_vec;
  logic [DSC_ENTRIES-1:0] probe_samp_wait_vec;
  logic probe_desc_failed;
  logic probe_want_desc;
  logic probe_want_samp;
  logic [PA_W-1:SAMP_BYTES_LOG2] probe_desc_pa;
  logic [PA_W-1:SAMP_BYTES_LOG2] probe_samp_pa;

  // Lookup
  logic look_valid;
  quad_req_t look_quad;
  look_t look;
  logic look_go;
  logic [DSC_ENTRIES-1:0] desc_hit_vec;
  logic [DSC_ENTRIES-1:0] samp_hit_vec;
  logic desc_hit;
  logic samp_hit;
  logic [DSC_ENTRY_W-1:0] desc_hit_entry;
  logic [DSC_ENTRY_W-1:0] samp_hit_entry;
  logic [DSC_ENTRIES-1:0] desc_wait_vec;
  logic [DSC_ENTRIES-1:0] samp_wait_vec;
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

  // Fill
  logic [DSC_ENTRIES-1:0] desc_filling;
  logic [DSC_ENTRIES-1:0] samp_filling;
  logic desc_fetch_free;
  logic samp_fetch_free;
  logic desc_start;
  logic samp_start;
  logic [DESC_INDEX_W-1:0] desc_start_index;
  logic [SAMP_INDEX_W-1:0] samp_start_index;
  logic [PA_W-1:SAMP_BYTES_LOG2] desc_start_pa;
  logic [PA_W-1:SAMP_BYTES_LOG2] samp_start_pa;
  logic fetch_done;
  logic fetch_samp;
  logic [DSC_ENTRY_W-1:0] fetch_entry;
  entry_state_e fetch_result;
  logic fetch_keep;
  logic fetch_write_allowed;
  logic [63:0] fill_border;
  logic bus_error;
  logic [DSC_ENTRIES-1:0] desc_taken;
  logic [DSC_ENTRIES-1:0] samp_taken;
  logic [DSC_ENTRIES-1:0] desc_unpinned;
  logic [DSC_ENTRIES-1:0] samp_unpinned;
  logic [DSC_ENTRY_W-1:0] desc_victim;
  logic [DSC_ENTRY_W-1:0] samp_victim;
  logic desc_victim_found;
  logic samp_victim_found;
  logic [DSC_ENTRY_W-1:0] desc_rotor;
  logic [DSC_ENTRY_W-1:0] samp_rotor;

  // Fault records: lookup failures first, then border parity faults from the filter
  logic fault_push;
  logic fault_ready;
  logic lookup_fault_valid;
  logic lookup_fault_ready;
  fault_rec_t lookup_fault;
  logic border_fault_push;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the checker reads it, to prove no border record is dropped
  logic border_fault_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic border_fault_valid;
  logic border_fault_ready_out;
  fault_rec_t border_fault_in;
  fault_rec_t border_fault;
  logic border_selected;
  logic border_shown;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, the ready flags are enough
  logic [$clog2(FAULT_DEPTH+1)-1:0] fault_count;
  logic [$clog2(BORDER_FAULT_DEPTH+1)-1:0] border_fault_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pin updates
  logic [DSC_ENTRY_W-1:0] look_pin_desc;
  logic [DSC_ENTRY_W-1:0] look_pin_samp;
  logic [DSC_ENTRIES-1:0] desc_pin_up;
  logic [DSC_ENTRIES-1:0] samp_pin_up;
  logic [DSC_ENTRIES-1:0] desc_pin_down;
  logic [DSC_ENTRIES-1:0] samp_pin_down;
  logic [DSC_ENTRIES-1:0] desc_flush_down;
  logic [DSC_ENTRIES-1:0] samp_flush_down;

  function automatic logic [DSC_ENTRY_W-1:0] first_set(input logic [DSC_ENTRIES-1:0] vector);
    logic [DSC_ENTRY_W-1:0] index;
    index = '0;
    for (int entry = DSC_ENTRIES - 1; entry >= 0; entry--) begin
      if (vector[entry]) begin
        index = DSC_ENTRY_W'(entry);
      end
    end
    return index;
  endfunction

  // Round-robin choice among candidates, starting at the rotor
  function automatic logic [DSC_ENTRY_W-1:0] pick_from(input logic [DSC_ENTRIES-1:0] vector,
                                                       input logic [DSC_ENTRY_W-1:0] rotor);
    logic [DSC_ENTRIES-1:0] rotated;
    rotated = (vector >> rotor) | (vector << (DSC_ENTRY_W + 1)'(DSC_ENTRIES - int'(rotor)));
    return first_set(rotated) + rotor;
  endfunction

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

  // Early fetches for the quad at the input. It is looked at in every cycle it
  // is offered, and a started fetch leaves a filling entry that the next look
  // matches, so a fetch is never started twice.
  assign probe_desc_index = quad_in.data.desc_index;
  assign probe_samp_index = quad_in.data.samp_index;
  assign probe_desc_pa = ctrl.cfg.desc_base[PA_W-1:SAMP_BYTES_LOG2]
                         + ((PA_W - SAMP_BYTES_LOG2)'(probe_desc_index) << (DESC_BYTES_LOG2 - SAMP_BYTES_LOG2));
  assign probe_samp_pa = ctrl.cfg.samp_base[PA_W-1:SAMP_BYTES_LOG2]
                         + (PA_W - SAMP_BYTES_LOG2)'(probe_samp_index);

  always_comb begin
    for (int entry = 0; entry < DSC_ENTRIES; entry++) begin
      probe_desc_hit_vec[entry]  = desc_valid[entry] && (desc_tag[entry] == probe_desc_index);
      probe_samp_hit_vec[entry]  = samp_valid[entry] && (samp_tag[entry] == probe_samp_index);
      probe_desc_wait_vec[entry] = desc_filling[entry] && (desc_tag[entry] == probe_desc_index);
      probe_samp_wait_vec[entry] = samp_filling[entry] && (samp_tag[entry] == probe_samp_index);
    end
  end

  assign probe_usable = quad_in.valid && !quad_in.data.null_quad && (quad_in.data.id.lane_mask != '0)
                        && (quad_in.data.op <= OP_LAST_DEFINED)
                        && ({1'b0, probe_desc_index} < ctrl.cfg.desc_count)
                        && ({1'b0, probe_samp_index} < ctrl.cfg.samp_count);
  assign probe_desc_failed = |probe_desc_hit_vec && (desc_state[first_set(
      probe_desc_hit_vec
  )] != ENTRY_GOOD);
  assign probe_want_desc = probe_usable && !(|probe_desc_hit_vec) && !(|probe_desc_wait_vec);
  assign probe_want_samp = probe_usable && !probe_desc_failed && !(|probe_samp_hit_vec)
                           && !(|probe_samp_wait_vec);

  // Tag compare
  assign look_valid = read_retry || queue_valid;
  assign look_quad = read_retry ? read.quad : queue_quad;
  assign desc_pa = ctrl.cfg.desc_base + (PA_W'(look_quad.desc_index) << DESC_BYTES_LOG2);
  assign samp_pa = ctrl.cfg.samp_base + (PA_W'(look_quad.samp_index) << SAMP_BYTES_LOG2);

  always_comb begin
    for (int entry = 0; entry < DSC_ENTRIES; entry++) begin
      desc_hit_vec[entry]  = desc_valid[entry] && (desc_tag[entry] == look_quad.desc_index);
      samp_hit_vec[entry]  = samp_valid[entry] && (samp_tag[entry] == look_quad.samp_index);
      desc_wait_vec[entry] = desc_filling[entry] && (desc_tag[entry] == look_quad.desc_index);
      samp_wait_vec[entry] = samp_filling[entry] && (samp_tag[entry] == look_quad.samp_index);
    end
  end

  assign desc_hit = |desc_hit_vec;
  assign samp_hit = |samp_hit_vec;
  assign desc_hit_entry = first_set(desc_hit_vec);
  assign samp_hit_entry = first_set(samp_hit_vec);

  // Checks in priority order: op, indices, descriptor, sampler. A quad waiting
  // for its descriptor also fetches its sampler, unless the descriptor has failed.
  // A quad with a failed descriptor still waits for a fetch of its sampler, so
  // that no fetch is outstanding once every quad has left.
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
      look_want_desc = look_valid && !(|desc_wait_vec);
      look_want_samp = look_valid && !samp_hit && !(|samp_wait_vec);
    end else if (desc_state[desc_hit_entry] != ENTRY_GOOD && (|samp_wait_vec)) begin
      look.kind = LOOK_FETCH;
    end else if (desc_state[desc_hit_entry] != ENTRY_GOOD) begin
      look.kind = LOOK_ERROR;
      look.fault_kind = (desc_state[desc_hit_entry] == ENTRY_BUS) ? FAULT_DESC_BUS
                                                                   : FAULT_DESC_INVALID;
      look.fault_address = VA_W'(desc_pa);
    end else if (!samp_hit) begin
      look.kind = LOOK_FETCH;
      look_want_samp = look_valid && !(|samp_wait_vec);
    end else if (samp_state[samp_hit_entry] != ENTRY_GOOD) begin
      look.kind = LOOK_ERROR;
      look.fault_kind = FAULT_SAMP_INVALID;
      look.fault_address = VA_W'(samp_pa);
    end
  end

  assign look_pin_desc = (look.kind == LOOK_HIT) ? look.desc_entry : '0;
  assign look_pin_samp = (look.kind == LOOK_HIT) ? look.samp_entry : '0;

  // A lookup moves into the read stage when that stage frees up and the RAMs are not being filled
  assign read_free = !read_valid || read_move || read_retry;
  assign look_go = look_valid && (look.kind != LOOK_FETCH) && read_free && !parity_bad
                   && !ram_write_desc && !ram_write_samp;
  assign queue_pop = look_go && !read_retry;

  // Read stage
  assign desc_word = desc_word_t'(desc_rdata[DESC_RAM_W-2:0]);
  assign level_word = level_word_t'(level_rdata[LEVEL_RAM_W-2:0]);
  assign samp_word = samp_state_t'(samp_rdata[SAMP_RAM_W-2:0]);
  assign desc_parity_bad = (^desc_rdata) || (^level_rdata);
  assign samp_parity_bad = ^samp_rdata;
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

  abt_fifo #(
      .payload_t(fault_rec_t),
      .DEPTH(FAULT_DEPTH)
  ) u_fault_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fault_push),
      .in_ready(fault_ready),
      .in_data(read_fault),
      .out_valid(lookup_fault_valid),
      .out_ready(lookup_fault_ready),
      .out_data(lookup_fault),
      .count(fault_count)
  );

  always_comb begin
    border_fault_in = '0;
    border_fault_in.kind = FAULT_DATA;
    border_fault_in.id = side.border_error_id;
    border_fault_in.status = STATUS_DATA_ERROR;
  end

  assign border_fault_push = side.border_error_valid && side.border_error_record;

  abt_fifo #(
      .payload_t(fault_rec_t),
      .DEPTH(BORDER_FAULT_DEPTH)
  ) u_border_fault_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(border_fault_push),
      .in_ready(border_fault_ready),
      .in_data(border_fault_in),
      .out_valid(border_fault_valid),
      .out_ready(border_fault_ready_out),
      .out_data(border_fault),
      .count(border_fault_count)
  );

  // A border record already shown keeps the port until it is taken
  assign border_selected = border_fault_valid && (!lookup_fault_valid || border_shown);
  assign fault_out.valid = lookup_fault_valid || border_fault_valid;
  assign fault_out.data = border_selected ? border_fault : lookup_fault;
  assign lookup_fault_ready = fault_out.ready && !border_selected;
  assign border_fault_ready_out = fault_out.ready && border_selected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      border_shown <= 1'b0;
    end else begin
      border_shown <= border_selected && !fault_out.ready;
    end
  end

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

  // Victims: unpinned entries that are not filling, invalid ones first. The
  // entries of the quad in the lookup are kept too, because they may be pinned
  // at the same edge or be needed once its other entry has filled.
  always_comb begin
    desc_taken = '0;
    samp_taken = '0;
    if (look_valid) begin
      desc_taken = desc_hit_vec;
      samp_taken = samp_hit_vec;
    end
    if (look_go) begin
      desc_taken[look_pin_desc] = 1'b1;
      samp_taken[look_pin_samp] = 1'b1;
    end
    for (int entry = 0; entry < DSC_ENTRIES; entry++) begin
      desc_unpinned[entry] = (desc_pins[entry] == '0) && !desc_filling[entry] && !desc_taken[entry];
      samp_unpinned[entry] = (samp_pins[entry] == '0) && !samp_filling[entry] && !samp_taken[entry];
    end
  end

  assign desc_victim_found = |desc_unpinned;
  assign samp_victim_found = |samp_unpinned;
  always_comb begin
    if (|(desc_unpinned & ~desc_valid)) begin
      desc_victim = first_set(desc_unpinned & ~desc_valid);
    end else begin
      desc_victim = pick_from(desc_unpinned, desc_rotor);
    end
    if (|(samp_unpinned & ~samp_valid)) begin
      samp_victim = first_set(samp_unpinned & ~samp_valid);
    end else begin
      samp_victim = pick_from(samp_unpinned, samp_rotor);
    end
  end

  // Fetch starts, one per cache and cycle; the quad in the lookup goes first
  assign desc_start = (look_want_desc || probe_want_desc) && desc_fetch_free && desc_victim_found;
  assign samp_start = (look_want_samp || probe_want_samp) && samp_fetch_free && samp_victim_found;
  assign desc_start_index = look_want_desc ? look_quad.desc_index : probe_desc_index;
  assign samp_start_index = look_want_samp ? look_quad.samp_index : probe_samp_index;
  assign desc_start_pa = look_want_desc ? desc_pa[PA_W-1:SAMP_BYTES_LOG2] : probe_desc_pa;
  assign samp_start_pa = look_want_samp ? samp_pa[PA_W-1:SAMP_BYTES_LOG2] : probe_samp_pa;

  // The RAM write waits until the read stage no longer holds RAM output
  assign fetch_write_allowed = !(read_valid && !read_retry && read.kind == LOOK_HIT);
  assign ram_write_desc = fetch_done && !fetch_samp && (fetch_result == ENTRY_GOOD);
  assign ram_write_samp = fetch_done && fetch_samp && (fetch_result == ENTRY_GOOD);

  abt_dsc_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .desc_start(desc_start),
      .desc_start_entry(desc_victim),
      .desc_start_pa(desc_start_pa),
      .samp_start(samp_start),
      .samp_start_entry(samp_victim),
      .samp_start_pa(samp_start_pa),
      .desc_free(desc_fetch_free),
      .samp_free(samp_fetch_free),
      .axi(axi),
      .write_allowed(fetch_write_allowed),
      .inval(ctrl.desc_inval_go),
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

  // Tags and entry states; a started fetch takes its entry at once, so later
  // lookups of the same index wait for it instead of fetching again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_valid   <= '0;
      samp_valid   <= '0;
      desc_filling <= '0;
      samp_filling <= '0;
      desc_rotor   <= '0;
      samp_rotor   <= '0;
    end else begin
      if (fetch_done) begin
        if (fetch_samp) begin
          samp_filling[fetch_entry] <= 1'b0;
          samp_valid[fetch_entry]   <= fetch_keep;
        end else begin
          desc_filling[fetch_entry] <= 1'b0;
          desc_valid[fetch_entry]   <= fetch_keep;
        end
      end
      if (desc_start) begin
        desc_valid[desc_victim] <= 1'b0;
        desc_filling[desc_victim] <= 1'b1;
        desc_rotor <= desc_victim + DSC_ENTRY_W'(1);
      end
      if (samp_start) begin
        samp_valid[samp_victim] <= 1'b0;
        samp_filling[samp_victim] <= 1'b1;
        samp_rotor <= samp_victim + DSC_ENTRY_W'(1);
      end
      if (parity_bad) begin
        if (desc_parity_bad) begin
          desc_valid[read.desc_entry] <= 1'b0;
        end
        if (samp_parity_bad) begin
          samp_valid[read.samp_entry] <= 1'b0;
        end
      end
      if (side.border_error_valid) begin
        samp_valid[side.border_error_samp_entry] <= 1'b0;
      end
      if (ctrl.desc_inval_go) begin
        desc_valid <= '0;
        samp_valid <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_start) begin
      desc_tag[desc_victim] <= desc_start_index;
    end
    if (samp_start) begin
      samp_tag[samp_victim] <= samp_start_index;
    end
    if (fetch_done) begin
      if (fetch_samp) begin
        samp_state[fetch_entry] <= fetch_result;
      end else begin
        desc_state[fetch_entry] <= fetch_result;
      end
    end
  end

  // Pins: every quad takes one on each of its entries and the filter drops it
  // when the result leaves, so a quad without entries pins entry 0. A parity
  // retry drops its pins at once.
  always_comb begin
    desc_pin_up = '0;
    samp_pin_up = '0;
    desc_pin_down = '0;
    samp_pin_down = '0;
    desc_flush_down = '0;
    samp_flush_down = '0;
    if (look_go) begin
      desc_pin_up[look_pin_desc] = 1'b1;
      samp_pin_up[look_pin_samp] = 1'b1;
    end
    if (side.unpin_valid) begin
      desc_pin_down[side.unpin_desc_entry] = 1'b1;
      samp_pin_down[side.unpin_samp_entry] = 1'b1;
    end
    if (parity_bad) begin
      desc_flush_down[read.desc_entry] = 1'b1;
      samp_flush_down[read.samp_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_pins <= '0;
      samp_pins <= '0;
    end else begin
      for (int entry = 0; entry < DSC_ENTRIES; entry++) begin
        desc_pins[entry] <= desc_pins[entry] + PIN_W'(desc_pin_up[entry])
                            - PIN_W'(desc_pin_down[entry]) - PIN_W'(desc_flush_down[entry]);
        samp_pins[entry] <= samp_pins[entry] + PIN_W'(samp_pin_up[entry])
                            - PIN_W'(samp_pin_down[entry]) - PIN_W'(samp_flush_down[entry]);
      end
    end
  end

  // Events
  always_comb begin
    err_event = '0;
    err_event[CNT_DESC_ERROR] = EVENT_W'(fault_push);
    err_event[CNT_DESC_PARITY] = EVENT_W'(parity_bad || side.border_error_valid);
    err_event[CNT_BUS_ERROR] = EVENT_W'(bus_error);
  end

endmodule
