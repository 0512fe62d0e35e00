// Assertions for one data bank: the RAM reads only rows written since reset
module abt_data_bank_chk
  import abt_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              ram_read,
    input logic [SLOT_W-1:0] read_row,
    input logic              ram_write,
    input logic [SLOT_W-1:0] write_row
);
  logic [DATA_ROWS-1:0] row_written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_written_q <= '0;
    end else if (ram_write) begin
      row_written_q[write_row] <= 1'b1;
    end
  end

  a_ram_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> row_written_q[read_row]);
endmodule

// The RAM's own ports, so that the check sees what the RAM is asked for
bind abt_data_bank abt_data_bank_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .ram_read (u_ram.read),
    .read_row (u_ram.raddr),
    .ram_write(u_ram.write),
    .write_row(u_ram.waddr)
);
