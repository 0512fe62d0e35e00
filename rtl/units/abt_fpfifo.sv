// Footprint FIFO between the tag stage and the data store. The payload sits in
// one RAM and two copies of the side part in another, all with SECDED per 64
// bits, so a lost payload word still leaves the line slots and the quad tag
// readable. Reads run ahead of retirement through a two-entry prefetch buffer,
// and a rewind sends the read pointer back to the oldest unretired entry and
// drops whatever was prefetched. The buffer loads in groups of bits, each on its
// own copies of the count and landing flags, so the data store's advance and
// rewind reach every group through one gate of their own.
module abt_fpfifo
  import abt_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
           abt_stream_if.sink entry_in,
           abt_fpfifo_if.fifo rd,
    output logic              empty
);
  localparam int unsigned SIDE_W = $bits(fp_side_t);
  localparam int unsigned PAYLOAD_W = $bits(fp_payload_t);
  localparam int unsigned SIDE_WORDS = (SIDE_W + WORD_W - 1) / WORD_W;
  localparam int unsigned SIDE_COPIES = 2;
  localparam int unsigned PAYLOAD_WORDS = (PAYLOAD_W + WORD_W - 1) / WORD_W;
  localparam int unsigned PTR_W = FPFIFO_PTR_W + 1;
  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned BUFFER_GROUP_W = 256;

  typedef struct packed {
    fp_entry_t entry;
    logic      payload_bad;
    logic      side_repaired;
  } buffered_t;

  localparam int unsigned BUFFERED_W = $bits(buffered_t);
  localparam int unsigned BUFFER_GROUPS = (BUFFERED_W + BUFFER_GROUP_W - 1) / BUFFER_GROUP_W;

  // Pointers carry a wrap bit
  logic      [        PTR_W-1:0]      write_ptr_q;
  logic      [        PTR_W-1:0]      retire_ptr_q;
  logic      [        PTR_W-1:0]      read_ptr_q;
  logic      [        PTR_W-1:0]      fetch_ptr_q;
  logic      [        PTR_W-1:0]      retire_ptr_next;
  logic                               full;
  logic                               push;

  // Prefetch
  logic                               fetch;
  logic                               fetch_landing_q;
  buffered_t                          buffer_q           [BUFFER_DEPTH];
  logic      [              1:0]      buffer_count_q;
  logic      [              1:0]      buffer_count_next;
  logic                               fetch_landing_next;
  logic                               pop;
  buffered_t                          landed;

  // Copies of the count and the landing flag, one per group of buffer bits
  logic      [BUFFER_GROUPS-1:0][1:0] count_copy;
  logic      [BUFFER_GROUPS-1:0]      landing_copy;

  // Write side
  assign full = (write_ptr_q - retire_ptr_q) == PTR_W'(FPFIFO_DEPTH);
  assign entry_in.ready = !full;
  assign push = entry_in.valid && !full;

  logic [                SIDE_WORDS*WORD_W-1:0] side_write_data;
  logic [             PAYLOAD_WORDS*WORD_W-1:0] payload_write_data;
  logic [            SIDE_WORDS*ECC_WORD_W-1:0] side_write_code;
  logic [SIDE_COPIES*SIDE_WORDS*ECC_WORD_W-1:0] side_read_copies;
  logic [         PAYLOAD_WORDS*ECC_WORD_W-1:0] payload_write_code;
  logic [         PAYLOAD_WORDS*ECC_WORD_W-1:0] payload_read_code;

  assign side_write_data = (SIDE_WORDS * WORD_W)'(entry_in.data.side);
  assign payload_write_data = (PAYLOAD_WORDS * WORD_W)'(entry_in.data.payload);

  for (genvar word = 0; word < SIDE_WORDS; word++) begin : g_side_enc
    abt_secded_enc u_enc (
        .data(side_write_data[word*WORD_W+:WORD_W]),
        .code(side_write_code[word*ECC_WORD_W+:ECC_WORD_W])
    );
  end

  for (genvar word = 0; word < PAYLOAD_WORDS; word++) begin : g_payload_enc
    abt_secded_enc u_enc (
        .data(payload_write_data[word*WORD_W+:WORD_W]),
        .code(payload_write_code[word*ECC_WORD_W+:ECC_WORD_W])
    );
  end

  abt_ram_1r1w #(
      .DEPTH(FPFIFO_DEPTH),
      .WIDTH(SIDE_COPIES * SIDE_WORDS * ECC_WORD_W)
  ) u_side_ram (
      .clk  (clk),
      .read (fetch),
      .raddr(fetch_ptr_q[FPFIFO_PTR_W-1:0]),
      .rdata(side_read_copies),
      .write(push),
      .waddr(write_ptr_q[FPFIFO_PTR_W-1:0]),
      .wdata({SIDE_COPIES{side_write_code}})
  );

  abt_ram_1r1w #(
      .DEPTH(FPFIFO_DEPTH),
      .WIDTH(PAYLOAD_WORDS * ECC_WORD_W)
  ) u_payload_ram (
      .clk  (clk),
      .read (fetch),
      .raddr(fetch_ptr_q[FPFIFO_PTR_W-1:0]),
      .rdata(payload_read_code),
      .write(push),
      .waddr(write_ptr_q[FPFIFO_PTR_W-1:0]),
      .wdata(payload_write_code)
  );

  // Read check
  /* verilator lint_off UNUSEDSIGNAL */
  // padding above the side part and the payload
  logic [         SIDE_COPIES-1:0][SIDE_WORDS*WORD_W-1:0] side_read_data;
  logic [PAYLOAD_WORDS*WORD_W-1:0]                        payload_read_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [         SIDE_COPIES-1:0][       SIDE_WORDS-1:0] side_double;
  logic [       PAYLOAD_WORDS-1:0]                        payload_double;

  for (genvar copy = 0; copy < SIDE_COPIES; copy++) begin : g_side_copy
    for (genvar word = 0; word < SIDE_WORDS; word++) begin : g_side_dec
      /* verilator lint_off PINCONNECTEMPTY */
      // corrected words are not counted in this unit
      abt_secded_dec u_dec (
          .code(side_read_copies[(copy*SIDE_WORDS+word)*ECC_WORD_W+:ECC_WORD_W]),
          .data(side_read_data[copy][word*WORD_W+:WORD_W]),
          .single_error(),
          .double_error(side_double[copy][word])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end

  for (genvar word = 0; word < PAYLOAD_WORDS; word++) begin : g_payload_dec
    /* verilator lint_off PINCONNECTEMPTY */
    // corrected words are not counted in this unit
    abt_secded_dec u_dec (
        .code(payload_read_code[word*ECC_WORD_W+:ECC_WORD_W]),
        .data(payload_read_data[word*WORD_W+:WORD_W]),
        .single_error(),
        .double_error(payload_double[word])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // A side word that cannot be read is taken from the second copy. With both
  // copies lost the line slots are unknown, so the entry releases no line.
  /* verilator lint_off UNUSEDSIGNAL */
  // padding above the side part
  logic [SIDE_WORDS*WORD_W-1:0] side_merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         side_lost;
  logic                         side_repaired;

  always_comb begin
    side_lost = 1'b0;
    side_repaired = 1'b0;
    for (int word = 0; word < SIDE_WORDS; word++) begin
      side_merged[word*WORD_W+:WORD_W] = side_double[0][word]
                                         ? side_read_data[1][word*WORD_W+:WORD_W]
                                         : side_read_data[0][word*WORD_W+:WORD_W];
      side_lost = side_lost || (side_double[0][word] && side_double[1][word]);
      side_repaired = side_repaired || (side_double[0][word] != side_double[1][word]);
    end

    landed.entry.side = side_merged[SIDE_W-1:0];
    landed.entry.payload = payload_read_data[PAYLOAD_W-1:0];
    landed.payload_bad = |payload_double || side_lost;
    landed.side_repaired = side_repaired && !side_lost;
    if (side_lost) begin
      landed.entry.side.line_valid = '0;
    end
  end

  // Prefetch control
  assign pop = rd.rd_advance && buffer_count_q != '0;
  assign fetch = !rd.rewind && fetch_ptr_q != write_ptr_q
                 && (buffer_count_q - 2'(pop) + 2'(fetch_landing_q)) < 2'(BUFFER_DEPTH);
  assign retire_ptr_next = retire_ptr_q + PTR_W'(rd.retire);

  assign fetch_landing_next = !rd.rewind && fetch;
  assign buffer_count_next = rd.rewind ? '0 : buffer_count_q - 2'(pop) + 2'(fetch_landing_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      retire_ptr_q <= '0;
      read_ptr_q <= '0;
      fetch_ptr_q <= '0;
      fetch_landing_q <= 1'b0;
      buffer_count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      retire_ptr_q <= retire_ptr_next;
      fetch_landing_q <= fetch_landing_next;
      buffer_count_q <= buffer_count_next;

      if (rd.rewind) begin
        read_ptr_q  <= retire_ptr_next;
        fetch_ptr_q <= retire_ptr_next;
      end else begin
        if (pop) begin
          read_ptr_q <= read_ptr_q + 1'b1;
        end
        if (fetch) begin
          fetch_ptr_q <= fetch_ptr_q + 1'b1;
        end
      end
    end
  end

  abt_reg_copies #(
      .COPIES(BUFFER_GROUPS),
      .WIDTH (2)
  ) u_count_copies (
      .clk  (clk),
      .rst_n(rst_n),
      .next (buffer_count_next),
      .copy (count_copy)
  );

  abt_reg_copies #(
      .COPIES(BUFFER_GROUPS)
  ) u_landing_copies (
      .clk  (clk),
      .rst_n(rst_n),
      .next (fetch_landing_next),
      .copy (landing_copy)
  );

  // Buffer slot 0 is the head; each group repeats the pop and slot choice on its copies
  for (genvar group = 0; group < BUFFER_GROUPS; group++) begin : g_buffer
    localparam int unsigned LOW = group * BUFFER_GROUP_W;
    localparam int unsigned BITS = (BUFFERED_W - LOW < BUFFER_GROUP_W)
        ? BUFFERED_W - LOW : BUFFER_GROUP_W;

    logic [BUFFER_DEPTH-1:0][BITS-1:0] slot_bits;
    logic group_pop;
    logic head_from_landed;
    logic load_head;
    logic load_second;

    // Explicit enables keep the rewind input on a few gates per group
    assign group_pop = rd.rd_advance && count_copy[group] != '0;
    assign head_from_landed = landing_copy[group]
        && (count_copy[group] == 2'd0 || (count_copy[group] == 2'd1 && group_pop));
    assign load_head = !rd.rewind && (group_pop || head_from_landed);
    assign load_second = !rd.rewind && landing_copy[group] && !head_from_landed;

    always_ff @(posedge clk) begin
      if (load_head) begin
        slot_bits[0] <= head_from_landed ? landed[LOW+:BITS] : slot_bits[1];
      end
      if (load_second) begin
        slot_bits[1] <= landed[LOW+:BITS];
      end
    end

    for (genvar slot = 0; slot < BUFFER_DEPTH; slot++) begin : g_slot
      assign buffer_q[slot][LOW+:BITS] = slot_bits[slot];
    end
  end

  // Every written entry has retired
  assign empty = write_ptr_q == retire_ptr_q;

  assign rd.rd_valid = buffer_count_q != '0;
  assign rd.rd_entry = buffer_q[0].entry;
  assign rd.rd_payload_bad = buffer_q[0].payload_bad;
  assign rd.rd_side_repaired = buffer_q[0].side_repaired;
endmodule
