// Result return alone: result credits are conserved and each warp's results leave in beat order
module abt_fv_ret
  import abt_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic [WARP_SLOT_W-1:0] in_slot,
    input logic [     BEAT_W-1:0] in_beat,
    input logic                   in_xlate_fault,
    input logic                   res_credit,
    input logic                   fault_parked,
    input logic [ WARP_SLOTS-1:0] parked,
    input logic [WARP_SLOT_W-1:0] watch_slot
);
  localparam int unsigned BALANCE_W = 10;
  localparam int unsigned CREDIT_LIMIT = 255;

  abt_stream_if #(
      .payload_t(result_t)
  ) result_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_warp_if warp (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                 res_valid;
  logic [WARP_ID_W-1:0] res_warp_id;
  logic [   BEAT_W-1:0] res_beat;
  logic [    LANES-1:0] res_lane_mask;
  logic [          2:0] res_status;
  logic [ RESULT_W-1:0] res_data;

  // The warp id names the slot, so the watched warp is one slot
  always_comb begin
    result_in.valid = in_valid;
    result_in.data = '0;
    result_in.data.id.tag.slot = in_slot;
    result_in.data.id.tag.beat = in_beat;
    result_in.data.id.warp_id = WARP_ID_W'(in_slot);
    result_in.data.xlate_fault = in_xlate_fault;
    warp.fault_parked = fault_parked && warp.fault_valid;
    warp.fault_park_slot = '0;
    warp.parked = parked;
    warp.hold_valid = 1'b0;
    warp.hold_slot = '0;
    warp.hold_beat = '0;
    warp.cmd_valid = 1'b0;
    warp.cmd = PARK_CMD_NONE;
    warp.cmd_slot = '0;
    warp.idle = '0;
  end

  abt_ret dut (
      .clk(clk),
      .rst_n(rst_n),
      .result_in(result_in.sink),
      .warp(warp.ret),
      .res_valid(res_valid),
      .res_warp_id(res_warp_id),
      .res_beat(res_beat),
      .res_lane_mask(res_lane_mask),
      .res_status(res_status),
      .res_data(res_data),
      .res_credit(res_credit)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The watched slot stays the same
  logic [WARP_SLOT_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    watch_q <= watch_slot;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (watch_slot == watch_q);
    end
  end

  // Shader credit count: given minus results seen, at most CREDIT_LIMIT outstanding
  logic [BALANCE_W-1:0] balance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      balance <= '0;
    end else begin
      balance <= balance + BALANCE_W'(res_credit) - BALANCE_W'(res_valid);
    end
  end

  always_comb begin
    if (rst_n && res_credit) begin
      assume (balance < BALANCE_W'(CREDIT_LIMIT));
    end
  end

  // The filter holds a stalled result
  logic                   hold_valid_q;
  logic [WARP_SLOT_W-1:0] hold_slot_q;
  logic [     BEAT_W-1:0] hold_beat_q;
  logic                   hold_fault_q;

  always_ff @(posedge clk) begin
    hold_valid_q <= rst_n && in_valid && !result_in.ready;
    hold_slot_q  <= in_slot;
    hold_beat_q  <= in_beat;
    hold_fault_q <= in_xlate_fault;
  end

  always_comb begin
    if (hold_valid_q) begin
      assume (in_valid && (in_slot == hold_slot_q) && (in_beat == hold_beat_q)
              && (in_xlate_fault == hold_fault_q));
    end
  end

  // The watched slot's beats enter in order
  logic [BEAT_W-1:0] next_in;
  logic [BEAT_W-1:0] next_out;
  logic              watch_in;
  logic              watch_out;

  assign watch_in  = result_in.valid && result_in.ready && (in_slot == watch_slot);
  assign watch_out = warp.done_valid && (warp.done_tag.slot == watch_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_in  <= '0;
      next_out <= '0;
    end else begin
      if (watch_in) begin
        next_in <= next_in + 1'b1;
      end
      if (watch_out) begin
        next_out <= next_out + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && result_in.valid && (in_slot == watch_slot)) begin
      assume (in_beat == next_in);
    end
  end

  // Beats of the watched slot held inside, oldest first: done report, skid head, skid spare
  logic              main_watch;
  logic              spare_watch;
  logic [BEAT_W-1:0] main_expected;
  logic [BEAT_W-1:0] spare_expected;

  assign main_watch = dut.u_skid.out_valid && (dut.u_skid.main_data.id.tag.slot == watch_slot);
  assign spare_watch = dut.u_skid.spare_valid && (dut.u_skid.spare_data.id.tag.slot == watch_slot);
  assign main_expected = next_out + BEAT_W'(watch_out);
  assign spare_expected = main_expected + BEAT_W'(main_watch);

  // Properties
  always_comb begin
    if (rst_n) begin
      assert (!balance[BALANCE_W-1]);
      assert (BALANCE_W'(dut.credit) + BALANCE_W'(res_valid) == balance);
      assert (balance <= BALANCE_W'(CREDIT_LIMIT));
      if (res_valid && (res_warp_id == WARP_ID_W'(watch_slot))) begin
        assert (res_beat == next_out);
      end
      if (watch_out) begin
        assert (warp.done_tag.beat == next_out);
      end

      // Invariants that make the order proof inductive
      if (res_valid) begin
        assert (warp.done_valid && !warp.done_dropped && (res_beat == warp.done_tag.beat)
                && (res_warp_id == WARP_ID_W'(warp.done_tag.slot)));
      end
      assert (!dut.u_skid.spare_valid || dut.u_skid.out_valid);
      if (dut.u_skid.out_valid) begin
        assert (dut.u_skid.main_data.id.warp_id == WARP_ID_W'(dut.u_skid.main_data.id.tag.slot));
      end
      if (dut.u_skid.spare_valid) begin
        assert (dut.u_skid.spare_data.id.warp_id == WARP_ID_W'(dut.u_skid.spare_data.id.tag.slot));
      end
      if (main_watch) begin
        assert (dut.u_skid.main_data.id.tag.beat == main_expected);
      end
      if (spare_watch) begin
        assert (dut.u_skid.spare_data.id.tag.beat == spare_expected);
      end
      assert (next_in == spare_expected + BEAT_W'(spare_watch));
    end
  end
endmodule
