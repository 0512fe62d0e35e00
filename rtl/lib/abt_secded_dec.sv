// Hsiao (72,64) SECDED decoder; corrects one bit and flags two
module abt_secded_dec (
    input  logic [71:0] code,
    output logic [63:0] data,
    output logic        single_error,
    output logic        double_error
);
  import abt_secded_pkg::*;

  logic [ 7:0] syndrome;
  logic [63:0] flip;

  always_comb begin
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      syndrome[bit_index] = ^(code[63:0] & CHECK_MASK[bit_index]) ^ code[64+bit_index];
    end

    for (int data_index = 0; data_index < 64; data_index++) begin
      flip[data_index] = (syndrome == DATA_COLUMN[data_index]);
    end
  end

  // Odd-weight syndromes are single errors, a check-bit error has weight one
  assign single_error = ^syndrome;
  assign double_error = (syndrome != 8'd0) && !(^syndrome);
  assign data = code[63:0] ^ flip;
endmodule
