// Assertions for the data banks' fill registers and write-to-read bypass
module abt_data_store_chk
  import abt_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  fill_valid,
    input logic [    SLOT_W-1:0]                 fill_slot,
    input logic                                  fill_half,
    input logic [AXI_DATA_W-1:0]                 fill_data,
    input logic [DATA_BANKS-1:0]                 read_enable,
    input logic [DATA_BANKS-1:0][    SLOT_W-1:0] read_row,
    input logic [DATA_BANKS-1:0][BANK_ROW_W-1:0] row_data,
    input logic [DATA_BANKS-1:0][           1:0] row_single,
    input logic [DATA_BANKS-1:0][           1:0] row_double,
    input logic [DATA_BANKS-1:0]                 fill_write,
    input logic [DATA_BANKS-1:0][    SLOT_W-1:0] fill_row,
    input logic [DATA_BANKS-1:0]                 bypass
);
  localparam int unsigned BEAT_BANKS = DATA_BANKS / BEATS_PER_LINE;

  // Our own copy of the beat a bank writes, taken from the fill port
  logic [AXI_DATA_W-1:0] beat_q;

  always_ff @(posedge clk) begin
    beat_q <= fill_data;
  end

  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_bank
    localparam int unsigned BEAT_LANE = bank % BEAT_BANKS;
    localparam logic BANK_HALF = 1'(bank / BEAT_BANKS);

    logic same_row;

    assign same_row = fill_write[bank] && read_row[bank] == fill_row[bank];

    // The bank's fill register holds the beat of the cycle before, except after a reset
    // edge, which clears it
    a_fill_write :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> fill_write[bank] == $past(
        fill_valid && fill_half == BANK_HALF
    ));
    a_fill_reset :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> !fill_write[bank]);
    a_fill_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_write[bank] |-> fill_row[bank] == $past(
        fill_slot
    ));

    // A read takes the fill register exactly when the bank writes the row it reads
    a_bypass_same_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        (read_enable[bank] && same_row) |=> bypass[bank]);
    a_bypass_other_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        (read_enable[bank] && !same_row) |=> !bypass[bank]);

    // What it delivers is the beat written, after the check: equal, or flagged uncorrectable
    a_bypass_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        (read_enable[bank] && same_row)
        |=> (|row_double[bank] || row_data[bank] == $past(
        beat_q[BEAT_LANE*BANK_ROW_W+:BANK_ROW_W]
    )));

    // The read stage relies on a row holding until the bank is read again
    a_row_holds :
    assert property (@(posedge clk) disable iff (!rst_n) !read_enable[bank] |=> ($stable(
        row_data[bank]
    ) && $stable(
        row_single[bank]
    ) && $stable(
        row_double[bank]
    )));
  end
endmodule

bind abt_data_store abt_data_store_chk u_store_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fill_valid(fill_valid),
    .fill_slot(fill_slot),
    .fill_half(fill_half),
    .fill_data(fill_data),
    .read_enable(read_enable),
    .read_row(read_row),
    .row_data(row_data),
    .row_single(row_single),
    .row_double(row_double),
    .fill_write(fill_write),
    .fill_row(fill_row),
    .bypass(bypass)
);
