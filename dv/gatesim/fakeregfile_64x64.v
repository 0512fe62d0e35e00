// Behavioural model of the fakeregfile_64x64 macro for gate-level simulation
module fakeregfile_64x64 (
    input  wire          rclk,
    input  wire          ren_in,
    input  wire [5:0]    raddr_in,
    output reg  [63:0]   rdata_out,
    input  wire          wclk,
    input  wire          wen_in,
    input  wire [5:0]    waddr_in,
    input  wire [63:0]   wdata_in,
    input  wire [63:0]   wmask_in
);
  reg [63:0] mem[0:63];
  integer word;

`ifdef ABT_GATESIM_ZERO_START
  initial begin
    for (word = 0; word <= 63; word = word + 1) mem[word] = {64{1'b0}};
    rdata_out = {64{1'b0}};
  end
`endif

  // Same-cycle read and write of one word returns the old word
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < 64; word = word + 1) mem[word] <= {64{1'bx}};
    end
  end
endmodule
