// Result order and credits at the result port, as in the result return and front end proofs
module abt_ret_prop_chk
  import abt_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 res_valid,
    input logic [WARP_ID_W-1:0] res_warp_id,
    input logic [   BEAT_W-1:0] res_beat,
    input logic                 res_credit,
    input logic [          7:0] credit,
    input logic                 done_valid,
    input logic [   BEAT_W-1:0] done_beat,
    input logic                 done_dropped
);
  localparam int unsigned WARP_IDS = 1 << WARP_ID_W;
  localparam int unsigned BALANCE_W = 10;
  localparam int unsigned CREDIT_LIMIT = 255;

  // Next beat expected per shader warp id
  logic [WARP_IDS-1:0][BEAT_W-1:0] next_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_beat <= '0;
    end else if (res_valid) begin
      next_beat[res_warp_id] <= res_beat + 1'b1;
    end
  end

  // Credits given by the shader less results sent
  logic [BALANCE_W-1:0] balance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      balance <= '0;
    end else begin
      balance <= balance + BALANCE_W'(res_credit) - BALANCE_W'(res_valid);
    end
  end

  // Beats of a warp leave in order, none skipped or sent twice
  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> (res_beat == next_beat[res_warp_id]));

  // Every result spends one credit and every credit is counted once
  a_credit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (BALANCE_W'(credit) + BALANCE_W'(res_valid)) == balance);
  a_credit_limit :
  assert property (@(posedge clk) disable iff (!rst_n) balance <= BALANCE_W'(CREDIT_LIMIT));

  // A done report that is not a drop is the result sent with it
  a_done_is_result :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid == (done_valid && !done_dropped));
  a_done_beat :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> (res_beat == done_beat));
endmodule

bind abt_ret abt_ret_prop_chk u_prop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .res_valid(res_valid),
    .res_warp_id(res_warp_id),
    .res_beat(res_beat),
    .res_credit(res_credit),
    .credit(credit),
    .done_valid(warp.done_valid),
    .done_beat(warp.done_tag.beat),
    .done_dropped(warp.done_dropped)
);
