// ============================================================================
// lul_booth_digits.sv : radix-4 Booth digits of a signed word
// ============================================================================

module lul_booth_digits #(
    parameter int unsigned Width  = 10,
    parameter int unsigned Digits = Width / 2
) (
    input  logic signed [ Width-1:0]      value_i,
    // each digit {negative, one, two}
    output logic        [Digits-1:0][2:0] digits_o
);

  logic [Width:0] bits;

  assign bits = {value_i, 1'b0};

  always_comb begin
    for (int unsigned j = 0; j < Digits; j++) begin
      digits_o[j] = {
        bits[2*j+2], bits[2*j+1] ^ bits[2*j], (bits[2*j+:3] == 3'b100) || (bits[2*j+:3] == 3'b011)
      };
    end
  end

endmodule
