// Two-entry skid buffer for a wide payload in front of a stalling pipeline.
// An entry loads the input whenever it is free and the output reads the older
// entry, so every data enable and the read select are flops, copied once per
// group of payload bits. in_ready is a registered not-full flag, copied so that
// each stage or lane of the pipeline can take its advance from its own copy.
module abt_skid_wide #(
    parameter type payload_t = logic,
    parameter int unsigned READY_COPIES = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    output logic     [READY_COPIES-1:0] in_ready,
    input  payload_t                    in_data,
    output logic                        out_valid,
    input  logic                        out_ready,
    output payload_t                    out_data
);
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned WIDTH = $bits(payload_t);
  localparam int unsigned GROUP_W = 192;
  localparam int unsigned GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;

  logic [ENTRIES-1:0][WIDTH-1:0] entry;
  logic [ENTRIES-1:0] occupied;
  logic [ENTRIES-1:0] occupied_next;
  logic read_select;
  logic write_select;
  logic push;
  logic pop;
  logic [WIDTH-1:0] out_bits;
  logic [GROUPS-1:0][ENTRIES-1:0] free_copy;
  logic [GROUPS-1:0] read_copy;

  assign push = in_valid && !(&occupied);
  assign pop  = out_valid && out_ready;

  always_comb begin
    for (int slot = 0; slot < ENTRIES; slot++) begin
      occupied_next[slot] = (occupied[slot] && !(pop && read_select == 1'(slot)))
          || (push && write_select == 1'(slot));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      read_select <= 1'b0;
      write_select <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      occupied <= occupied_next;
      read_select <= read_select ^ pop;
      write_select <= write_select ^ push;
      out_valid <= |occupied_next;
    end
  end

  // Copies of the ready flag, the free flags and the read select
  abt_reg_copies #(
      .COPIES(READY_COPIES),
      .RESET_VALUE(1'b1)
  ) u_ready (
      .clk  (clk),
      .rst_n(rst_n),
      .next (!(&occupied_next)),
      .copy (in_ready)
  );

  abt_reg_copies #(
      .COPIES(GROUPS),
      .WIDTH(ENTRIES),
      .RESET_VALUE('1)
  ) u_free (
      .clk  (clk),
      .rst_n(rst_n),
      .next (~occupied_next),
      .copy (free_copy)
  );

  abt_reg_copies #(
      .COPIES(GROUPS)
  ) u_read (
      .clk  (clk),
      .rst_n(rst_n),
      .next (read_select ^ pop),
      .copy (read_copy)
  );

  // Data, one group of bits per copy of the enables and the read select
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int unsigned LOW = group * GROUP_W;
    localparam int unsigned BITS = (WIDTH - LOW < GROUP_W) ? WIDTH - LOW : GROUP_W;

    always_ff @(posedge clk) begin
      for (int slot = 0; slot < ENTRIES; slot++) begin
        if (free_copy[group][slot]) begin
          entry[slot][LOW+:BITS] <= in_data[LOW+:BITS];
        end
      end
    end

    assign out_bits[LOW+:BITS] = entry[read_copy[group]][LOW+:BITS];
  end

  assign out_data = payload_t'(out_bits);
endmodule
