// One texel data bank: 256 rows of two SECDED words in one register file. The bank encodes
// the fill beat of its own lane and registers it, and writes it a cycle later. A read of the
// row being written in that cycle takes the registered fill instead of the RAM output, and
// the read result is corrected in the cycle after the read.
module abt_data_bank
  import abt_pkg::*;
#(
    parameter logic BANK_HALF = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Fill beat, this bank's lane only
    input logic                  fill_valid,
    input logic [    SLOT_W-1:0] fill_slot,
    input logic                  fill_half,
    input logic [BANK_ROW_W-1:0] fill_data,

    // Row read
    input  logic                  read_enable,
    input  logic [    SLOT_W-1:0] read_row,
    output logic [BANK_ROW_W-1:0] row_data,
    output logic [           1:0] row_single,
    output logic [           1:0] row_double,

    // Fill register and bypass select, for the store's checker
    output logic              fill_write,
    output logic [SLOT_W-1:0] fill_row,
    output logic              bypass
);
  localparam int unsigned CODE_W = 2 * ECC_WORD_W;

  logic [CODE_W-1:0] fill_code;
  logic              write_q;
  logic              write_hit;
  logic [SLOT_W-1:0] row_q;
  logic [CODE_W-1:0] code_q;
  logic              bypass_q;
  logic [CODE_W-1:0] bypass_code_q;
  logic [CODE_W-1:0] ram_code;
  logic [CODE_W-1:0] read_code;

  for (genvar word = 0; word < 2; word++) begin : g_enc
    abt_secded_enc u_enc (
        .data(fill_data[word*WORD_W+:WORD_W]),
        .code(fill_code[word*ECC_WORD_W+:ECC_WORD_W])
    );
  end

  // Fill register, one copy per bank so that no one net drives every macro
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= fill_valid && fill_half == BANK_HALF;
    end
  end

  always_ff @(posedge clk) begin
    row_q  <= fill_slot;
    code_q <= fill_code;
  end

  // A read of the row being written takes the fill register, so the RAM is not read then.
  // The row may never have been written since reset.
  assign write_hit = write_q && read_row == row_q;

  abt_ram_1r1w #(
      .DEPTH(DATA_ROWS),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk  (clk),
      .read (read_enable && !write_hit),
      .raddr(read_row),
      .rdata(ram_code),
      .write(write_q),
      .waddr(row_q),
      .wdata(code_q)
  );

  // Write-to-read bypass. The read takes the registered fill, and both hold until the next
  // read of the bank.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else if (read_enable) begin
      bypass_q <= write_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      bypass_code_q <= code_q;
    end
  end

  assign read_code = bypass_q ? bypass_code_q : ram_code;

  assign fill_write = write_q;
  assign fill_row = row_q;
  assign bypass = bypass_q;

  for (genvar word = 0; word < 2; word++) begin : g_dec
    abt_secded_dec u_dec (
        .code(read_code[word*ECC_WORD_W+:ECC_WORD_W]),
        .data(row_data[word*WORD_W+:WORD_W]),
        .single_error(row_single[word]),
        .double_error(row_double[word])
    );
  end
endmodule
