// ASAP7 one-port RAM built from a grid of fakeram7 macros
module abt_macro_1p #(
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
  // Macro shape: 64 x 256 for shallow arrays, 256 x 256 otherwise
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_rdata;
  logic [COLUMNS*MACRO_WIDTH-1:0] wide_wdata;
  logic [ROW_W-1:0] row_select;
  logic [ROW_W-1:0] row_select_q;
  logic [MACRO_ADDR_W-1:0] macro_addr;

  assign wide_wdata = (COLUMNS * MACRO_WIDTH)'(wdata);
  assign macro_addr = MACRO_ADDR_W'(addr);

  if (ROWS > 1) begin : g_rows
    assign row_select = addr[ADDR_W-1-:ROW_W];
  end else begin : g_row
    assign row_select = '0;
  end

  always_ff @(posedge clk) begin
    if (enable && !write) begin
      row_select_q <= row_select;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row_grid
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (MACRO_DEPTH == 64) begin : g_small
        fakeram7_64x256 u_macro (
            .clk(clk),
            .ce_in(enable && (row_select == ROW_W'(row))),
            .we_in(write),
            .addr_in(macro_addr),
            .wd_in(wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_large
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(enable && (row_select == ROW_W'(row))),
            .we_in(write),
            .addr_in(macro_addr),
            .wd_in(wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  assign rdata = WIDTH'(row_rdata[row_select_q]);
endmodule
