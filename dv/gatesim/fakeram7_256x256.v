// Behavioural model of the fakeram7_256x256 macro for gate-level simulation
module fakeram7_256x256 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [7:0]     addr_in,
    input  wire [255:0]   wd_in,
    output reg  [255:0]   rd_out
);
  reg [255:0] mem[0:255];
  integer word;

`ifdef ABT_GATESIM_ZERO_START
  initial begin
    for (word = 0; word <= 255; word = word + 1) mem[word] = {256{1'b0}};
    rd_out = {256{1'b0}};
  end
`endif

  // An unknown enable, write or address spoils the read data, and the whole
  // array when a write may have happened
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0) begin
      rd_out <= {256{1'bx}};
      if (we_in !== 1'b0) begin
        for (word = 0; word < 256; word = word + 1) mem[word] <= {256{1'bx}};
      end
    end
  end
endmodule
