// ============================================================================
// lul_reset_sync.sv : voted reset synchronizer, three chains
// ============================================================================

module lul_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned Chains = 3;

  logic [Chains-1:0] chain_released;

  // ==========================================================================
  // Chains
  // ==========================================================================

  for (genvar i = 0; i < Chains; i++) begin : g_chain
    // Keep the chains apart so synthesis does not merge the equal flops.
    (* keep *) logic [1:0] chain_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chain_q <= '0;
      end else begin
        chain_q <= {chain_q[0], 1'b1};
      end
    end

    assign chain_released[i] = chain_q[1];
  end

  // ==========================================================================
  // Majority
  // ==========================================================================

  assign rst_no = (chain_released[0] && chain_released[1])
               || (chain_released[0] && chain_released[2])
               || (chain_released[1] && chain_released[2]);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  // The property reads the asynchronous reset as data, which is harmless in
  // simulation-only code.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_held :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("lul_reset_sync: internal reset released during reset");
  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
