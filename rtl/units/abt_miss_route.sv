// R channel of the miss table. Each beat is registered together with the fields of the fill
// entry its ID names, its slot reference already decoded, and then routed: fill and refetch
// beats go straight into the data store at their slot, descriptor client beats go to the client.
// A beat whose entry was dropped or whose slot cannot be read is discarded, and the second beat
// of a burst reports how the burst ended.
module abt_miss_route
  import abt_pkg::*;
  import abt_miss_pkg::ref_code;
  import abt_miss_pkg::stored_ref_t;
#(
    parameter  int unsigned ENTRIES = 128,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // AXI R channel
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // Fill entry named by the arriving beat's ID, and by the registered beat's
    output logic        [ENTRY_W-1:0] next_entry,
    input  logic                      next_wait,
    input  stored_ref_t               next_ref,
    input  logic                      next_second,
    input  logic                      next_error_held,
    input  logic                      next_drop_held,
    output logic        [ENTRY_W-1:0] entry,

    // Refetch entry
    input logic              refetch_wait,
    input logic              refetch_second,
    input logic              refetch_drop,
    input logic              refetch_error_held,
    input logic [SLOT_W-1:0] refetch_slot,

    // Routed beat
    output logic              beat_valid,
    output logic              fill_beat,
    output logic              refetch_beat,
    output logic              beat_error,
    output logic              beat_last,
    output logic              beat_drop,
    output logic              beat_new_drop,
    output logic              burst_error,
    output logic              burst_done,
    output logic [SLOT_W-1:0] beat_slot,

    // Data store write
    output logic                  fill_valid,
    output logic [    SLOT_W-1:0] fill_slot,
    output logic                  fill_half,
    output logic [AXI_DATA_W-1:0] fill_data,

    // Descriptor client
    output logic                  client_valid,
    output logic [  AXI_ID_W-1:0] client_id,
    output logic [AXI_DATA_W-1:0] client_data,
    output logic [           1:0] client_resp,
    output logic                  client_last
);
  localparam int unsigned ECC_DATA_W = 64;
  localparam logic [1:0] CLIENT_ID_TOP = 2'b11;

  logic                  rready_q;
  logic                  valid_q;
  logic [  AXI_ID_W-1:0] id_q;
  logic [AXI_DATA_W-1:0] data_q;
  logic [           1:0] resp_q;
  logic                  last_q;
  logic                  take;
  logic                  same_entry;
  logic [ECC_DATA_W-1:0] next_ref_data;
  logic                  next_ref_corrected;
  logic                  next_ref_bad;
  logic                  entry_wait_q;
  logic [    SLOT_W-1:0] entry_slot_q;
  logic                  entry_ref_bad_q;
  logic                  entry_second_q;
  logic                  entry_error_held_q;
  logic                  entry_drop_held_q;
  logic                  second;
  logic                  write;

  // Beat register
  assign take = m_axi_rvalid && rready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
      valid_q  <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      valid_q  <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      id_q   <= m_axi_rid;
      data_q <= m_axi_rdata;
      resp_q <= m_axi_rresp;
      last_q <= m_axi_rlast;
    end
  end

  assign m_axi_rready = rready_q;

  // Entry fields, looked up and decoded as the beat arrives. The registered beat updates its
  // entry's fields at the same edge, so a following beat of the same burst takes them from it.
  assign next_entry   = m_axi_rid[ENTRY_W-1:0];
  assign same_entry   = fill_beat && (id_q == m_axi_rid);

  abt_secded_dec u_ref_dec (
      .code(ref_code(next_ref)),
      .data(next_ref_data),
      .single_error(next_ref_corrected),
      .double_error(next_ref_bad)
  );

  always_ff @(posedge clk) begin
    if (take) begin
      entry_wait_q <= next_wait;
      entry_slot_q <= next_ref_data[SLOT_W-1:0];
      entry_ref_bad_q <= next_ref_bad;
      entry_second_q <= next_second || same_entry;
      entry_error_held_q <= next_error_held || (same_entry && beat_error);
      entry_drop_held_q <= same_entry ? beat_drop : next_drop_held;
    end
  end

  // Routing by ID
  assign entry = id_q[ENTRY_W-1:0];
  assign beat_valid = valid_q;
  assign fill_beat = valid_q && !id_q[AXI_ID_W-1] && entry_wait_q;
  assign refetch_beat = valid_q && (id_q == ARID_REFETCH) && refetch_wait;

  assign beat_error = resp_q[1];
  assign second = refetch_beat ? refetch_second : entry_second_q;
  assign beat_slot = refetch_beat ? refetch_slot : entry_slot_q;
  assign beat_drop = (fill_beat && (entry_drop_held_q || entry_ref_bad_q))
                     || (refetch_beat && refetch_drop);
  assign beat_new_drop = fill_beat && entry_ref_bad_q && !entry_drop_held_q;
  assign write = (fill_beat || refetch_beat) && !beat_drop && !beat_error;
  assign beat_last = (fill_beat || refetch_beat) && second;
  assign burst_error = beat_error || (refetch_beat ? refetch_error_held : entry_error_held_q);
  assign burst_done = beat_last && !beat_drop;

  // Data store write, straight from the beat register: every input of the write is a flop
  // or a few gates behind one, so the beat needs no second register
  assign fill_valid = write;
  assign fill_slot = beat_slot;
  assign fill_half = second;
  assign fill_data = data_q;

  // Descriptor client
  assign client_valid = valid_q && (id_q[AXI_ID_W-1-:2] == CLIENT_ID_TOP);
  assign client_id = id_q;
  assign client_data = data_q;
  assign client_resp = resp_q;
  assign client_last = last_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the slot of the entry reference is needed here and corrections are silent
  logic unused_bits;
  assign unused_bits = ^{next_ref_corrected, next_ref_data[ECC_DATA_W-1:SLOT_W]};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
