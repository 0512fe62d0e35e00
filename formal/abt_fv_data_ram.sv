// Stand-in for the one-read one-write RAM wrapper that returns a free value on
// every read. The value wire is left undriven, and the proof flow turns it into
// a free input, so every row content and every error pattern can be read.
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
  logic [WIDTH-1:0] any_data;

  always_ff @(posedge clk) begin
    if (read) begin
      rdata <= any_data;
    end
  end
endmodule
