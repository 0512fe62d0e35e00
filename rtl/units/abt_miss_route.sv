// R channel of the miss table. Each beat is registered and then routed by its ID: fill and
// refetch beats go straight into the data store at their slot, descriptor client beats go to
// the client. A beat whose entry was dropped or whose slot cannot be read is discarded, and
// the second beat of a burst reports how the burst ended.
module abt_miss_route
  import abt_pkg::*;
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

    // Fill entry named by the beat's ID
    output logic [   ENTRY_W-1:0] entry,
    input  logic                  entry_wait,
    input  logic [ECC_WORD_W-1:0] entry_ref_code,
    input  logic                  entry_second,
    input  logic                  entry_error_held,
    input  logic                  entry_drop_held,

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
  logic [ECC_DATA_W-1:0] ref_data;
  logic                  ref_corrected;
  logic                  ref_bad;
  logic                  second;
  logic                  write;
  logic                  fill_valid_q;
  logic [    SLOT_W-1:0] fill_slot_q;
  logic                  fill_half_q;
  logic [AXI_DATA_W-1:0] fill_data_q;

  // Beat register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
      valid_q  <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      valid_q  <= m_axi_rvalid && rready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && rready_q) begin
      id_q   <= m_axi_rid;
      data_q <= m_axi_rdata;
      resp_q <= m_axi_rresp;
      last_q <= m_axi_rlast;
    end
  end

  assign m_axi_rready = rready_q;

  // Routing by ID
  assign entry = id_q[ENTRY_W-1:0];
  assign beat_valid = valid_q;
  assign fill_beat = valid_q && !id_q[AXI_ID_W-1] && entry_wait;
  assign refetch_beat = valid_q && (id_q == ARID_REFETCH) && refetch_wait;

  abt_secded_dec u_ref_dec (
      .code(entry_ref_code),
      .data(ref_data),
      .single_error(ref_corrected),
      .double_error(ref_bad)
  );

  assign beat_error = resp_q[1];
  assign second = refetch_beat ? refetch_second : entry_second;
  assign beat_slot = refetch_beat ? refetch_slot : ref_data[SLOT_W-1:0];
  assign beat_drop = (fill_beat && (entry_drop_held || ref_bad)) || (refetch_beat && refetch_drop);
  assign beat_new_drop = fill_beat && ref_bad && !entry_drop_held;
  assign write = (fill_beat || refetch_beat) && !beat_drop && !beat_error;
  assign beat_last = (fill_beat || refetch_beat) && second;
  assign burst_error = beat_error || (refetch_beat ? refetch_error_held : entry_error_held);
  assign burst_done = beat_last && !beat_drop;

  // Data store write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= write;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      fill_slot_q <= beat_slot;
      fill_half_q <= second;
      fill_data_q <= data_q;
    end
  end

  assign fill_valid = fill_valid_q;
  assign fill_slot = fill_slot_q;
  assign fill_half = fill_half_q;
  assign fill_data = fill_data_q;

  // Descriptor client
  assign client_valid = valid_q && (id_q[AXI_ID_W-1-:2] == CLIENT_ID_TOP);
  assign client_id = id_q;
  assign client_data = data_q;
  assign client_resp = resp_q;
  assign client_last = last_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the slot of the entry reference is needed here and corrections are silent
  logic unused_bits;
  assign unused_bits = ^{ref_corrected, ref_data[ECC_DATA_W-1:SLOT_W]};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
