// Assertions for the micro-TLB
module abt_utlb_chk
  import abt_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 req_valid,
    input logic                 req_ready,
    input logic [          7:0] req_id,
    input logic                 rsp_valid,
    input logic [          7:0] rsp_id,
    input logic                 mmu_req_valid,
    input logic                 mmu_req_ready,
    input logic [WALK_ID_W-1:0] mmu_req_id,
    input logic [    VPN_W-1:0] mmu_req_vpn,
    input logic                 mmu_rsp_valid,
    input logic                 mmu_rsp_ready,
    input logic [WALK_ID_W-1:0] mmu_rsp_id,
    input logic                 inval_done
);

  logic reset_seen;

  abt_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );
  localparam int unsigned REQUESTERS = 256;

  logic                  req_fire;
  logic                  mmu_req_fire;
  logic                  mmu_rsp_fire;
  logic [REQUESTERS-1:0] asked_q;
  logic [     WALKS-1:0] walking_q;
  logic [     VPN_W-1:0] walk_vpn_q        [WALKS];
  logic                  same_page_walking;

  assign req_fire = req_valid && req_ready;
  assign mmu_req_fire = mmu_req_valid && mmu_req_ready;
  assign mmu_rsp_fire = mmu_rsp_valid && mmu_rsp_ready;

  // Requesters waiting for an answer and walks the MMU still owes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_q   <= '0;
      walking_q <= '0;
    end else begin
      if (rsp_valid) begin
        asked_q[rsp_id] <= 1'b0;
      end
      if (req_fire) begin
        asked_q[req_id] <= 1'b1;
      end
      if (mmu_rsp_fire) begin
        walking_q[mmu_rsp_id] <= 1'b0;
      end
      if (mmu_req_fire) begin
        walking_q[mmu_req_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mmu_req_fire) begin
      walk_vpn_q[mmu_req_id] <= mmu_req_vpn;
    end
  end

  always_comb begin
    same_page_walking = 1'b0;
    for (int walk = 0; walk < WALKS; walk++) begin
      if (walking_q[walk] && (walk_vpn_q[walk] == mmu_req_vpn)) begin
        same_page_walking = 1'b1;
      end
    end
  end

  // Requesters
  a_req_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> !asked_q[req_id]);
  a_rsp_once :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> asked_q[rsp_id]);

  // MMU handshakes
  a_mmu_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mmu_req_valid && !mmu_req_ready) |=> (mmu_req_valid && $stable(
      mmu_req_id
  ) && $stable(
      mmu_req_vpn
  )));
  a_walk_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) mmu_req_fire |-> !walking_q[mmu_req_id]);
  a_walk_merged :
  assert property (@(posedge clk) disable iff (!rst_n) mmu_req_fire |-> !same_page_walking);
  a_walk_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) mmu_rsp_fire |-> walking_q[mmu_rsp_id]);
  a_mmu_rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> mmu_rsp_ready);
  a_mmu_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> (!mmu_req_valid && !mmu_rsp_ready));

  // Invalidate
  a_inval_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) inval_done |=> !inval_done);

endmodule

bind abt_utlb abt_utlb_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(xlate.req_valid),
    .req_ready(xlate.req_ready),
    .req_id(xlate.req_id),
    .rsp_valid(xlate.rsp_valid),
    .rsp_id(xlate.rsp_id),
    .mmu_req_valid(mmu_req_valid),
    .mmu_req_ready(mmu_req_ready),
    .mmu_req_id(mmu_req_id),
    .mmu_req_vpn(mmu_req_vpn),
    .mmu_rsp_valid(mmu_rsp_valid),
    .mmu_rsp_ready(mmu_rsp_ready),
    .mmu_rsp_id(mmu_rsp_id),
    .inval_done(inval_done)
);
