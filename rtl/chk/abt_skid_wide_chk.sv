// Checker bound into abt_skid_wide: handshake, occupancy and copy invariants
module abt_skid_wide_chk #(
    parameter int unsigned READY_COPIES = 1,
    parameter int unsigned GROUPS = 1,
    parameter int unsigned ENTRIES = 2
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_valid,
    input logic [READY_COPIES-1:0]              in_ready,
    input logic                                 out_valid,
    input logic                                 out_ready,
    input logic [     ENTRIES-1:0]              occupied,
    input logic                                 read_select,
    input logic [      GROUPS-1:0][ENTRIES-1:0] free_copy,
    input logic [      GROUPS-1:0]              read_copy
);
  logic [1:0] count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + 2'(in_valid && in_ready[0]) - 2'(out_valid && out_ready);
    end
  end

  a_ready_copies :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == {READY_COPIES{!(&occupied)}});

  a_free_copies :
  assert property (@(posedge clk) disable iff (!rst_n) free_copy == {GROUPS{~occupied}});

  a_read_copies :
  assert property (@(posedge clk) disable iff (!rst_n) read_copy == {GROUPS{read_select}});

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count <= 2'(ENTRIES) && count == 2'(occupied[0]) + 2'(occupied[1]));

  a_valid_is_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));

  a_head_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> occupied[read_select]);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) count == 2'(ENTRIES) |-> !in_ready[0]);
endmodule

bind abt_skid_wide abt_skid_wide_chk #(
    .READY_COPIES(READY_COPIES),
    .GROUPS(GROUPS),
    .ENTRIES(ENTRIES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .occupied(occupied),
    .read_select(read_select),
    .free_copy(free_copy),
    .read_copy(read_copy)
);
