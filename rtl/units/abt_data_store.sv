// Texel data banks: 8 banks of 256 rows, two SECDED words per row. A fill beat
// writes four banks, and every bank reads one row a clock. The read result is
// corrected in the cycle after the read.
module abt_data_store
  import abt_pkg::*;
(
    input logic clk,

    // Fill beat
    input logic                  fill_valid,
    input logic [    SLOT_W-1:0] fill_slot,
    input logic                  fill_half,
    input logic [AXI_DATA_W-1:0] fill_data,

    // Row reads
    input  logic [DATA_BANKS-1:0]                 read_enable,
    input  logic [DATA_BANKS-1:0][    SLOT_W-1:0] read_row,
    output logic [DATA_BANKS-1:0][BANK_ROW_W-1:0] row_data,
    output logic [DATA_BANKS-1:0][           1:0] row_single,
    output logic [DATA_BANKS-1:0][           1:0] row_double
);
  localparam int unsigned BEAT_BANKS = DATA_BANKS / BEATS_PER_LINE;

  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_bank
    localparam int unsigned BEAT_LANE = bank % BEAT_BANKS;
    localparam logic BANK_HALF = 1'(bank / BEAT_BANKS);

    logic [2*ECC_WORD_W-1:0] write_code;
    logic [2*ECC_WORD_W-1:0] read_code;
    logic                    write;

    assign write = fill_valid && fill_half == BANK_HALF;

    for (genvar word = 0; word < 2; word++) begin : g_word
      abt_secded_enc u_enc (
          .data(fill_data[BEAT_LANE*BANK_ROW_W+word*WORD_W+:WORD_W]),
          .code(write_code[word*ECC_WORD_W+:ECC_WORD_W])
      );

      abt_secded_dec u_dec (
          .code(read_code[word*ECC_WORD_W+:ECC_WORD_W]),
          .data(row_data[bank][word*WORD_W+:WORD_W]),
          .single_error(row_single[bank][word]),
          .double_error(row_double[bank][word])
      );
    end

    abt_ram_1r1w #(
        .DEPTH(DATA_ROWS),
        .WIDTH(2 * ECC_WORD_W)
    ) u_ram (
        .clk  (clk),
        .read (read_enable[bank]),
        .raddr(read_row[bank]),
        .rdata(read_code),
        .write(write),
        .waddr(fill_slot),
        .wdata(write_code)
    );
  end
endmodule
