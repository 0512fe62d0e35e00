// Per-slot state of the miss table: whether a fill owns the slot, and the physical line
// address recorded when the slot's last fill issued its AR
module abt_miss_slots
  import abt_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 alloc,
    input  logic [   SLOT_W-1:0] alloc_slot,
    input  logic                 release_owner,
    input  logic [   SLOT_W-1:0] release_slot,
    input  logic                 record,
    input  logic [   SLOT_W-1:0] record_slot,
    input  logic [LINE_PA_W-1:0] record_pa,
    input  logic [   SLOT_W-1:0] query_slot,
    output logic                 query_owned,
    input  logic                 lookup,
    output logic                 lookup_good,
    output logic [LINE_PA_W-1:0] lookup_pa
);
  logic [CACHE_LINES-1:0] owner_q;
  logic [CACHE_LINES-1:0] pa_valid_q;
  logic                   lookup_valid_q;
  logic [    LINE_PA_W:0] pa_rdata;

  // Allocation takes the slot and forgets its address; the two never meet a release or
  // record of the same slot, because the tag stage allocates only slots no fill owns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q <= '0;
      pa_valid_q <= '0;
    end else begin
      if (record) begin
        pa_valid_q[record_slot] <= 1'b1;
      end
      if (release_owner) begin
        owner_q[release_slot] <= 1'b0;
      end
      if (alloc) begin
        owner_q[alloc_slot] <= 1'b1;
        pa_valid_q[alloc_slot] <= 1'b0;
      end
    end
  end

  assign query_owned = owner_q[query_slot];

  // Recorded addresses with parity
  abt_ram_1r1w #(
      .DEPTH(CACHE_LINES),
      .WIDTH(LINE_PA_W + 1)
  ) u_pa_ram (
      .clk  (clk),
      .read (lookup),
      .raddr(query_slot),
      .rdata(pa_rdata),
      .write(record),
      .waddr(record_slot),
      .wdata({^record_pa, record_pa})
  );

  always_ff @(posedge clk) begin
    if (lookup) begin
      lookup_valid_q <= pa_valid_q[query_slot];
    end
  end

  assign lookup_good = lookup_valid_q && !(^pa_rdata);
  assign lookup_pa   = pa_rdata[LINE_PA_W-1:0];
endmodule
