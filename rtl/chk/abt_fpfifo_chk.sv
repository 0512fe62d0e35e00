// Assertions for the footprint FIFO
module abt_fpfifo_chk
  import abt_pkg::*;
#(
    parameter int unsigned GROUPS = 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              push,
    input logic      [  FPFIFO_PTR_W:0]      write_ptr,
    input logic      [  FPFIFO_PTR_W:0]      retire_ptr,
    input logic      [  FPFIFO_PTR_W:0]      read_ptr,
    input logic      [  FPFIFO_PTR_W:0]      fetch_ptr,
    input logic      [             1:0]      buffer_count,
    input logic                              rd_valid,
    input fp_entry_t                         rd_entry,
    input logic                              rd_payload_bad,
    input logic                              rd_side_repaired,
    input logic                              rd_advance,
    input logic                              retire,
    input logic                              rewind,
    input logic                              fetch_landing,
    input logic      [      GROUPS-1:0][1:0] count_copy,
    input logic      [      GROUPS-1:0]      landing_copy,
    input logic                              ram_write,
    input logic      [FPFIFO_PTR_W-1:0]      ram_write_address,
    input logic                              ram_read,
    input logic      [FPFIFO_PTR_W-1:0]      ram_read_address
);
  logic [FPFIFO_PTR_W:0] stored;
  logic [FPFIFO_PTR_W:0] unretired;
  logic [FPFIFO_PTR_W:0] fetched;

  assign stored = write_ptr - retire_ptr;
  assign unretired = read_ptr - retire_ptr;
  assign fetched = fetch_ptr - retire_ptr;

  // Pointer order: retire, read, fetch, write
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= (FPFIFO_PTR_W + 1)'(FPFIFO_DEPTH));
  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) unretired <= fetched && fetched <= stored);
  a_buffer_depth :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count <= 2'd2);

  // Every buffer group loads on its own copies of the count and landing flag
  a_count_copies :
  assert property (@(posedge clk) disable iff (!rst_n) count_copy == {GROUPS{buffer_count}});
  a_landing_copies :
  assert property (@(posedge clk) disable iff (!rst_n) landing_copy == {GROUPS{fetch_landing}});

  // Read side
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_advance |-> rd_valid);
  a_retire_behind_read :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> (read_ptr != retire_ptr));
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid && !rd_advance && !rewind)
      |=> (rd_valid && $stable(
      rd_entry
  ) && $stable(
      rd_payload_bad
  ) && $stable(
      rd_side_repaired
  )));
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> (stored != (FPFIFO_PTR_W + 1)'(FPFIFO_DEPTH)));

  // Payload and side words written since reset. A read of the address written in the same
  // cycle returns the old word, so only earlier writes count.
  logic [FPFIFO_DEPTH-1:0] written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (ram_write) begin
      written_q[ram_write_address] <= 1'b1;
    end
  end

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> written_q[ram_read_address]);
endmodule

bind abt_fpfifo abt_fpfifo_chk #(
    .GROUPS(BUFFER_GROUPS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .write_ptr(write_ptr_q),
    .retire_ptr(retire_ptr_q),
    .read_ptr(read_ptr_q),
    .fetch_ptr(fetch_ptr_q),
    .buffer_count(buffer_count_q),
    .rd_valid(rd.rd_valid),
    .rd_entry(rd.rd_entry),
    .rd_payload_bad(rd.rd_payload_bad),
    .rd_side_repaired(rd.rd_side_repaired),
    .rd_advance(rd.rd_advance),
    .retire(rd.retire),
    .rewind(rd.rewind),
    .fetch_landing(fetch_landing_q),
    .count_copy(count_copy),
    .landing_copy(landing_copy),
    .ram_write(u_payload_ram.write),
    .ram_write_address(u_payload_ram.waddr),
    .ram_read(u_payload_ram.read),
    .ram_read_address(u_payload_ram.raddr)
);
