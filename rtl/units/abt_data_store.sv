// Texel data banks: 8 banks of 256 rows, two SECDED words per row. A fill beat is encoded
// and registered in each of the four banks it writes, and the bank writes it a cycle later.
// A read of the row that its bank writes in the same cycle takes the registered fill instead
// of the RAM output, so a line can be read in the cycle after its last beat arrives. The read
// result is corrected in the cycle after the read.
module abt_data_store
  import abt_pkg::*;
(
    input logic clk,
    input logic rst_n,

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
  localparam int unsigned CODE_W = 2 * ECC_WORD_W;

  // Fill register and bypass select of every bank, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DATA_BANKS-1:0]             fill_write;
  logic [DATA_BANKS-1:0][SLOT_W-1:0] fill_row;
  logic [DATA_BANKS-1:0]             bypass;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_bank
    localparam int unsigned BEAT_LANE = bank % BEAT_BANKS;
    localparam logic BANK_HALF = 1'(bank / BEAT_BANKS);

    logic [CODE_W-1:0] fill_code;
    logic              write_q;
    logic [SLOT_W-1:0] row_q;
    logic [CODE_W-1:0] code_q;
    logic              bypass_q;
    logic [CODE_W-1:0] bypass_code_q;
    logic [CODE_W-1:0] ram_code;
    logic [CODE_W-1:0] read_code;

    for (genvar word = 0; word < 2; word++) begin : g_enc
      abt_secded_enc u_enc (
          .data(fill_data[BEAT_LANE*BANK_ROW_W+word*WORD_W+:WORD_W]),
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

    abt_ram_1r1w #(
        .DEPTH(DATA_ROWS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk  (clk),
        .read (read_enable[bank]),
        .raddr(read_row[bank]),
        .rdata(ram_code),
        .write(write_q),
        .waddr(row_q),
        .wdata(code_q)
    );

    // Write-to-read bypass. The RAM returns the old row when it is written in the read cycle,
    // so the read takes the registered fill. Both hold until the next read of the bank.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bypass_q <= 1'b0;
      end else if (read_enable[bank]) begin
        bypass_q <= write_q && read_row[bank] == row_q;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable[bank]) begin
        bypass_code_q <= code_q;
      end
    end

    assign read_code = bypass_q ? bypass_code_q : ram_code;

    assign fill_write[bank] = write_q;
    assign fill_row[bank] = row_q;
    assign bypass[bank] = bypass_q;

    for (genvar word = 0; word < 2; word++) begin : g_dec
      abt_secded_dec u_dec (
          .code(read_code[word*ECC_WORD_W+:ECC_WORD_W]),
          .data(row_data[bank][word*WORD_W+:WORD_W]),
          .single_error(row_single[bank][word]),
          .double_error(row_double[bank][word])
      );
    end
  end
endmodule
