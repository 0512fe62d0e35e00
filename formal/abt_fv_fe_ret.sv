// Front end, an in-order pipeline of PIPE_DEPTH entries and result return, with a
// shader that keeps to the request rules and no translation faults. Beats have
// all lanes or none, and one input stands for every reason issue can stall.
module abt_fv_fe_ret
  import abt_pkg::*;
#(
    parameter int unsigned PIPE_DEPTH   = 2,
    parameter bit          CHECK_ORDER  = 1'b1,
    parameter bit          CHECK_CREDIT = 1'b1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 req_valid,
    input logic [WARP_ID_W-1:0] req_warp_id,
    input logic [   BEAT_W-1:0] req_beat,
    input logic                 req_empty,
    input logic                 issue_stall,
    input logic                 pipe_ready,
    input logic                 res_credit,
    input logic [WARP_ID_W-1:0] watch_id
);
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned RESULT_CREDITS = 255;

  abt_stream_if #(
      .payload_t(quad_req_t)
  ) quad_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fault_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(result_t)
  ) result_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_prefetch_if prefetch (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_warp_if warp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_ctrl_if ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic        req_credit;
  logic        quiet;
  err_count_t  err_event;
  perf_count_t perf_event;

  always_comb begin
    ctrl.cfg = '0;
    ctrl.cfg.enable = 1'b1;
    ctrl.texel_inval_pending = issue_stall;
    ctrl.desc_inval_pending = 1'b0;
    ctrl.desc_inval_go = 1'b0;
    ctrl.tlb_inval_req = 1'b0;
    fault_out.ready = 1'b1;
    warp.fault_parked = 1'b0;
    warp.fault_park_slot = '0;
    warp.parked = '0;
    warp.hold_valid = 1'b0;
    warp.hold_slot = '0;
    warp.hold_beat = '0;
    warp.cmd_valid = 1'b0;
    warp.cmd = PARK_CMD_NONE;
    warp.cmd_slot = '0;
  end

  abt_fe u_fe (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_warp_id(req_warp_id),
      .req_beat(req_beat),
      .req_op('0),
      .req_desc_index('0),
      .req_samp_index('0),
      .req_lane_mask(req_empty ? '0 : '1),
      .req_coord_s('0),
      .req_coord_t('0),
      .req_coord_r('0),
      .req_lod('0),
      .req_grad('0),
      .req_credit(req_credit),
      .quad_out(quad_out.source),
      .prefetch(prefetch.fe),
      .warp(warp.fe),
      .ctrl(ctrl.fe),
      .fault_out(fault_out.source),
      .quiet(quiet),
      .err_event(err_event),
      .perf_event(perf_event)
  );

  // Pipeline between the two: in order, with stalls
  quad_id_t                            pipe_in;
  quad_id_t                            pipe_out;
  logic                                pipe_valid;
  logic     [$clog2(PIPE_DEPTH+1)-1:0] pipe_count;

  // The descriptor index comes from the request RAM and plays no part in the order
  always_comb begin
    pipe_in = quad_out.data.id;
    pipe_in.desc_index = '0;
  end

  abt_fifo #(
      .payload_t(quad_id_t),
      .DEPTH(PIPE_DEPTH)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(quad_out.valid),
      .in_ready(quad_out.ready),
      .in_data(pipe_in),
      .out_valid(pipe_valid),
      .out_ready(result_in.ready && pipe_ready),
      .out_data(pipe_out),
      .count(pipe_count)
  );

  always_comb begin
    result_in.valid = pipe_valid && pipe_ready;
    result_in.data = '0;
    result_in.data.id = pipe_out;
  end

  logic                 res_valid;
  logic [WARP_ID_W-1:0] res_warp_id;
  logic [   BEAT_W-1:0] res_beat;
  logic [    LANES-1:0] res_lane_mask;
  logic [          2:0] res_status;
  logic [ RESULT_W-1:0] res_data;

  abt_ret u_ret (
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

  // Reset in the first cycle, then the watched warp id stays the same
  logic                 started = 1'b0;
  logic [WARP_ID_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    watch_q <= watch_id;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (watch_id == watch_q);
    end
  end

  // Warp ids are only compared for equality, so four ids with id 0 watched
  // keep every case where the watched warp shares its id or not
  always_comb begin
    assume (watch_id == '0);
    assume (req_warp_id < WARP_ID_W'(4));
  end

  // Shader: beats in order without interleaving, beat 0 against a request credit,
  // result credits up to the specification's 255
  logic [ BEAT_W-1:0] next_beat;
  logic [COUNT_W-1:0] request_credits;
  logic [COUNT_W-1:0] live_warps;
  logic [COUNT_W-1:0] result_credits;
  logic               warp_start;
  logic               warp_retire;

  assign warp_start = req_valid && (req_beat == '0);
  assign warp_retire = warp.done_valid && !warp.done_dropped && (warp.done_tag.beat == BEAT_W'(BEATS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_beat <= '0;
      request_credits <= '0;
      live_warps <= '0;
      result_credits <= '0;
    end else begin
      if (req_valid) begin
        next_beat <= req_beat + 1'b1;
      end
      request_credits <= request_credits + COUNT_W'(req_credit) - COUNT_W'(warp_start);
      live_warps <= live_warps + COUNT_W'(warp_start) - COUNT_W'(warp_retire);
      result_credits <= result_credits + COUNT_W'(res_credit) - COUNT_W'(res_valid);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (req_valid) begin
        assume (req_beat == next_beat);
      end
      if (warp_start) begin
        assume (request_credits != '0);
      end
      if (res_credit) begin
        assume (result_credits < COUNT_W'(RESULT_CREDITS));
      end
    end
  end

  // Watched warp id: beats sent and results returned
  logic [   BEAT_W-1:0] watch_next;
  logic [  COUNT_W-1:0] watch_sent;
  logic [  COUNT_W-1:0] watch_returned;
  logic                 watch_in;
  logic                 watch_out;
  logic [WARP_ID_W-1:0] current_id;

  always_ff @(posedge clk) begin
    if (warp_start) begin
      current_id <= req_warp_id;
    end
  end

  assign watch_in  = req_valid && ((req_beat == '0) ? (req_warp_id == watch_id) : (current_id == watch_id));
  assign watch_out = res_valid && (res_warp_id == watch_id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_next <= '0;
      watch_sent <= '0;
      watch_returned <= '0;
    end else begin
      if (watch_out) begin
        watch_next <= watch_next + 1'b1;
      end
      watch_sent <= watch_sent + COUNT_W'(watch_in);
      watch_returned <= watch_returned + COUNT_W'(watch_out);
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // Beat order, nothing returned twice or without a request
      if (CHECK_ORDER && watch_out) begin
        assert (res_beat == watch_next);
        assert (watch_returned < watch_sent);
      end

      // Request credits: held by the shader, in use by a warp, on the wire or waiting
      if (CHECK_CREDIT) begin
        assert ((request_credits + live_warps + COUNT_W'(req_credit) + COUNT_W'(u_fe.credit_pending))
              == COUNT_W'(WARP_SLOTS));
      end

      // Result credits
      assert (!CHECK_CREDIT || (result_credits <= COUNT_W'(RESULT_CREDITS)));
      if (CHECK_CREDIT && res_valid) begin
        assert (result_credits != '0);
      end
    end
  end
endmodule
