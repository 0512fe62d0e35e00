// Request credit conservation at the request port, as in the front end proof
module abt_fe_prop_chk
  import abt_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              req_valid,
    input logic [BEAT_W-1:0] req_beat,
    input logic              req_credit,
    input logic              retire,
    input logic [       5:0] credit_pending
);
  localparam int unsigned COUNT_W = 8;

  // Credits the shader holds and warps it has in the block
  logic [COUNT_W-1:0] shader_credits;
  logic [COUNT_W-1:0] live_warps;
  logic               warp_start;

  assign warp_start = req_valid && (req_beat == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shader_credits <= '0;
      live_warps <= '0;
    end else begin
      shader_credits <= shader_credits + COUNT_W'(req_credit) - COUNT_W'(warp_start);
      live_warps <= live_warps + COUNT_W'(warp_start) - COUNT_W'(retire);
    end
  end

  // Every slot is held by the shader, by a warp, on the wire or waiting to be sent
  a_credit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shader_credits + live_warps + COUNT_W'(req_credit) + COUNT_W'(credit_pending))
      == COUNT_W'(WARP_SLOTS));
endmodule

bind abt_fe abt_fe_prop_chk u_prop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_beat(req_beat),
    .req_credit(req_credit),
    .retire(retire),
    .credit_pending(credit_pending)
);
