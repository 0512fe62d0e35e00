// Prefetch hints for the descriptor cache. A hint from the front end is
// registered, checked against the table sizes and queued per cache, and the
// queue heads are offered for a fetch start. A hint that finds its queue full
// is dropped, which costs only time. A hint equal to the last one queued in
// the same cache is dropped too, because a warp's beats mostly share indices.
module abt_dsc_prefetch
  import abt_pkg::*;
  import abt_dsc_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
           abt_prefetch_if.dsc                    prefetch,
    input  logic               [  DESC_INDEX_W:0] desc_count,
    input  logic               [  SAMP_INDEX_W:0] samp_count,
    input  logic                                  forget,
    output logic                                  desc_valid,
    output logic               [DESC_INDEX_W-1:0] desc_index,
    input  logic                                  desc_pop,
    output logic                                  samp_valid,
    output logic               [SAMP_INDEX_W-1:0] samp_index,
    input  logic                                  samp_pop
);

  logic                            hint_valid;
  logic [        DESC_INDEX_W-1:0] hint_desc;
  logic [        SAMP_INDEX_W-1:0] hint_samp;
  logic                            hint_usable;
  logic                            desc_push;
  logic                            samp_push;
  logic                            desc_room;
  logic                            samp_room;
  logic                            desc_last_valid;
  logic                            samp_last_valid;
  logic [        DESC_INDEX_W-1:0] desc_last;
  logic [        SAMP_INDEX_W-1:0] samp_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, the ready flags are enough
  logic [$clog2(HINT_DEPTH+1)-1:0] desc_fill_count;
  logic [$clog2(HINT_DEPTH+1)-1:0] samp_fill_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hint register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hint_valid <= 1'b0;
    end else begin
      hint_valid <= prefetch.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch.valid) begin
      hint_desc <= prefetch.desc_index;
      hint_samp <= prefetch.samp_index;
    end
  end

  // A quad with either index out of range uses neither entry
  assign hint_usable = hint_valid && ({1'b0, hint_desc} < desc_count)
                       && ({1'b0, hint_samp} < samp_count);
  assign desc_push = hint_usable && desc_room && !(desc_last_valid && desc_last == hint_desc);
  assign samp_push = hint_usable && samp_room && !(samp_last_valid && samp_last == hint_samp);

  // Last hint queued; the invalidate forgets it so that the same index is fetched again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_last_valid <= 1'b0;
      samp_last_valid <= 1'b0;
    end else if (forget) begin
      desc_last_valid <= 1'b0;
      samp_last_valid <= 1'b0;
    end else begin
      desc_last_valid <= desc_last_valid || desc_push;
      samp_last_valid <= samp_last_valid || samp_push;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_push) begin
      desc_last <= hint_desc;
    end
    if (samp_push) begin
      samp_last <= hint_samp;
    end
  end

  // Hint queues
  abt_fifo #(
      .payload_t(logic [DESC_INDEX_W-1:0]),
      .DEPTH(HINT_DEPTH)
  ) u_desc_hints (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(desc_push),
      .in_ready(desc_room),
      .in_data(hint_desc),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data(desc_index),
      .count(desc_fill_count)
  );

  abt_fifo #(
      .payload_t(logic [SAMP_INDEX_W-1:0]),
      .DEPTH(HINT_DEPTH)
  ) u_samp_hints (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(samp_push),
      .in_ready(samp_room),
      .in_data(hint_samp),
      .out_valid(samp_valid),
      .out_ready(samp_pop),
      .out_data(samp_index),
      .count(samp_fill_count)
  );

endmodule
