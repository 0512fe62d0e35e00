// Translation requests of the miss table. An allocation goes straight to the micro-TLB when the
// request queue is empty and the TLB can take it. Otherwise its entry waits, is picked later,
// reads its line VA from the entry word and joins the queue. The refetch entry goes ahead of
// the picked fills.
module abt_miss_xlate
  import abt_pkg::*;
  import abt_miss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation
    input  logic               alloc_offer,
    input  logic [ENTRY_W-1:0] alloc_entry,
    input  logic [  VPN_W-1:0] alloc_vpn,
    output logic               alloc_direct,

    // Entries waiting to translate and their words
    input  logic [FILL_ENTRIES-1:0] waiting,
    input  logic                    word_busy,
    output logic                    word_read,
    output logic [     ENTRY_W-1:0] word_entry,
    input  logic                    word_bad,
    input  logic [       VPN_W-1:0] word_vpn,
    output logic                    meta_error,
    output logic [     ENTRY_W-1:0] meta_entry,

    // Refetch entry
    input  logic             refetch_want,
    output logic             refetch_go,
    input  logic [VPN_W-1:0] refetch_vpn,

    // Micro-TLB
    output logic                   req_valid,
    input  logic                   req_ready,
    output logic [REQUESTER_W-1:0] req_id,
    output logic [      VPN_W-1:0] req_vpn
);
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [REQUESTER_W-1:0] REFETCH_REQUESTER = REQUESTER_W'(FILL_ENTRIES);

  typedef struct packed {
    logic [REQUESTER_W-1:0] id;
    logic [VPN_W-1:0]       vpn;
  } xlate_req_t;

  logic                           found;
  logic                           credit;
  logic                           x1_valid_q;
  logic                           x1_refetch_q;
  logic       [      ENTRY_W-1:0] x1_entry_q;
  logic                           x1_push;
  xlate_req_t                     x1_request;
  logic                           queue_valid;
  logic                           queue_ready;
  xlate_req_t                     queue_out;
  logic       [QUEUE_COUNT_W-1:0] queue_count;

  // Pick, with the refetch first
  abt_miss_pick #(
      .WIDTH (FILL_ENTRIES),
      .ROTATE(1'b1)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(waiting),
      .take(word_read),
      .found(found),
      .index(word_entry)
  );

  assign credit = (QUEUE_COUNT_W'(queue_count) + QUEUE_COUNT_W'(x1_valid_q)) < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign refetch_go = refetch_want && credit;
  assign word_read = !refetch_go && found && credit && !word_busy;

  // Word read, then queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x1_valid_q <= 1'b0;
    end else begin
      x1_valid_q <= refetch_go || word_read;
    end
  end

  always_ff @(posedge clk) begin
    x1_refetch_q <= refetch_go;
    x1_entry_q   <= word_entry;
  end

  assign meta_error = x1_valid_q && !x1_refetch_q && word_bad;
  assign meta_entry = x1_entry_q;
  assign x1_push = x1_valid_q && !meta_error;

  always_comb begin
    if (x1_refetch_q) begin
      x1_request.id  = REFETCH_REQUESTER;
      x1_request.vpn = refetch_vpn;
    end else begin
      x1_request.id  = REQUESTER_W'(x1_entry_q);
      x1_request.vpn = word_vpn;
    end
  end

  abt_fifo #(
      .payload_t(xlate_req_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(x1_push),
      .in_ready(queue_ready),
      .in_data(x1_request),
      .out_valid(queue_valid),
      .out_ready(req_ready),
      .out_data(queue_out),
      .count(queue_count)
  );

  // The direct request is offered only when the TLB takes it at once, so it never has to be
  // held; an allocation that finds the TLB busy waits for the pick instead
  assign alloc_direct = alloc_offer && !queue_valid && req_ready;
  assign req_valid = queue_valid || alloc_direct;
  assign req_id = queue_valid ? queue_out.id : REQUESTER_W'(alloc_entry);
  assign req_vpn = queue_valid ? queue_out.vpn : alloc_vpn;

  /* verilator lint_off UNUSEDSIGNAL */
  // The queue never fills because its writer holds credits
  logic unused_ready;
  assign unused_ready = queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
