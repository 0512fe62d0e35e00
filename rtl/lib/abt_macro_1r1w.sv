// ASAP7 one-read one-write RAM built from a grid of fakeregfile macros
module abt_macro_1r1w #(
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
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_rdata;
  logic [COLUMNS*MACRO_WIDTH-1:0] wide_wdata;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] read_row_q;
  logic [ROW_W-1:0] write_row;

  assign wide_wdata = (COLUMNS * MACRO_WIDTH)'(wdata);

  if (ROWS > 1) begin : g_rows
    assign read_row  = raddr[ADDR_W-1-:ROW_W];
    assign write_row = waddr[ADDR_W-1-:ROW_W];
  end else begin : g_row
    assign read_row  = '0;
    assign write_row = '0;
  end

  always_ff @(posedge clk) begin
    if (read) begin
      read_row_q <= read_row;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row_grid
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (MACRO_DEPTH == 64) begin : g_small
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(read && (read_row == ROW_W'(row))),
            .raddr_in(MACRO_ADDR_W'(raddr)),
            .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in(write && (write_row == ROW_W'(row))),
            .waddr_in(MACRO_ADDR_W'(waddr)),
            .wdata_in(wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in({MACRO_WIDTH{1'b1}})
        );
      end else begin : g_large
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(read && (read_row == ROW_W'(row))),
            .raddr_in(MACRO_ADDR_W'(raddr)),
            .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in(write && (write_row == ROW_W'(row))),
            .waddr_in(MACRO_ADDR_W'(waddr)),
            .wdata_in(wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in({MACRO_WIDTH{1'b1}})
        );
      end
    end
  end

  assign rdata = WIDTH'(row_rdata[read_row_q]);
endmodule
