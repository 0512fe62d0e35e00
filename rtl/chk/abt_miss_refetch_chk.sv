// Assertions for the refetch entry of the miss table
module abt_miss_refetch_chk
  import abt_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state,
    input logic       request_valid,
    input logic       request_ready,
    input logic       close_wait,
    input logic       update_want,
    input logic       update_taken,
    input logic       xlate_want,
    input logic       ar_want,
    input logic       beat_wait,
    input logic       drop,
    input logic       close_request,
    input logic       close_done,
    input logic       lost
);
  // Longest stay in one state. Every state waits on an event that comes within a walk and a
  // memory round trip, so the limit is only reached by a wait that never ends.
  localparam int unsigned WATCHDOG = 4096;
  localparam int unsigned WAIT_W = $clog2(WATCHDOG) + 1;
  localparam logic [2:0] STATE_FREE = 3'd0;
  localparam logic [2:0] STATE_OWNER = 3'd1;
  localparam logic [2:0] STATE_XLATE = 3'd3;
  localparam logic [2:0] STATE_XLATE_WAIT = 3'd4;
  localparam logic [2:0] STATE_AR = 3'd5;
  localparam logic [2:0] STATE_DATA = 3'd6;
  localparam logic [2:0] STATE_CLOSE = 3'd7;

  logic [       2:0] state_last_q;
  logic [WAIT_W-1:0] stay_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_last_q <= STATE_FREE;
      stay_q <= '0;
    end else begin
      state_last_q <= state;
      stay_q <= (state == state_last_q && state != STATE_FREE) ? stay_q + 1'b1 : '0;
    end
  end

  // One watchdog per waiting state
  a_owner_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == STATE_OWNER) |-> stay_q < WAIT_W'(WATCHDOG));
  a_xlate_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == STATE_XLATE) |-> stay_q < WAIT_W'(WATCHDOG));
  a_response_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == STATE_XLATE_WAIT) |-> stay_q < WAIT_W'(WATCHDOG));
  a_ar_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == STATE_AR) |-> stay_q < WAIT_W'(WATCHDOG));
  a_beat_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == STATE_DATA) |-> stay_q < WAIT_W'(WATCHDOG));
  a_close_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == STATE_CLOSE) |-> stay_q < WAIT_W'(WATCHDOG));

  // A lost entry never marks its slot PENDING, and the close ends the entry
  a_lost_no_pending :
  assert property (@(posedge clk) disable iff (!rst_n) lost |-> !update_taken);
  a_close_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (close_request && !close_done) |=> close_request);
  a_request_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_ready == (state == STATE_FREE && !close_wait));
  a_request_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (request_valid && request_ready) |=> (state == STATE_OWNER));
  a_update_owner :
  assert property (@(posedge clk) disable iff (!rst_n) update_want |-> (state == STATE_OWNER));
  a_lost_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) (lost || drop) |-> !(xlate_want || ar_want));

  // The request word and its slot copy are loaded as the entry leaves FREE, and a free entry
  // asks for nothing, so their values from before the first request are never used
  a_free_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == STATE_FREE)
      |-> !(update_want || xlate_want || ar_want || beat_wait || close_request || lost));
endmodule

bind abt_miss_refetch abt_miss_refetch_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_q),
    .request_valid(request_valid),
    .request_ready(request_ready),
    .close_wait(close_wait),
    .update_want(update_want),
    .update_taken(update_taken),
    .xlate_want(xlate_want),
    .ar_want(ar_want),
    .beat_wait(beat_wait),
    .drop(drop_q),
    .close_request(close_request),
    .close_done(close_done),
    .lost(lost)
);
