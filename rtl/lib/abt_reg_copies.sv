// Copies of one control register for nets that fan out to many flops. Each
// copy toggles on its own output whenever the value changes, so no two copies
// share a next-state input and synthesis cannot merge them back into one flop
// (a keep attribute does not reach the flops through the slang front end).
module abt_reg_copies #(
    parameter int unsigned COPIES = 2,
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [ WIDTH-1:0]            next,
    output logic [COPIES-1:0][WIDTH-1:0] copy
);
  logic [WIDTH-1:0] value;
  logic [WIDTH-1:0] change;

  assign change = value ^ next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value <= RESET_VALUE;
      copy  <= {COPIES{RESET_VALUE}};
    end else begin
      value <= next;
      for (int index = 0; index < COPIES; index++) begin
        copy[index] <= copy[index] ^ change;
      end
    end
  end
endmodule
