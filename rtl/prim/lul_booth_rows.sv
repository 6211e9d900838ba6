// ============================================================================
// lul_booth_rows.sv : radix-4 Booth rows of one MAC lane
// ============================================================================

module lul_booth_rows #(
    parameter int unsigned WeightWidth     = 8,
    parameter int unsigned ActivationWidth = 10,
    parameter int unsigned ProductWidth    = WeightWidth + ActivationWidth,
    parameter int unsigned Digits          = ActivationWidth / 2
) (
    input  logic signed [WeightWidth-1:0]                   weight_i,
    // digits of the activation, each {negative, one, two}
    input  logic        [     Digits-1:0][             2:0] digits_i,
    output logic        [       Digits:0][ProductWidth-1:0] rows_o
);

  localparam int unsigned RowWidth = WeightWidth + 2;  // twice the weight, negated

  typedef logic [ProductWidth-1:0] product_t;

  // The activation is the recoded operand. It is held for a whole step, so the digits stand still
  // and only the weight switches the rows. Each row carries its sign bit inverted, so every row is
  // non-negative and the rows add up to the product plus 2^(RowWidth-1+2j) for every digit j,
  // which the user takes back in a constant. The last row holds the +1 of the negated digits.
  logic     [RowWidth-1:0] weight_once;
  logic     [RowWidth-1:0] weight_twice;
  logic     [RowWidth-1:0] row;
  logic                    negative;
  logic                    one;
  logic                    two;
  product_t                negate;

  assign weight_once  = RowWidth'(weight_i);
  assign weight_twice = RowWidth'(weight_i) << 1;

  always_comb begin
    negate = '0;
    for (int unsigned j = 0; j < Digits; j++) begin
      {negative, one, two} = digits_i[j];
      row = ((weight_once & {RowWidth{one}}) | (weight_twice & {RowWidth{two}}))
          ^ {RowWidth{negative}};
      row[RowWidth-1] = !row[RowWidth-1];
      rows_o[j]       = product_t'(row) << (2 * j);
      negate[2*j]     = negative;
    end
    rows_o[Digits] = negate;
  end

endmodule
