// log2 of an FP32 magnitude in Q8.8 from the mantissa table; zero, denormal and NaN give the most negative value
module abt_lod_log2
  import abt_pkg::*;
  import abt_lod_tables_pkg::*;
(
    // The sign is not read: the log is of the magnitude
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [FP32_W-1:0] value,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [ LOG_W-1:0] log
);
  localparam int unsigned EXP_BIAS = 127;
  localparam logic [7:0] EXP_MAX = 8'hFF;
  localparam logic signed [LOG_W-1:0] LOG_MAX = 16'sh7FFF;

  logic        [                 7:0] exponent;
  logic signed [           LOG_W-1:0] exponent_part;
  logic        [LOG_MANT_INDEX_W-1:0] index;

  assign exponent = value[30:23];
  assign index = value[22:22-LOG_MANT_INDEX_W+1];
  assign exponent_part = $signed(
      {exponent, {LOD_FRAC_W{1'b0}}}
  ) - $signed(
      LOG_W'(EXP_BIAS << LOD_FRAC_W)
  );

  always_comb begin
    if (exponent == '0) begin
      log = LOG_NEG_INF;
    end else if (exponent == EXP_MAX) begin
      log = (value[22:0] != '0) ? LOG_NEG_INF : LOG_MAX;
    end else begin
      log = exponent_part + $signed({{(LOG_W - LOD_FRAC_W) {1'b0}}, LOG2_MANT[index]});
    end
  end
endmodule
