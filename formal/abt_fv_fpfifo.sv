// Footprint FIFO with a data store that reads ahead, retires in order and rewinds.
// Every entry carries its sequence number in the quad id, and the RAMs keep only
// the row of the watched entry.
module abt_fv_fpfifo
  import abt_pkg::*;
#(
    parameter int unsigned HEAD_BOUND = 3,
    localparam int unsigned SIDE_ROW_W = 2 * (($bits(
        fp_side_t
    ) + WORD_W - 1) / WORD_W) * ECC_WORD_W,
    localparam int unsigned PAYLOAD_ROW_W = (($bits(
        fp_payload_t
    ) + WORD_W - 1) / WORD_W) * ECC_WORD_W
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic advance,
    input logic retire,
    input logic rewind,
    input logic [$bits(quad_id_t)-DESC_INDEX_W-1:0] watch_seq
);
  localparam int unsigned SEQ_W = $bits(quad_id_t) - DESC_INDEX_W;
  localparam int unsigned WAIT_W = 4;

  abt_stream_if #(
      .payload_t(fp_entry_t)
  ) entry_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_fpfifo_if rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  logic empty;

  abt_fpfifo dut (
      .clk(clk),
      .rst_n(rst_n),
      .entry_in(entry_in.sink),
      .rd(rd.fifo),
      .empty(empty)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  logic [SEQ_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    watch_q <= watch_seq;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (watch_seq == watch_q);
    end
  end

  // Only the watched entry's row is stored, and every other row reads as zero.
  // No control signal of the FIFO depends on a value read from its RAMs, so the
  // other rows cannot change what happens to the watched entry.
  assign dut.u_side_ram.watch_addr = watch_seq[FPFIFO_PTR_W-1:0];
  assign dut.u_side_ram.other_data = '0;
  assign dut.u_payload_ram.watch_addr = watch_seq[FPFIFO_PTR_W-1:0];
  assign dut.u_payload_ram.other_data = '0;

  // Sequence numbers written, read and retired
  logic [SEQ_W-1:0] write_seq;
  logic [SEQ_W-1:0] read_seq;
  logic [SEQ_W-1:0] retire_seq;
  logic [SEQ_W-1:0] retire_seq_next;
  logic             take;

  always_comb begin
    entry_in.valid = push_valid;
    entry_in.data = '0;
    {entry_in.data.side.id.tag, entry_in.data.side.id.warp_id, entry_in.data.side.id.lane_mask} =
        write_seq;
    rd.rd_advance = advance;
    rd.retire = retire;
    rd.rewind = rewind;
  end

  assign take = advance && rd.rd_valid && !rewind;
  assign retire_seq_next = retire_seq + SEQ_W'(retire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_seq  <= '0;
      read_seq   <= '0;
      retire_seq <= '0;
    end else begin
      if (entry_in.valid && entry_in.ready) begin
        write_seq <= write_seq + 1'b1;
      end
      retire_seq <= retire_seq_next;
      if (rewind) begin
        read_seq <= retire_seq_next;
      end else if (take) begin
        read_seq <= read_seq + 1'b1;
      end
    end
  end

  // The data store retires only entries it has read or takes in that cycle
  always_comb begin
    if (rst_n && retire) begin
      assume ((retire_seq != read_seq) || take);
    end
  end

  // Cycles that unread entries wait for the head, counted from the last rewind
  logic [WAIT_W-1:0] head_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || rewind || rd.rd_valid || (write_seq == read_seq)) begin
      head_wait <= '0;
    end else if (head_wait != '1) begin
      head_wait <= head_wait + 1'b1;
    end
  end

  // The entry and RAM rows that the watched sequence number must have
  localparam int unsigned SIDE_WORDS = ($bits(fp_side_t) + WORD_W - 1) / WORD_W;
  localparam int unsigned PAYLOAD_WORDS = ($bits(fp_payload_t) + WORD_W - 1) / WORD_W;

  fp_entry_t                                watch_entry;
  logic      [   SIDE_WORDS*ECC_WORD_W-1:0] watch_side_code;
  logic      [PAYLOAD_WORDS*ECC_WORD_W-1:0] watch_payload_code;
  logic      [       SIDE_WORDS*WORD_W-1:0] watch_side_data;
  logic      [    PAYLOAD_WORDS*WORD_W-1:0] watch_payload_data;

  always_comb begin
    watch_entry = '0;
    {watch_entry.side.id.tag, watch_entry.side.id.warp_id, watch_entry.side.id.lane_mask} =
        watch_seq;
  end

  assign watch_side_data = (SIDE_WORDS * WORD_W)'(watch_entry.side);
  assign watch_payload_data = (PAYLOAD_WORDS * WORD_W)'(watch_entry.payload);

  for (genvar word = 0; word < SIDE_WORDS; word++) begin : g_side_enc
    abt_secded_enc u_enc (
        .data(watch_side_data[word*WORD_W+:WORD_W]),
        .code(watch_side_code[word*ECC_WORD_W+:ECC_WORD_W])
    );
  end

  for (genvar word = 0; word < PAYLOAD_WORDS; word++) begin : g_payload_enc
    abt_secded_enc u_enc (
        .data(watch_payload_data[word*WORD_W+:WORD_W]),
        .code(watch_payload_code[word*ECC_WORD_W+:ECC_WORD_W])
    );
  end

  // Where the watched entry is
  localparam int unsigned PTR_W = FPFIFO_PTR_W + 1;

  logic             watch_live;
  logic [SEQ_W-1:0] landing_seq;

  assign watch_live  = (watch_seq - retire_seq) < (write_seq - retire_seq);
  assign landing_seq = read_seq + SEQ_W'(dut.buffer_count_q);

  // Invariants that make the proof inductive
  always_comb begin
    if (rst_n) begin
      assert (dut.write_ptr_q == write_seq[PTR_W-1:0]);
      assert (dut.retire_ptr_q == retire_seq[PTR_W-1:0]);
      assert (dut.read_ptr_q == read_seq[PTR_W-1:0]);
      assert ((write_seq - retire_seq) <= SEQ_W'(FPFIFO_DEPTH));
      assert ((read_seq - retire_seq) <= (write_seq - retire_seq));
      assert ((dut.fetch_ptr_q - dut.read_ptr_q) == (PTR_W'(dut.buffer_count_q) + PTR_W'(dut.fetch_landing_q)));
      assert ((dut.fetch_ptr_q - dut.read_ptr_q) <= (dut.write_ptr_q - dut.read_ptr_q));
      assert ((dut.buffer_count_q + 2'(dut.fetch_landing_q)) <= 2'd2);
      if (watch_live) begin
        assert (dut.u_side_ram.watch_data == {2{watch_side_code}});
        assert (dut.u_payload_ram.watch_data == watch_payload_code);
      end
      if (dut.fetch_landing_q && (landing_seq == watch_seq)) begin
        assert (dut.u_side_ram.rdata == {2{watch_side_code}});
        assert (dut.u_payload_ram.rdata == watch_payload_code);
      end
      if ((dut.buffer_count_q != '0) && (read_seq == watch_seq)) begin
        assert ((dut.buffer_q[0].entry == watch_entry) && !dut.buffer_q[0].payload_bad
                && !dut.buffer_q[0].side_repaired);
      end
      if ((dut.buffer_count_q == 2'd2) && ((read_seq + 1'b1) == watch_seq)) begin
        assert ((dut.buffer_q[1].entry == watch_entry) && !dut.buffer_q[1].payload_bad
                && !dut.buffer_q[1].side_repaired);
      end
      if (head_wait != '0) begin
        assert ((dut.buffer_count_q != '0) || dut.fetch_landing_q);
      end
      if (head_wait > WAIT_W'(1)) begin
        assert (dut.buffer_count_q != '0);
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      if (rd.rd_valid && (read_seq == watch_seq)) begin
        assert (SEQ_W'({rd.rd_entry.side.id.tag, rd.rd_entry.side.id.warp_id,
                        rd.rd_entry.side.id.lane_mask}) == read_seq);
        assert (!rd.rd_payload_bad && !rd.rd_side_repaired);
      end
      if (rd.rd_valid) begin
        assert (read_seq != write_seq);
      end
      assert (empty == (retire_seq == write_seq));
      assert (head_wait <= WAIT_W'(HEAD_BOUND));
    end
  end
endmodule
