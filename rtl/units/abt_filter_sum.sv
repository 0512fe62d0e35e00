// Exact sum of one lane and channel over a quad. The five products of a pass
// (four taps and the border colour) are aligned to the accumulator LSB, with
// the bits of small R32F products below it dropped, added, and added to the
// running sum. The pass marked last hands the total over and clears the sum.
module abt_filter_sum
  import abt_pkg::*;
  import abt_filter_pkg::*;
#(
    parameter int unsigned TERMS = SUM_TERMS
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [SUM_ENABLES-1:0] enable,
    input  logic                          valid,
    input  product_t                      product      [TERMS],
    input  special_t                      special,
    input  logic                          last,
    output logic signed [      ACC_W-1:0] total,
    output special_t                      total_special
);

  logic signed [ACC_W-1:0] aligned[TERMS];
  special_t aligned_special;
  logic aligned_valid;
  logic aligned_last;

  logic signed [ACC_W-1:0] pass_sum;
  special_t pass_special;
  logic pass_valid;
  logic pass_last;

  logic signed [ACC_W-1:0] acc;
  special_t acc_special;
  logic signed [ACC_W-1:0] acc_next;
  special_t special_next;

  // Align; a negative shift truncates the magnitude before the sign is applied
  always_ff @(posedge clk) begin
    for (int term = 0; term < TERMS; term++) begin
      logic [ACC_W-1:0] magnitude;
      if (product[term].shift < 0) begin
        magnitude = ACC_W'(product[term].magnitude >> (-int'(product[term].shift)));
      end else begin
        magnitude = ACC_W'(product[term].magnitude) << product[term].shift;
      end
      if (enable[term]) begin
        aligned[term] <= product[term].sign ? -$signed(magnitude) : $signed(magnitude);
      end
    end
    if (enable[TERMS-1]) begin
      aligned_special <= special;
    end
  end

  // Pass marks are reset, so the sum never takes a pass that was not sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aligned_valid <= 1'b0;
      aligned_last <= 1'b0;
      pass_valid <= 1'b0;
      pass_last <= 1'b0;
    end else if (enable[TERMS]) begin
      aligned_valid <= valid;
      aligned_last <= valid && last;
      pass_valid <= aligned_valid;
      pass_last <= aligned_last;
    end
  end

  // Pass sum
  always_ff @(posedge clk) begin
    if (enable[TERMS+1]) begin
      logic signed [ACC_W-1:0] sum;
      sum = '0;
      for (int term = 0; term < TERMS; term++) begin
        sum = sum + aligned[term];
      end
      pass_sum <= sum;
      pass_special <= aligned_special;
    end
  end

  // Quad sum
  assign acc_next = acc + pass_sum;
  assign special_next = acc_special | pass_special;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc <= '0;
      acc_special <= '0;
    end else if (enable[TERMS+2] && pass_valid) begin
      acc <= pass_last ? '0 : acc_next;
      acc_special <= pass_last ? '0 : special_next;
    end
  end

  always_ff @(posedge clk) begin
    if (enable[TERMS+3] && pass_last) begin
      total <= acc_next;
      total_special <= special_next;
    end
  end

endmodule
