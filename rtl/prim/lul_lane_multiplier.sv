// ============================================================================
// lul_lane_multiplier.sv : signed product of one MAC lane
// ============================================================================

module lul_lane_multiplier #(
    parameter int unsigned WeightWidth     = 8,
    parameter int unsigned ActivationWidth = 10
) (
    input  logic signed [                WeightWidth-1:0] weight_i,
    input  logic signed [            ActivationWidth-1:0] activation_i,
    output logic signed [WeightWidth+ActivationWidth-1:0] product_o
);

  assign product_o = weight_i * activation_i;

endmodule
