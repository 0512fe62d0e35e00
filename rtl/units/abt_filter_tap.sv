// One texel of a pass times its weight, exactly, in four channel products. An
// R32F texel spreads its significand over the R and G fields, so its two
// products are merged into R. A border colour tap scales its products by the
// channel's UNORM denominator with a shift and a subtract.
module abt_filter_tap
  import abt_pkg::*;
  import abt_filter_pkg::*;
(
    input  logic                                             clk,
    input  logic        [TAP_ENABLES-1:0]                    enable,
    input  logic        [   WEIGHT_W-1:0]                    weight,
    input  texel_term_t [   CHANNELS-1:0]                    term,
    input  logic                                             merge,
    input  logic        [   CHANNELS-1:0][SCALE_SHIFT_W-1:0] scale_shift,
    output product_t    [   CHANNELS-1:0]                    product
);

  logic [CHANNELS-1:0][PRODUCT_W-1:0] raw;
  texel_term_t [CHANNELS-1:0] raw_term;
  logic raw_merge;
  logic [CHANNELS-1:0][SCALE_SHIFT_W-1:0] raw_scale;

  // Multiply
  always_ff @(posedge clk) begin
    if (enable[0]) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        raw[channel] <= PRODUCT_W'(weight * term[channel].significand);
      end
      raw_term  <= term;
      raw_merge <= merge;
      raw_scale <= scale_shift;
    end
  end

  // Merge, scale and shift amount
  always_ff @(posedge clk) begin
    if (enable[1]) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        product[channel].sign  <= raw_term[channel].sign;
        product[channel].shift <= SHIFT_W'(raw_term[channel].exponent) + SHIFT_W'(ACC_LSB_EXP);
        if (raw_scale[channel] == '0) begin
          product[channel].magnitude <= MAG_W'(raw[channel]);
        end else begin
          product[channel].magnitude <= (MAG_W'(raw[channel]) << raw_scale[channel])
              - MAG_W'(raw[channel]);
        end
      end
      if (raw_merge) begin
        product[0].magnitude <= (MAG_W'(raw[0]) << R32F_SPLIT) + MAG_W'(raw[1]);
        product[0].shift <= SHIFT_W'(raw_term[1].exponent) + SHIFT_W'(ACC_LSB_EXP);
        product[1].magnitude <= '0;
      end
    end
  end

endmodule
