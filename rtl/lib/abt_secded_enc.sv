// Hsiao (72,64) SECDED check-bit generator
module abt_secded_enc (
    input  logic [63:0] data,
    output logic [71:0] code
);
  import abt_secded_pkg::*;

  logic [7:0] check;

  always_comb begin
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      check[bit_index] = ^(data & CHECK_MASK[bit_index]);
    end
  end

  assign code = {check, data};
endmodule
