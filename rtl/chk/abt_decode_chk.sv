// Assertions for format decode
module abt_decode_chk
  import abt_pkg::*;
#(
    parameter int unsigned COPIES = 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            in_valid,
    input logic                            in_ready,
    input logic                            out_valid,
    input logic                            out_ready,
    input pass_texel_t                     out_data,
    input logic                            held_valid,
    input logic                            picked_valid,
    input logic        [       COPIES-1:0] advance,
    input format_e                         held_format,
    input logic                            held_srgb,
    input logic        [$bits(format_e):0] held_kind,
    input format_e                         picked_format,
    input logic                            picked_srgb,
    input logic        [$bits(format_e):0] picked_kind
);

  // Output holds while stalled
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));

  // The pipeline stalls only behind a stalled output, and every register on the same cycle
  a_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |-> out_valid);
  a_in_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      in_ready
  ) |-> $past(
      out_valid && !out_ready
  ));
  a_advance_copies :
  assert property (@(posedge clk) disable iff (!rst_n) advance == {COPIES{in_ready}});

  // The lane copies of the format follow the pass they belong to
  a_held_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_valid |-> held_kind == {held_format, held_srgb});
  a_picked_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      picked_valid |-> picked_kind == {picked_format, picked_srgb});

  // Nothing is lost between the registers
  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid && in_ready) |=> held_valid);
  a_held_moves :
  assert property (@(posedge clk) disable iff (!rst_n) (held_valid && in_ready) |=> picked_valid);
  a_picked_moves :
  assert property (@(posedge clk) disable iff (!rst_n) (picked_valid && in_ready) |=> out_valid);

endmodule

bind abt_decode abt_decode_chk #(
    .COPIES(COPIES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(pass_in.valid),
    .in_ready(pass_in.ready),
    .out_valid(pass_out.valid),
    .out_ready(pass_out.ready),
    .out_data(pass_out.data),
    .held_valid(held_valid),
    .picked_valid(picked_valid),
    .advance(advance),
    .held_format(held.info.format),
    .held_srgb(held.info.srgb),
    .held_kind(held_kind[0]),
    .picked_format(picked.info.format),
    .picked_srgb(picked.info.srgb),
    .picked_kind(picked_kind[0])
);
