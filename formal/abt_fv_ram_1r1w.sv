// Stand-in for the one-read one-write RAM wrapper in proofs: only the row at
// watch_addr is stored, and a read of any other row returns other_data. The
// harness drives both through hierarchical assignments. The watched row starts
// as zero, which is sound where no control signal depends on read data.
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
  logic [ADDR_W-1:0] watch_addr;
  logic [ WIDTH-1:0] other_data;
  logic [ WIDTH-1:0] watch_data = '0;

  always_ff @(posedge clk) begin
    if (write && (waddr == watch_addr)) begin
      watch_data <= wdata;
    end
    if (read) begin
      rdata <= (raddr == watch_addr) ? watch_data : other_data;
    end
  end
endmodule
