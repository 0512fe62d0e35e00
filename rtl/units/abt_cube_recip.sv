// Reciprocal of a positive FP32 value: a seed from the table and two Newton-Raphson steps
// in FP32 on the mantissa x in [1, 2), then the exponent. Ten register stages from the
// input to the last product; the result is formed after them without a register.
// A zero, infinite or NaN input gives zero.
module abt_cube_recip
  import abt_pkg::*;
  import abt_cube_tables_pkg::*;
#(
    localparam int unsigned ENABLES = 6
) (
    input  logic               clk,
    input  logic [ENABLES-1:0] enable,
    // The sign is not read: the input is a magnitude
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ FP32_W-1:0] value,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ FP32_W-1:0] recip
);
  localparam int unsigned EXP_W = 8;
  localparam int unsigned EXP_BIAS = 127;
  localparam logic [EXP_W-1:0] EXP_MAX = 8'hFF;
  localparam int unsigned FIXED_W = 25;
  localparam int unsigned X_DELAY = 5;
  localparam int unsigned SEED_DELAY = 3;
  localparam int unsigned STEP_DELAY = 3;
  localparam int unsigned EXP_DELAY = 10;

  // 2.0 - t, exact to FP32 rounding for t in [0.5, 2), which holds because x * y is
  // within 2^-8 of one for every seed and step
  function automatic logic [FP32_W-1:0] two_minus(input logic [FP32_W-2:0] product);
    logic [FIXED_W-1:0] scaled;
    logic [FIXED_W-1:0] difference;
    logic [       22:0] halved;
    scaled = (product[30:23] == 8'(EXP_BIAS)) ? {{1'b1, product[22:0]}, 1'b0} : {1'b0, 1'b1, product[22:0]};
    difference = FIXED_W'(1 << FIXED_W) - scaled;
    if (difference[FIXED_W-1]) begin
      halved = 23'(difference[FIXED_W-1:1] + 24'(difference[0] && difference[1]));
      two_minus = {1'b0, 8'(EXP_BIAS), halved};
    end else begin
      two_minus = {1'b0, 8'(EXP_BIAS - 1), difference[22:0]};
    end
  endfunction

  logic                    usable;
  logic [      FP32_W-1:0] mantissa;
  logic [      FP32_W-1:0] seed;
  logic [RECIP_SEED_W-2:0] seed_fraction;

  assign usable = (value[30:23] != '0) && (value[30:23] != EXP_MAX);
  assign mantissa = {1'b0, 8'(EXP_BIAS), value[22:0]};
  // Every seed is in (1/2, 1), so its leading one is the hidden bit
  assign seed_fraction = RECIP_SEED[value[22:22-RECIP_INDEX_W+1]][RECIP_SEED_W-2:0];
  assign seed = {1'b0, 8'(EXP_BIAS - 1), seed_fraction, {(24 - RECIP_SEED_W) {1'b0}}};

  // Delay lines
  logic [FP32_W-1:0] x_delay     [   X_DELAY];
  logic [FP32_W-1:0] seed_delay  [SEED_DELAY];
  logic [FP32_W-1:0] step_delay  [STEP_DELAY];
  logic [ EXP_W-1:0] exp_delay   [ EXP_DELAY];
  logic              usable_delay[ EXP_DELAY];

  // First step: y1 = y0 * (2 - x * y0)
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FP32_W-1:0] product0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FP32_W-2:0] product0_q;
  logic [FP32_W-1:0] factor0_q;
  logic [FP32_W-1:0] step1;
  logic [FP32_W-1:0] step1_q;

  abt_fp32_mul u_product0 (
      .clk(clk),
      .enable(enable[0]),
      .a(mantissa),
      .b(seed),
      .product(product0)
  );

  abt_fp32_mul u_step1 (
      .clk(clk),
      .enable(enable[1]),
      .a(seed_delay[SEED_DELAY-1]),
      .b(factor0_q),
      .product(step1)
  );

  // Second step: y2 = y1 * (2 - x * y1)
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FP32_W-1:0] product1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FP32_W-2:0] product1_q;
  logic [FP32_W-1:0] factor1_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FP32_W-1:0] step2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FP32_W-2:0] step2_q;

  abt_fp32_mul u_product1 (
      .clk(clk),
      .enable(enable[2]),
      .a(x_delay[X_DELAY-1]),
      .b(step1_q),
      .product(product1)
  );

  abt_fp32_mul u_step2 (
      .clk(clk),
      .enable(enable[3]),
      .a(step_delay[STEP_DELAY-1]),
      .b(factor1_q),
      .product(step2)
  );

  always_ff @(posedge clk) begin
    if (enable[4]) begin
      x_delay[0] <= mantissa;
      seed_delay[0] <= seed;
      exp_delay[0] <= value[30:23];
      usable_delay[0] <= usable;
      for (int stage = 1; stage < X_DELAY; stage++) begin
        x_delay[stage] <= x_delay[stage-1];
      end
      for (int stage = 1; stage < SEED_DELAY; stage++) begin
        seed_delay[stage] <= seed_delay[stage-1];
      end
      for (int stage = 1; stage < EXP_DELAY; stage++) begin
        exp_delay[stage] <= exp_delay[stage-1];
        usable_delay[stage] <= usable_delay[stage-1];
      end
    end
    if (enable[5]) begin
      product0_q <= product0[FP32_W-2:0];
      factor0_q <= two_minus(product0_q);
      step1_q <= step1;
      step_delay[0] <= step1_q;
      for (int stage = 1; stage < STEP_DELAY; stage++) begin
        step_delay[stage] <= step_delay[stage-1];
      end
      product1_q <= product1[FP32_W-2:0];
      factor1_q <= two_minus(product1_q);
      step2_q <= step2[FP32_W-2:0];
    end
  end

  // Scale by 2^-E; a result below the normal range is flushed. Every product here is
  // positive, so the sign bits are not kept.
  logic signed [EXP_W+1:0] recip_exp;

  assign recip_exp = $signed(
      {2'b00, step2_q[30:23]}
  ) - $signed(
      {2'b00, exp_delay[EXP_DELAY-1]}
  ) + $signed(
      10'(EXP_BIAS)
  );

  always_comb begin
    if (!usable_delay[EXP_DELAY-1] || recip_exp <= 10'sd0) begin
      recip = '0;
    end else begin
      recip = {1'b0, recip_exp[EXP_W-1:0], step2_q[22:0]};
    end
  end
endmodule
