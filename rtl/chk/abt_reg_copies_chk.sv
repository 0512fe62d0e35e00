// Checker bound into abt_reg_copies: every copy holds the register's value
module abt_reg_copies_chk #(
    parameter int unsigned COPIES = 2,
    parameter int unsigned WIDTH  = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [ WIDTH-1:0]            value,
    input logic [COPIES-1:0][WIDTH-1:0] copy
);
  for (genvar index = 0; index < COPIES; index++) begin : g_copy
    a_copy_equal :
    assert property (@(posedge clk) disable iff (!rst_n) copy[index] == value);
  end
endmodule

bind abt_reg_copies abt_reg_copies_chk #(
    .COPIES(COPIES),
    .WIDTH (WIDTH)
) u_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .value(value),
    .copy (copy)
);
