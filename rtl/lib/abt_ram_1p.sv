// One-port RAM wrapper with a one-cycle read; contents are not reset
module abt_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);
`ifdef ABT_ASAP7_MACROS
  abt_macro_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_macro (
      .clk(clk),
      .enable(enable),
      .write(write),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`else
  // Simulation model; the testbench flips stored bits through mem to inject errors
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end
`endif
endmodule
