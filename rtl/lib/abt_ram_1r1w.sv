// One-read one-write RAM wrapper; a read of the address being written returns the old data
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
`ifdef ABT_ASAP7_MACROS
  abt_macro_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_macro (
      .clk  (clk),
      .read (read),
      .raddr(raddr),
      .rdata(rdata),
      .write(write),
      .waddr(waddr),
      .wdata(wdata)
  );
`else
  // Simulation model; the testbench flips stored bits through mem to inject errors
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (write) begin
      mem[waddr] <= wdata;
    end
    if (read) begin
      rdata <= mem[raddr];
    end
  end
`endif
endmodule
