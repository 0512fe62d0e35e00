// Picks one set bit of a request vector, lowest first or round-robin after the last grant
module abt_miss_pick #(
    parameter int unsigned WIDTH = 128,
    parameter bit ROTATE = 1'b1,
    localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  WIDTH-1:0] request,
    input  logic               take,
    output logic               found,
    output logic [INDEX_W-1:0] index
);
  logic [  WIDTH-1:0] above_mask;
  logic [  WIDTH-1:0] above;
  logic [INDEX_W-1:0] first_any;
  logic [INDEX_W-1:0] first_above;
  logic               found_above;

  // Bits at or above the pointer win over the wrap-around
  always_comb begin
    first_any   = '0;
    first_above = '0;
    found_above = 1'b0;
    for (int bit_index = WIDTH - 1; bit_index >= 0; bit_index--) begin
      if (request[bit_index]) begin
        first_any = INDEX_W'(bit_index);
      end
      if (above[bit_index]) begin
        first_above = INDEX_W'(bit_index);
        found_above = 1'b1;
      end
    end
  end

  assign found = |request;
  assign above = request & above_mask;
  assign index = found_above ? first_above : first_any;

  if (ROTATE) begin : g_rotate
    logic [INDEX_W-1:0] pointer_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pointer_q <= '0;
      end else if (take && found) begin
        pointer_q <= (index == INDEX_W'(WIDTH - 1)) ? '0 : index + 1'b1;
      end
    end

    always_comb begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        above_mask[bit_index] = (INDEX_W'(bit_index) >= pointer_q);
      end
    end
  end else begin : g_fixed
    assign above_mask = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    // Lowest-first picking keeps no state
    logic unused_inputs;
    assign unused_inputs = clk ^ rst_n ^ take;
    /* verilator lint_on UNUSEDSIGNAL */
  end
endmodule
