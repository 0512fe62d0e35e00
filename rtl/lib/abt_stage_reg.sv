// Pipeline register for a wide payload, loaded in groups of bits, each group on
// its own copy of the stage enable
module abt_stage_reg #(
    parameter type payload_t = logic,
    parameter int unsigned GROUP_W = 256,
    parameter int unsigned GROUPS = ($bits(payload_t) + GROUP_W - 1) / GROUP_W
) (
    input  logic                  clk,
    input  logic     [GROUPS-1:0] enable,
    input  payload_t              d,
    output payload_t              q
);
  localparam int unsigned WIDTH = $bits(payload_t);

  logic [WIDTH-1:0] bits_d;
  logic [WIDTH-1:0] bits_q;

  assign bits_d = WIDTH'(d);

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int unsigned LOW = group * GROUP_W;
    localparam int unsigned BITS = (WIDTH - LOW < GROUP_W) ? WIDTH - LOW : GROUP_W;

    always_ff @(posedge clk) begin
      if (enable[group]) begin
        bits_q[LOW+:BITS] <= bits_d[LOW+:BITS];
      end
    end
  end

  assign q = payload_t'(bits_q);
endmodule
