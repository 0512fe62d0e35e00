// Front end, an in-order pipeline and result return, driven by a lawful shader
module abt_fv_fe_ret
  import abt_pkg::*;
#(
    parameter int unsigned PIPE_DEPTH   = 2,
    parameter bit          CHECK_CREDIT = 1'b1,
    parameter bit          CHECK_SLOTS  = 1'b1,
    parameter bit          CHECK_ORDER  = 1'b1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 req_valid,
    input logic [WARP_ID_W-1:0] req_warp_id,
    input logic [   BEAT_W-1:0] req_beat,
    input logic                 req_empty,
    input logic                 issue_stall,
    input logic                 fault_ready,
    input logic                 pipe_ready,
    input logic                 res_credit
);
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned RESULT_CREDITS = 255;
  localparam int unsigned WARP_IDS = 4;
  localparam logic [WARP_ID_W-1:0] WATCH_ID = '0;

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

  // Issue stalls through the descriptor invalidate, which holds issue the way a
  // cleared CTRL.ENABLE does, and through the fault record port
  always_comb begin
    ctrl.cfg = '0;
    ctrl.cfg.enable = 1'b1;
    ctrl.texel_inval_pending = 1'b0;
    ctrl.desc_inval_pending = issue_stall;
    ctrl.desc_inval_go = 1'b0;
    ctrl.tlb_inval_req = 1'b0;
    fault_out.ready = fault_ready;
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

  // Rest of the pipeline: in order, with stalls
  quad_id_t                            pipe_in;
  quad_id_t                            pipe_out;
  logic                                pipe_valid;
  logic     [$clog2(PIPE_DEPTH+1)-1:0] pipe_count;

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

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Shader
  logic [ BEAT_W-1:0] next_beat;
  logic [COUNT_W-1:0] request_credits;
  logic [COUNT_W-1:0] live_warps;
  logic [COUNT_W-1:0] result_credits;
  logic               warp_start;
  logic               warp_retire;

  assign warp_start = req_valid && (req_beat == '0);
  assign warp_retire = warp.done_valid && !warp.done_dropped
                       && (warp.done_tag.beat == BEAT_W'(BEATS - 1));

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

  // Warp ids are only compared for equality. At most four warps start within
  // the depths we run, so four ids keep every pattern of shared ids.
  always_comb begin
    assume (req_warp_id < WARP_ID_W'(WARP_IDS));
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

  // Watched warp id: the next beat expected, and beats sent less results seen.
  // The difference does not wrap in a long run, where two counts would.
  logic [WARP_ID_W-1:0] current_id;
  logic [   BEAT_W-1:0] watch_next;
  logic [  COUNT_W-1:0] watch_outstanding;
  logic                 watch_in;
  logic                 watch_out;

  always_ff @(posedge clk) begin
    if (warp_start) begin
      current_id <= req_warp_id;
    end
  end

  assign watch_in  = req_valid && ((warp_start ? req_warp_id : current_id) == WATCH_ID);
  assign watch_out = res_valid && (res_warp_id == WATCH_ID);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_next <= '0;
      watch_outstanding <= '0;
    end else begin
      if (watch_out) begin
        watch_next <= watch_next + 1'b1;
      end
      watch_outstanding <= watch_outstanding + COUNT_W'(watch_in) - COUNT_W'(watch_out);
    end
  end

  // The pick names exactly one eligible slot
  logic pick_ok;

  assign pick_ok = ((u_fe.oldest & ~u_fe.eligible) == '0) && ((u_fe.eligible == '0) || ($countones(
      u_fe.oldest
  ) == 1));

  // Properties
  always_comb begin
    if (rst_n) begin
      // Request credits: held by the shader, in use by a warp, on the wire or waiting
      if (CHECK_CREDIT) begin
        assert ((request_credits + live_warps + COUNT_W'(req_credit)
                 + COUNT_W'(u_fe.credit_pending)) == COUNT_W'(WARP_SLOTS));
      end

      // Result credits, and the credit count of result return as the difference
      if (CHECK_CREDIT) begin
        assert (result_credits == COUNT_W'(u_ret.credit) + COUNT_W'(res_valid));
        assert (result_credits <= COUNT_W'(RESULT_CREDITS));
        if (res_valid) begin
          assert (result_credits != '0);
        end
      end

      // A warp takes a free slot, and issue picks one eligible slot
      if (CHECK_SLOTS) begin
        if (warp_start) begin
          assert (!u_fe.slot_valid[u_fe.free_slot]);
        end
        assert (pick_ok);
      end

      // Beat order, nothing returned twice or without a request, every result
      // from a live slot that holds its warp id, and a retire frees a live slot
      if (CHECK_ORDER) begin
        if (watch_out) begin
          assert (res_beat == watch_next);
          assert (watch_outstanding != '0);
          assert (u_fe.slot_valid[warp.done_tag.slot]
                  && (u_fe.slot_warp_id[warp.done_tag.slot] == WATCH_ID));
        end
        if (warp_retire) begin
          assert (u_fe.slot_valid[warp.done_tag.slot]);
        end
      end
    end
  end

  // Reach: a slot freed and given to a later warp of the watched id, and a
  // result of the watched id from a reused slot
  logic [WARP_SLOTS-1:0] slot_freed;
  logic [WARP_SLOTS-1:0] slot_reused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_freed  <= '0;
      slot_reused <= '0;
    end else begin
      if (warp_retire) begin
        slot_freed[warp.done_tag.slot] <= 1'b1;
      end
      if (warp_start) begin
        slot_reused[u_fe.free_slot] <= slot_freed[u_fe.free_slot];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (warp_start && slot_freed[u_fe.free_slot] && (req_warp_id == WATCH_ID));
      cover (watch_out && slot_reused[warp.done_tag.slot]);
    end
  end
endmodule
