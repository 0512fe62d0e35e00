// Fetch slots of the descriptor cache. Up to FETCHES descriptor and as many
// sampler fetches are in flight at once, each with its own read ID. A returned
// block is checked as it arrives and waits, reduced to the fields that are
// kept, in a queue for the fill sequencer, so entries fill in the order of
// return. A failed prefetch leaves its entry invalid instead of failed.
module abt_dsc_fetch
  import abt_pkg::*;
  import abt_dsc_pkg::*;
#(
    parameter int unsigned FETCHES = DSC_FETCHES,
    localparam int unsigned FETCH_SLOT_W = $clog2(FETCHES)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         desc_start,
    input  logic                                         desc_start_prefetch,
    input  logic                [       DSC_ENTRY_W-1:0] desc_start_entry,
    input  logic                [PA_W-1:SAMP_BYTES_LOG2] desc_start_pa,
    input  logic                                         samp_start,
    input  logic                                         samp_start_prefetch,
    input  logic                [       DSC_ENTRY_W-1:0] samp_start_entry,
    input  logic                [PA_W-1:SAMP_BYTES_LOG2] samp_start_pa,
    output logic                                         desc_free,
    output logic                                         samp_free,
    output logic                                         busy,
           abt_axi_rd_if.client                          axi,
    input  logic                                         write_allowed,
    output logic                                         done,
    output logic                                         fill_samp,
    output logic                [       DSC_ENTRY_W-1:0] fill_entry,
    output entry_state_e                                 fill_result,
    output logic                                         fill_keep,
    output logic                [        DESC_RAM_W-1:0] desc_wdata,
    output logic                [       LEVEL_RAM_W-1:0] level_wdata,
    output logic                [        SAMP_RAM_W-1:0] samp_wdata,
    output logic                [                  63:0] fill_border,
    output logic                                         bus_error
);

  // Slot numbers are the low bits of the read IDs, within the ID ranges
  if ((1 << FETCH_SLOT_W) != FETCHES || FETCHES < 2 || FETCHES > DSC_FETCHES) begin : g_fetches_check
    $error("abt_dsc_fetch: FETCHES must be a power of two from 2 to DSC_FETCHES");
  end

  localparam int unsigned POOLS = 2;
  localparam int unsigned POOL_DESC = 0;
  localparam int unsigned POOL_SAMP = 1;
  localparam int unsigned BEAT_DEPTH = POOLS * FETCHES;
  localparam int unsigned DESC_BITS = 256;
  localparam int unsigned SAMP_BITS = 128;
  // Sampler IDs start a full set of descriptor IDs above the first one
  localparam int unsigned SAMP_ID_BIT = $clog2(ARID_SAMP_FIRST - ARID_DESC_FIRST);
  localparam logic [AXI_ID_W-1:0] ID_FREE_BITS = (ARID_SAMP_FIRST ^ ARID_DESC_FIRST)
                                                 | AXI_ID_W'(FETCHES - 1);

  // Slot tables
  logic [POOLS-1:0][FETCHES-1:0] slot_busy;
  logic [POOLS-1:0][FETCHES-1:0] slot_issue;
  logic [POOLS-1:0][FETCHES-1:0] slot_wait;
  logic [POOLS-1:0][FETCHES-1:0] slot_prefetch;
  logic [POOLS-1:0][FETCHES-1:0][DSC_ENTRY_W-1:0] slot_entry;
  logic [POOLS-1:0][FETCHES-1:0][PA_W-1:SAMP_BYTES_LOG2] slot_pa;
  logic [FETCH_SLOT_W-1:0] desc_slot;
  logic [FETCH_SLOT_W-1:0] samp_slot;

  // Address channel
  logic ar_load;
  logic ar_pick;
  logic ar_pick_samp;
  logic [FETCH_SLOT_W-1:0] ar_pick_slot;

  // Returned blocks
  logic r_ours;
  logic r_samp;
  logic [FETCH_SLOT_W-1:0] r_slot;
  logic [DESC_BYTES_LOG2:SAMP_BYTES_LOG2] r_part;
  logic r_take;
  desc_t r_desc;
  samp_t r_samp_data;
  desc_word_t r_desc_word;
  samp_fill_t r_samp_fill;
  fetch_beat_t r_beat;
  logic beat_valid;
  logic beat_ready;
  fetch_beat_t beat;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the checker reads it, to prove that no returned block is dropped
  logic beat_room;
  // The slot tables bound the queue, so its count is not needed
  logic [$clog2(BEAT_DEPTH+1)-1:0] beat_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fill sequencer; its slot field is as wide as the largest set of fetch slots
  /* verilator lint_off UNUSEDSIGNAL */
  // The top bits are zero with fewer slots
  logic [FETCH_W-1:0] fill_beat_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FETCH_SLOT_W-1:0] fill_slot;

  function automatic logic [FETCH_SLOT_W-1:0] first_slot(input logic [FETCHES-1:0] vector);
    logic [FETCH_SLOT_W-1:0] index;
    index = '0;
    for (int slot = FETCHES - 1; slot >= 0; slot--) begin
      if (vector[slot]) begin
        index = FETCH_SLOT_W'(slot);
      end
    end
    return index;
  endfunction

  // Validation reads only the fields it checks
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic desc_ok(input desc_t desc);
    logic [DIM_W:0] width;
    logic [DIM_W:0] height;
    logic [DIM_W:0] larger;
    logic ok;
    width = {1'b0, desc.width_m1} + (DIM_W + 1)'(1);
    height = {1'b0, desc.height_m1} + (DIM_W + 1)'(1);
    larger = (width > height) ? width : height;
    ok = desc.valid && (desc.reserved == '0);
    ok = ok && (desc.format <= 4'(FMT_BC7));
    if (desc.srgb) begin
      ok = ok && (desc.format == 4'(FMT_RGBA8) || desc.format == 4'(FMT_BC1)
                  || desc.format == 4'(FMT_BC2) || desc.format == 4'(FMT_BC3)
                  || desc.format == 4'(FMT_BC7));
    end
    ok = ok && (desc.view != 2'd3);
    ok = ok && (desc.base[LINE_OFS_W-1:0] == '0);
    ok = ok && ((larger >> desc.levels_m1) != '0);
    if (desc.view == 2'(VIEW_2D)) begin
      ok = ok && (desc.layers_m1 == '0);
    end
    if (desc.view == 2'(VIEW_CUBE)) begin
      ok = ok && (desc.width_m1 == desc.height_m1) && (desc.layers_m1 == LAYER_W'(5));
    end
    return ok;
  endfunction

  function automatic logic samp_ok(input samp_t samp);
    logic ok;
    ok = samp.valid && (samp.reserved == '0);
    ok = ok && (samp.mip_mode != 2'd3);
    ok = ok && (samp.max_aniso != '0) && (samp.max_aniso <= 5'(MAX_ANISO));
    ok = ok && (samp.min_lod <= samp.max_lod);
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Free slots
  assign desc_free = !(&slot_busy[POOL_DESC]);
  assign samp_free = !(&slot_busy[POOL_SAMP]);
  assign busy = |slot_busy;
  assign desc_slot = first_slot(~slot_busy[POOL_DESC]);
  assign samp_slot = first_slot(~slot_busy[POOL_SAMP]);

  // Address channel: descriptors before samplers, lowest slot first
  assign ar_load = !axi.ar_valid || axi.ar_ready;
  assign ar_pick = |slot_issue;
  assign ar_pick_samp = !(|slot_issue[POOL_DESC]);
  assign ar_pick_slot = ar_pick_samp ? first_slot(
      slot_issue[POOL_SAMP]
  ) : first_slot(
      slot_issue[POOL_DESC]
  );
  assign axi.ar_len = 8'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.ar_valid <= 1'b0;
    end else if (ar_load) begin
      axi.ar_valid <= ar_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load && ar_pick) begin
      axi.ar_id   <= (ar_pick_samp ? ARID_SAMP_FIRST : ARID_DESC_FIRST) + AXI_ID_W'(ar_pick_slot);
      axi.ar_addr <= {slot_pa[ar_pick_samp][ar_pick_slot][PA_W-1:BLOCK_LOG2], BLOCK_LOG2'(0)};
    end
  end

  // Returned blocks: the ID names the slot, the slot's address names the part of the block
  assign r_ours = (axi.r_id & ~ID_FREE_BITS) == ARID_DESC_FIRST;
  assign r_samp = axi.r_id[SAMP_ID_BIT];
  assign r_slot = axi.r_id[FETCH_SLOT_W-1:0];
  assign r_part = slot_pa[r_samp][r_slot][DESC_BYTES_LOG2:SAMP_BYTES_LOG2];
  assign r_take = axi.r_valid && r_ours && slot_wait[r_samp][r_slot];
  assign r_desc = desc_t'(axi.r_data[DESC_BITS*r_part[DESC_BYTES_LOG2]+:DESC_BITS]);
  assign r_samp_data = samp_t'(axi.r_data[SAMP_BITS*r_part+:SAMP_BITS]);

  always_comb begin
    r_desc_word.base_line = r_desc.base[VA_W-1:LINE_OFS_W];
    r_desc_word.format = format_e'(r_desc.format);
    r_desc_word.srgb = r_desc.srgb;
    r_desc_word.view = view_e'(r_desc.view);
    r_desc_word.width_m1 = r_desc.width_m1;
    r_desc_word.height_m1 = r_desc.height_m1;
    r_desc_word.layers_m1 = r_desc.layers_m1;
    r_desc_word.levels_m1 = r_desc.levels_m1;
    r_samp_fill.border = r_samp_data.border;
    r_samp_fill.state.mag_linear = r_samp_data.mag_linear;
    r_samp_fill.state.min_linear = r_samp_data.min_linear;
    r_samp_fill.state.mip_mode = mip_mode_e'(r_samp_data.mip_mode);
    r_samp_fill.state.address_u = addr_mode_e'(r_samp_data.address_u);
    r_samp_fill.state.address_v = addr_mode_e'(r_samp_data.address_v);
    r_samp_fill.state.max_aniso = r_samp_data.max_aniso;
    r_samp_fill.state.lod_bias = r_samp_data.lod_bias;
    r_samp_fill.state.min_lod = r_samp_data.min_lod;
    r_samp_fill.state.max_lod = r_samp_data.max_lod;
  end

  always_comb begin
    r_beat.samp = r_samp;
    r_beat.slot = FETCH_W'(r_slot);
    r_beat.good = (axi.r_resp == RESP_OKAY) || (axi.r_resp == RESP_EXOKAY);
    if (r_samp) begin
      r_beat.valid = samp_ok(r_samp_data);
      r_beat.data  = FILL_DATA_W'(r_samp_fill);
    end else begin
      r_beat.valid = desc_ok(r_desc);
      r_beat.data  = FILL_DATA_W'(r_desc_word);
    end
  end

  abt_fifo #(
      .payload_t(fetch_beat_t),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(r_take),
      .in_ready(beat_room),
      .in_data(r_beat),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(beat),
      .count(beat_count)
  );

  // Slot states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy  <= '0;
      slot_issue <= '0;
      slot_wait  <= '0;
    end else begin
      if (ar_load && ar_pick) begin
        slot_issue[ar_pick_samp][ar_pick_slot] <= 1'b0;
        slot_wait[ar_pick_samp][ar_pick_slot]  <= 1'b1;
      end
      if (r_take) begin
        slot_wait[r_samp][r_slot] <= 1'b0;
      end
      if (done) begin
        slot_busy[fill_samp][fill_slot] <= 1'b0;
      end
      if (desc_start) begin
        slot_busy[POOL_DESC][desc_slot]  <= 1'b1;
        slot_issue[POOL_DESC][desc_slot] <= 1'b1;
      end
      if (samp_start) begin
        slot_busy[POOL_SAMP][samp_slot]  <= 1'b1;
        slot_issue[POOL_SAMP][samp_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_start) begin
      slot_entry[POOL_DESC][desc_slot] <= desc_start_entry;
      slot_pa[POOL_DESC][desc_slot] <= desc_start_pa;
      slot_prefetch[POOL_DESC][desc_slot] <= desc_start_prefetch;
    end
    if (samp_start) begin
      slot_entry[POOL_SAMP][samp_slot] <= samp_start_entry;
      slot_pa[POOL_SAMP][samp_slot] <= samp_start_pa;
      slot_prefetch[POOL_SAMP][samp_slot] <= samp_start_prefetch;
    end
  end

  // Entry of the block being finished; a failed prefetch is not kept, so the
  // quad's own lookup fetches again and makes the record
  assign fill_slot  = FETCH_SLOT_W'(fill_beat_slot);
  assign fill_entry = slot_entry[fill_samp][fill_slot];
  assign fill_keep  = (fill_result == ENTRY_GOOD) || !slot_prefetch[fill_samp][fill_slot];

  abt_dsc_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat(beat),
      .write_allowed(write_allowed),
      .done(done),
      .fill_samp(fill_samp),
      .fill_slot(fill_beat_slot),
      .fill_result(fill_result),
      .desc_wdata(desc_wdata),
      .level_wdata(level_wdata),
      .samp_wdata(samp_wdata),
      .fill_border(fill_border),
      .bus_error(bus_error)
  );

endmodule
