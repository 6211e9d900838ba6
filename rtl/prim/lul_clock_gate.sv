// ============================================================================
// lul_clock_gate.sv : latch-based clock gate
// ============================================================================

module lul_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  logic enable_q;

  // The enable latch is the one intended latch of the design. It is open while
  // clk_i is low, so the enable cannot change while clk_o is high.
  always_latch begin
    if (!clk_i) enable_q = enable_i || test_enable_i;
  end

  assign clk_o = clk_i && enable_q;

endmodule
