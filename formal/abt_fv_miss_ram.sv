// Stand-in for the one-read one-write RAM wrapper in the miss table proof: a read returns
// read_word, which the harness drives from a free input, so every read can return any word
module abt_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              read,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              write,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);
  logic [WIDTH-1:0] read_word;

  always_ff @(posedge clk) begin
    if (read) begin
      rdata <= read_word;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Nothing is stored
  logic unused_inputs;
  assign unused_inputs = ^{raddr, write, waddr, wdata};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
