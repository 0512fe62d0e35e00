// Result return. Filtered results are sent to the shader against its result
// credits, with data cleared outside the lane mask and for any error status.
// A translation fault is handed to the fault manager, which parks the warp if
// it has a free park slot; beats of a parked warp are dropped. Every beat that
// leaves, sent or dropped, is reported to the front end once.
module abt_ret
  import abt_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           abt_stream_if.sink                 result_in,
           abt_warp_if.ret                    warp,
    output logic                              res_valid,
    output logic              [WARP_ID_W-1:0] res_warp_id,
    output logic              [   BEAT_W-1:0] res_beat,
    output logic              [    LANES-1:0] res_lane_mask,
    output logic              [          2:0] res_status,
    output logic              [ RESULT_W-1:0] res_data,
    input  logic                              res_credit
);

  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned LANE_W = CHANNELS * FP16_W;

  // Input skid keeps the ready towards the filter registered
  logic    head_valid;
  logic    head_take;
  result_t head;

  abt_skid #(
      .payload_t(result_t)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(result_in.valid),
      .in_ready(result_in.ready),
      .in_data(result_in.data),
      .out_valid(head_valid),
      .out_ready(head_take),
      .out_data(head)
  );

  // Decision for the head result
  logic    [CREDIT_W-1:0] credit;
  logic                   reported;
  logic                   head_parked;
  logic                   fault_raise;
  logic                   drop;
  logic                   send;
  status_e                send_status;
  logic    [RESULT_W-1:0] send_data;

  assign head_parked = warp.parked[head.id.tag.slot];
  assign fault_raise = head_valid && head.xlate_fault && !head_parked && !reported;
  assign drop = head_valid && (head_parked || (fault_raise && warp.fault_parked));
  assign send = head_valid && !drop && (credit != '0);
  assign head_take = drop || send;

  /* verilator lint_off UNUSEDSIGNAL */
  // The fault manager puts the park slot into its own record
  logic unused_park_slot;
  assign unused_park_slot = ^warp.fault_park_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign warp.fault_valid = fault_raise;
  assign warp.fault_id = head.id;
  assign warp.fault_va = head.fault_va;

  always_comb begin
    send_status = head.xlate_fault ? STATUS_XLATE_FAULT : head.status;
    send_data   = '0;
    if (send_status == STATUS_OK) begin
      for (int lane_index = 0; lane_index < LANES; lane_index++) begin
        if (head.id.lane_mask[lane_index]) begin
          send_data[lane_index*LANE_W+:LANE_W] = head.data[lane_index*LANE_W+:LANE_W];
        end
      end
    end
  end

  // A fault that found no park slot is reported once, even when the beat then
  // waits for a result credit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reported <= 1'b0;
    end else if (head_take) begin
      reported <= 1'b0;
    end else if (fault_raise) begin
      reported <= 1'b1;
    end
  end

  // Result credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit <= '0;
    end else begin
      credit <= credit + CREDIT_W'(res_credit) - CREDIT_W'(send);
    end
  end

  // Result port and done report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      res_warp_id <= '0;
      res_beat <= '0;
      res_lane_mask <= '0;
      res_status <= '0;
      res_data <= '0;
      warp.done_valid <= 1'b0;
      warp.done_tag <= '0;
      warp.done_dropped <= 1'b0;
      warp.done_desc_error <= 1'b0;
    end else begin
      res_valid <= send;
      res_warp_id <= send ? head.id.warp_id : '0;
      res_beat <= send ? head.id.tag.beat : '0;
      res_lane_mask <= send ? head.id.lane_mask : '0;
      res_status <= send ? send_status : STATUS_OK;
      res_data <= send ? send_data : '0;
      warp.done_valid <= head_take;
      warp.done_tag <= head.id.tag;
      warp.done_dropped <= drop;
      warp.done_desc_error <= send && (send_status == STATUS_DESC_ERROR);
    end
  end

endmodule
