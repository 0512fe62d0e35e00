// Fault records of the descriptor cache: records of failed lookups and of bad
// border colours reported by the filter wait in their own queues and share
// the fault port, lookup records first.
module abt_dsc_faults
  import abt_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                lookup_push,
    output logic                lookup_ready,
    input  fault_rec_t          lookup_record,
    input  logic                border_push,
    input  quad_id_t            border_id,
           abt_stream_if.source fault_out
);

  localparam int unsigned FAULT_DEPTH = 2;
  localparam int unsigned BORDER_FAULT_DEPTH = 4;

  logic                                          lookup_fault_valid;
  logic                                          lookup_fault_ready;
  fault_rec_t                                    lookup_fault;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the checker reads it, to prove no border record is dropped
  logic                                          border_fault_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          border_fault_valid;
  logic                                          border_fault_ready_out;
  fault_rec_t                                    border_fault_in;
  fault_rec_t                                    border_fault;
  logic                                          border_selected;
  logic                                          border_shown;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, the ready flags are enough
  logic       [       $clog2(FAULT_DEPTH+1)-1:0] fault_count;
  logic       [$clog2(BORDER_FAULT_DEPTH+1)-1:0] border_fault_count;
  /* verilator lint_on UNUSEDSIGNAL */

  abt_fifo #(
      .payload_t(fault_rec_t),
      .DEPTH(FAULT_DEPTH)
  ) u_fault_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(lookup_push),
      .in_ready(lookup_ready),
      .in_data(lookup_record),
      .out_valid(lookup_fault_valid),
      .out_ready(lookup_fault_ready),
      .out_data(lookup_fault),
      .count(fault_count)
  );

  always_comb begin
    border_fault_in = '0;
    border_fault_in.kind = FAULT_DATA;
    border_fault_in.id = border_id;
    border_fault_in.status = STATUS_DATA_ERROR;
  end

  abt_fifo #(
      .payload_t(fault_rec_t),
      .DEPTH(BORDER_FAULT_DEPTH)
  ) u_border_fault_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(border_push),
      .in_ready(border_fault_ready),
      .in_data(border_fault_in),
      .out_valid(border_fault_valid),
      .out_ready(border_fault_ready_out),
      .out_data(border_fault),
      .count(border_fault_count)
  );

  // A border record already shown keeps the port until it is taken
  assign border_selected = border_fault_valid && (!lookup_fault_valid || border_shown);
  assign fault_out.valid = lookup_fault_valid || border_fault_valid;
  assign fault_out.data = border_selected ? border_fault : lookup_fault;
  assign lookup_fault_ready = fault_out.ready && !border_selected;
  assign border_fault_ready_out = fault_out.ready && border_selected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      border_shown <= 1'b0;
    end else begin
      border_shown <= border_selected && !fault_out.ready;
    end
  end

endmodule
