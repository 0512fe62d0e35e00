// Assertions for the filter
module abt_filter_chk
  import abt_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_ready,
    input logic                      hazard,
    input logic                      advance,
    input logic                      corner_skip,
    input logic                      skip_corner_free,
    input logic                      skip_gap_empty,
    input logic                      out_valid,
    input logic                      out_ready,
    input result_t                   out_data,
    input logic    [DSC_ENTRY_W-1:0] out_desc_entry,
    input logic    [DSC_ENTRY_W-1:0] out_samp_entry,
    input logic                      unpin_valid,
    input logic    [DSC_ENTRY_W-1:0] unpin_desc_entry,
    input logic    [DSC_ENTRY_W-1:0] unpin_samp_entry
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

  // Result holds while stalled
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));

  // Passes flow whenever the result can move, except for one cycle after a back-to-back add
  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((!out_valid || out_ready) && !hazard) |-> in_ready);
  a_hazard_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hazard && (!out_valid || out_ready)) |=> !hazard);
  a_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid && !out_ready) |-> !in_ready);

  // Only a pass without a corner skips, and only over empty corner stages
  a_skip_corner_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (advance && corner_skip) |-> (skip_corner_free && skip_gap_empty));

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

endmodule

bind abt_filter abt_filter_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_ready(pass_in.ready),
    .hazard(hazard),
    .advance(advance),
    .corner_skip(corner_skip),
    .skip_corner_free(corner_valid[STAGE_WEIGHT] == '0),
    .skip_gap_empty(stage_valid[STAGE_CORNER-1:STAGE_WEIGHT+1] == '0),
    .out_valid(result_out.valid),
    .out_ready(result_out.ready),
    .out_data(result_out.data),
    .out_desc_entry(out_desc_entry),
    .out_samp_entry(out_samp_entry),
    .unpin_valid(side.unpin_valid),
    .unpin_desc_entry(side.unpin_desc_entry),
    .unpin_samp_entry(side.unpin_samp_entry)
);
