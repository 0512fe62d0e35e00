// Assertions for format decode
module abt_decode_chk
  import abt_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic        in_ready,
    input logic        out_valid,
    input logic        out_ready,
    input pass_texel_t out_data,
    input logic        held_valid,
    input logic        picked_valid
);

  // Output holds while stalled
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));

  // Input is taken whenever the output can move
  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (!out_valid || out_ready) |-> in_ready);

  // Nothing is lost between the registers
  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid && in_ready) |=> held_valid);
  a_held_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_valid && (!out_valid || out_ready)) |=> picked_valid);
  a_picked_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      (picked_valid && (!out_valid || out_ready)) |=> out_valid);

endmodule

bind abt_decode abt_decode_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(pass_in.valid),
    .in_ready(pass_in.ready),
    .out_valid(pass_out.valid),
    .out_ready(pass_out.ready),
    .out_data(pass_out.data),
    .held_valid(held_valid),
    .picked_valid(picked_valid)
);
