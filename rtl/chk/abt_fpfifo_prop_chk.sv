// Entry order and head progress of the footprint FIFO, as in the FIFO proof
module abt_fpfifo_prop_chk
  import abt_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     push,
    input quad_id_t push_id,
    input logic     rd_valid,
    input logic     rd_advance,
    input quad_id_t rd_id,
    input logic     rd_payload_bad,
    input logic     retire,
    input logic     rewind
);
  localparam int unsigned PTR_W = FPFIFO_PTR_W + 1;
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned HEAD_BOUND = 3;

  // Shadow of the quad ids in the FIFO, with its own pointers
  quad_id_t             shadow       [FPFIFO_DEPTH];
  logic     [PTR_W-1:0] write_count;
  logic     [PTR_W-1:0] read_count;
  logic     [PTR_W-1:0] retire_count;
  logic     [PTR_W-1:0] retire_next;
  logic                 take;

  assign take = rd_valid && rd_advance && !rewind;
  assign retire_next = retire_count + PTR_W'(retire);

  always_ff @(posedge clk) begin
    if (push) begin
      shadow[write_count[FPFIFO_PTR_W-1:0]] <= push_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_count  <= '0;
      read_count   <= '0;
      retire_count <= '0;
    end else begin
      write_count  <= write_count + PTR_W'(push);
      retire_count <= retire_next;
      if (rewind) begin
        read_count <= retire_next;
      end else if (take) begin
        read_count <= read_count + 1'b1;
      end
    end
  end

  // Cycles the head has been missing while unread entries wait, from the last rewind
  logic [WAIT_W-1:0] head_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || rewind || rd_valid || (write_count == read_count)) begin
      head_wait <= '0;
    end else if (head_wait != '1) begin
      head_wait <= head_wait + 1'b1;
    end
  end

  // Entries are read in the order written, none lost or read twice; an entry
  // whose side words were both lost carries no trustworthy id
  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid && !rd_payload_bad) |-> (rd_id == shadow[read_count[FPFIFO_PTR_W-1:0]]));
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (read_count != write_count));
  a_retire_read :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> ((retire_count != read_count) || take));
  a_head_progress :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait <= WAIT_W'(HEAD_BOUND));
endmodule

bind abt_fpfifo abt_fpfifo_prop_chk u_prop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_id(entry_in.data.side.id),
    .rd_valid(rd.rd_valid),
    .rd_advance(rd.rd_advance),
    .rd_id(rd.rd_entry.side.id),
    .rd_payload_bad(rd.rd_payload_bad),
    .retire(rd.retire),
    .rewind(rd.rewind)
);
