// Checker helper: high from the first clock edge that samples reset
module abt_reset_seen (
    input  logic clk,
    input  logic rst_n,
    output logic seen
);
  // An edge before the first reset follows no reset, so the outputs that a reset rule checks
  // are not yet defined there. The flag is simulation state, so it may start from a value.
  /* verilator lint_off PROCASSINIT */
  bit seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= 1'b1;
    end
  end

  assign seen = seen_q;
endmodule
