// ============================================================================
// lul_clock_gate.sv : clock gate on the SG13G2 gate cell
// ============================================================================

module lul_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  // The cell ORs its test input into the enable ahead of its latch, as the
  // latch of the source does.
  sg13g2_slgcp_1 u_cell (
      .CLK (clk_i),
      .GATE(enable_i),
      .SCE (test_enable_i),
      .GCLK(clk_o)
  );

endmodule
