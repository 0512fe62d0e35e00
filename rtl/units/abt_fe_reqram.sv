// Request RAM of the front end. Beats are stored SECDED-coded in two one-port
// banks split by beat parity, so one write and one read fit in every clock
// unless both want the same bank. In that case the read wins and the write
// waits one cycle in a one-entry buffer.
module abt_fe_reqram
  import abt_pkg::*;
#(
    parameter int unsigned DATA_W = 1312
) (
    input logic clk,
    input logic rst_n,

    // Write of an accepted beat
    input logic                   write_valid,
    input logic [WARP_SLOT_W-1:0] write_slot,
    input logic [     BEAT_W-1:0] write_beat,
    input logic [     DATA_W-1:0] write_data,

    // Bank that a read must avoid in this cycle
    output logic blocked_valid,
    output logic blocked_bank,

    // Read, data one cycle later
    input  logic                   read_valid,
    input  logic [WARP_SLOT_W-1:0] read_slot,
    input  logic [     BEAT_W-1:0] read_beat,
    output logic [     DATA_W-1:0] read_data,
    output logic                   read_single_error,
    output logic                   read_double_error
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned WORDS = (DATA_W + WORD_W - 1) / WORD_W;
  localparam int unsigned PAD_W = WORDS * WORD_W;
  localparam int unsigned CODE_W = WORDS * ECC_WORD_W;
  localparam int unsigned BANK_DEPTH = WARP_SLOTS * BEATS / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned GROUP_W = 256;
  localparam int unsigned GROUPS = (CODE_W + GROUP_W - 1) / GROUP_W;

  // Encode
  logic [ PAD_W-1:0] write_padded;
  logic [CODE_W-1:0] write_code;

  assign write_padded = PAD_W'(write_data);

  for (genvar word = 0; word < WORDS; word++) begin : g_enc
    abt_secded_enc u_enc (
        .data(write_padded[word*WORD_W+:WORD_W]),
        .code(write_code[word*ECC_WORD_W+:ECC_WORD_W])
    );
  end

  // Bank addressing
  logic                   write_bank;
  logic                   read_bank;
  logic [BANK_ADDR_W-1:0] write_addr;
  logic [BANK_ADDR_W-1:0] read_addr;

  assign write_bank = write_beat[0];
  assign read_bank  = read_beat[0];
  assign write_addr = {write_slot, write_beat[BEAT_W-1:1]};
  assign read_addr  = {read_slot, read_beat[BEAT_W-1:1]};

  // Write buffer
  // Beats arrive in order 0 to 7 and warps back to back, so consecutive writes
  // alternate banks and the buffered write never collides with the next
  // incoming one. A read that would collide with the buffered write is held
  // off through blocked_*, so the buffer always drains in the cycle after it
  // is loaded and one entry is enough. Because it never holds for a second
  // cycle, the buffer takes the write port every cycle and only its valid
  // flag follows the collision, which keeps the collision check off the
  // enables of the buffered code.
  logic                   buffer_valid;
  logic                   buffer_bank;
  logic [BANK_ADDR_W-1:0] buffer_addr;
  logic [     CODE_W-1:0] buffer_code;
  logic                   buffer_load;

  assign blocked_valid = buffer_valid;
  assign blocked_bank  = buffer_bank;
  assign buffer_load   = write_valid && read_valid && (read_bank == write_bank);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_valid <= 1'b0;
    end else begin
      buffer_valid <= buffer_load;
    end
  end

  always_ff @(posedge clk) begin
    buffer_bank <= write_bank;
    buffer_addr <= write_addr;
    buffer_code <= write_code;
  end

  // The drain flags per bank, copied per group of code bits for the write data mux
  logic [GROUPS-1:0][BANKS-1:0] drain_copy;

  abt_reg_copies #(
      .COPIES(GROUPS),
      .WIDTH (BANKS)
  ) u_drain_copies (
      .clk  (clk),
      .rst_n(rst_n),
      .next ({buffer_load && write_bank, buffer_load && !write_bank}),
      .copy (drain_copy)
  );

  // Banks
  logic [BANKS-1:0]                  bank_read;
  logic [BANKS-1:0]                  bank_direct;
  logic [BANKS-1:0]                  bank_drain;
  logic [BANKS-1:0]                  bank_enable;
  logic [BANKS-1:0]                  bank_write;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [BANKS-1:0][     CODE_W-1:0] bank_wdata;
  logic [BANKS-1:0][     CODE_W-1:0] bank_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_read[bank] = read_valid && (read_bank == 1'(bank));
    assign bank_direct[bank] = write_valid && (write_bank == 1'(bank)) && !bank_read[bank];
    assign bank_drain[bank] = buffer_valid && (buffer_bank == 1'(bank));
    assign bank_enable[bank] = bank_read[bank] || bank_direct[bank] || bank_drain[bank];
    assign bank_write[bank] = bank_direct[bank] || bank_drain[bank];
    assign bank_addr[bank] = bank_read[bank] ? read_addr : (bank_drain[bank] ? buffer_addr : write_addr);
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      localparam int unsigned LOW = group * GROUP_W;
      localparam int unsigned BITS = (CODE_W - LOW < GROUP_W) ? CODE_W - LOW : GROUP_W;

      assign bank_wdata[bank][LOW+:BITS] = drain_copy[group][bank]
          ? buffer_code[LOW+:BITS] : write_code[LOW+:BITS];
    end

    abt_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk(clk),
        .enable(bank_enable[bank]),
        .write(bank_write[bank]),
        .addr(bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // Decode; the bank of the read is copied per group of code bits for the bank mux
  logic [GROUPS-1:0] read_bank_copy;
  logic [CODE_W-1:0] read_code;
  /* verilator lint_off UNUSEDSIGNAL */
  // The pad bits above DATA_W are written as zero and only checked by ECC
  logic [ PAD_W-1:0] read_padded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ WORDS-1:0] word_single;
  logic [ WORDS-1:0] word_double;

  abt_reg_copies #(
      .COPIES(GROUPS)
  ) u_read_bank_copies (
      .clk  (clk),
      .rst_n(rst_n),
      .next (read_valid ? read_bank : read_bank_copy[0]),
      .copy (read_bank_copy)
  );

  for (genvar group = 0; group < GROUPS; group++) begin : g_read_group
    localparam int unsigned LOW = group * GROUP_W;
    localparam int unsigned BITS = (CODE_W - LOW < GROUP_W) ? CODE_W - LOW : GROUP_W;

    assign read_code[LOW+:BITS] = bank_rdata[read_bank_copy[group]][LOW+:BITS];
  end

  for (genvar word = 0; word < WORDS; word++) begin : g_dec
    abt_secded_dec u_dec (
        .code(read_code[word*ECC_WORD_W+:ECC_WORD_W]),
        .data(read_padded[word*WORD_W+:WORD_W]),
        .single_error(word_single[word]),
        .double_error(word_double[word])
    );
  end

  assign read_data = read_padded[DATA_W-1:0];
  assign read_single_error = |word_single;
  assign read_double_error = |word_double;

endmodule
