// ============================================================================
// lul_clock_gate_open.sv : clock gate held open for the proofs
// ============================================================================

// Stands in for lul_clock_gate in the formal harnesses. Every gated register
// keeps its hold multiplexer, so an open gate leaves its behaviour unchanged
// and the enable works as a clock enable.
module lul_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  assign clk_o = clk_i;

endmodule
