// Progress of the FIFO head through the data store once its lines are settled
module abt_data_prop_chk
  import abt_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rd_valid,
    input logic                 rd_advance,
    input logic                 payload_bad,
    input logic [TAG_BANKS-1:0] line_settled,
    input logic                 refetch_wait,
    input logic                 rewind,
    input logic                 pass_ready,
    input logic                 fault_ready
);
  // Every line of the head is READY or ERROR, or has an unreadable state that ends in a
  // refetch, and neither output holds back
  logic head_free;

  assign head_free = rd_valid && (payload_bad || (&line_settled))
                     && !refetch_wait && pass_ready && fault_ready;

  // A free head is taken in the same cycle
  a_head_progress :
  assert property (@(posedge clk) disable iff (!rst_n) head_free |-> rd_advance || rewind);
  a_head_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid && !rd_advance && !rewind) |=> rd_valid);
endmodule

bind abt_data abt_data_prop_chk u_prop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(rd.rd_valid),
    .rd_advance(rd.rd_advance),
    .payload_bad(rd.rd_payload_bad),
    .line_settled(head_line_done),
    .refetch_wait(refetch_wait),
    .rewind(rd.rewind),
    .pass_ready(pass_out.ready),
    .fault_ready(fault_out.ready)
);
