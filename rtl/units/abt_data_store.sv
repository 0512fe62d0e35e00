// Texel data banks: 8 banks of 256 rows, two SECDED words per row, each an abt_data_bank.
// A fill beat goes to the four banks of its half, each taking its own 128-bit lane of the
// beat, and a line can be read in the cycle after its last beat arrives.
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

  // Fill register and bypass select of every bank, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DATA_BANKS-1:0]             fill_write;
  logic [DATA_BANKS-1:0][SLOT_W-1:0] fill_row;
  logic [DATA_BANKS-1:0]             bypass;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_bank
    localparam int unsigned BEAT_LANE = bank % BEAT_BANKS;

    abt_data_bank #(
        .BANK_HALF(1'(bank / BEAT_BANKS))
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .fill_valid(fill_valid),
        .fill_slot(fill_slot),
        .fill_half(fill_half),
        .fill_data(fill_data[BEAT_LANE*BANK_ROW_W+:BANK_ROW_W]),
        .read_enable(read_enable[bank]),
        .read_row(read_row[bank]),
        .row_data(row_data[bank]),
        .row_single(row_single[bank]),
        .row_double(row_double[bank]),
        .fill_write(fill_write[bank]),
        .fill_row(fill_row[bank]),
        .bypass(bypass[bank])
    );
  end
endmodule
