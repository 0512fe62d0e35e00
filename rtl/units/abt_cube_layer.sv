// Array layer of one lane: floor(r + 0.5) clamped to the texture's layers, NaN and denormals as zero
module abt_cube_layer
  import abt_pkg::*;
(
    input  logic [ FP32_W-1:0] r,
    input  logic [LAYER_W-1:0] layers_m1,
    output logic [LAYER_W-1:0] layer
);
  localparam int unsigned EXP_BIAS = 127;
  localparam int unsigned TWICE_W = LAYER_W + 1;

  logic [        7:0] exponent;
  logic [       23:0] mantissa;
  logic [        4:0] shift;
  logic [TWICE_W-1:0] twice;
  logic [  TWICE_W:0] nearest;

  assign exponent = r[30:23];
  assign mantissa = {1'b1, r[22:0]};

  // Exponents 126 to 137 give r in [0.5, 2048)
  assign shift = 5'(8'd23 - (exponent - 8'(EXP_BIAS - 1)));
  assign twice = TWICE_W'(mantissa >> shift);
  assign nearest = ({1'b0, twice} + 1'b1) >> 1;

  always_comb begin
    if (r[31] || exponent < 8'(EXP_BIAS - 1)) begin
      layer = '0;
    end else if (exponent == 8'hFF && r[22:0] != '0) begin
      layer = '0;
    end else if (exponent >= 8'(EXP_BIAS + LAYER_W)) begin
      layer = layers_m1;
    end else if (nearest > {2'b00, layers_m1}) begin
      layer = layers_m1;
    end else begin
      layer = nearest[LAYER_W-1:0];
    end
  end
endmodule
