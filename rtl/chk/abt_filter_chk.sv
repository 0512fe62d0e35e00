// Assertions for the filter
module abt_filter_chk
  import abt_pkg::*;
  import abt_filter_pkg::*;
#(
    parameter int unsigned COPIES = 1
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        in_ready,
    input logic    [         COPIES-1:0]               advance,
    input logic    [TEXELS_PER_PASS-1:0][FOLDED_W-1:0] fold,
    input logic    [TEXELS_PER_PASS-1:0]               fold_footprint,
    input logic                                        fold_valid,
    input logic                                        out_valid,
    input logic                                        out_ready,
    input result_t                                     out_data,
    input logic    [    DSC_ENTRY_W-1:0]               out_desc_entry,
    input logic    [    DSC_ENTRY_W-1:0]               out_samp_entry,
    input logic                                        unpin_valid,
    input logic    [    DSC_ENTRY_W-1:0]               unpin_desc_entry,
    input logic    [    DSC_ENTRY_W-1:0]               unpin_samp_entry,
    input logic                                        border_write,
    input logic    [    DSC_ENTRY_W-1:0]               border_write_entry,
    input logic                                        border_read,
    input logic    [    DSC_ENTRY_W-1:0]               border_read_entry
);

  localparam int unsigned LANE_W = CHANNELS * FP16_W;

  function automatic logic masked_lanes_zero(input logic [LANES-1:0] mask,
                                             input logic [RESULT_W-1:0] data);
    logic zero;
    zero = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!mask[lane] && (data[lane*LANE_W+:LANE_W] != '0)) begin
        zero = 1'b0;
      end
    end
    return zero;
  endfunction

  localparam int unsigned TAPS = TEXELS_PER_PASS / LANES;
  localparam int unsigned FOLDED_ONE = 3 << (2 * SUBTEXEL_W);

  // The folded weights of a lane in a pass add up to three, a corner or not
  function automatic logic folds_whole(input logic [TEXELS_PER_PASS-1:0][FOLDED_W-1:0] weight,
                                       input logic [TEXELS_PER_PASS-1:0] footprint);
    logic whole;
    whole = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned sum;
      sum = 0;
      for (int tap = 0; tap < TAPS; tap++) begin
        sum += int'(weight[lane*TAPS+tap]);
      end
      if (sum != ((footprint[lane*TAPS+:TAPS] != '0) ? FOLDED_ONE : 0)) begin
        whole = 1'b0;
      end
    end
    return whole;
  endfunction

  // The fold registers carry no reset and load on every advance, so only a stage that holds
  // a pass is checked; a reset of one cycle can leave them as they started
  a_fold_whole :
  assert property (@(posedge clk) disable iff (!rst_n) fold_valid |-> folds_whole(
      fold, fold_footprint
  ));

  // Result holds while stalled
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));

  // The pipeline stalls only behind a stalled result, and every stage on the same cycle
  a_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |-> out_valid);
  a_in_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      in_ready
  ) |-> $past(
      out_valid && !out_ready
  ));
  a_advance_copies :
  assert property (@(posedge clk) disable iff (!rst_n) advance == {COPIES{in_ready}});

  // Zero data for errors and for lanes outside the mask
  a_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && out_data.status != STATUS_OK) |-> (out_data.data == '0));
  a_mask_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> masked_lanes_zero(
      out_data.id.lane_mask, out_data.data
  ));
  a_status_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_data.status <= STATUS_DATA_ERROR));
  a_xlate_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && out_data.xlate_fault) |-> (out_data.status == STATUS_XLATE_FAULT));

  // One unpin for every result that leaves, naming its entries
  a_unpin_once :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid && out_ready) |=> unpin_valid);
  a_unpin_only :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_valid && out_ready) |=> !unpin_valid);
  a_unpin_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && out_ready) |=>
      (unpin_desc_entry == $past(
      out_desc_entry
  ) && unpin_samp_entry == $past(
      out_samp_entry
  )));


  // Border colour entries written since reset. A read in the cycle of the write returns the
  // old word, so only earlier writes count.
  logic [DSC_ENTRIES-1:0] border_written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      border_written_q <= '0;
    end else if (border_write) begin
      border_written_q[border_write_entry] <= 1'b1;
    end
  end

  a_border_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      border_read |-> border_written_q[border_read_entry]);
endmodule

bind abt_filter abt_filter_chk #(
    .COPIES(COPIES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_ready(pass_in.ready),
    .advance(advance),
    .fold(fold),
    .fold_footprint(fold_footprint),
    .fold_valid(stage_valid[0]),
    .out_valid(result_out.valid),
    .out_ready(result_out.ready),
    .out_data(result_out.data),
    .out_desc_entry(out_desc_entry),
    .out_samp_entry(out_samp_entry),
    .unpin_valid(side.unpin_valid),
    .unpin_desc_entry(side.unpin_desc_entry),
    .unpin_samp_entry(side.unpin_samp_entry),
    .border_write(side.border_valid),
    .border_write_entry(side.border_entry),
    .border_read(u_border_ram.read),
    .border_read_entry(u_border_ram.raddr)
);
