// ============================================================================
// lul_tmr_reg.sv : triplicated register with majority vote
// ============================================================================

module lul_tmr_reg #(
    parameter type T = logic,
    parameter T ResetValue = '0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic enable_i,
    input  logic refresh_i,
    input  T     d_i,
    output T     q_o
);

  localparam int unsigned Width = $bits(T);

  // Keep the three copies apart so synthesis does not merge them into one.
  (* keep *) logic [2:0][Width-1:0] copy_q;
  logic [Width-1:0] voted;

  // ==========================================================================
  // Vote
  // ==========================================================================

  assign voted = (copy_q[0] & copy_q[1]) | (copy_q[0] & copy_q[2]) | (copy_q[1] & copy_q[2]);
  assign q_o   = T'(voted);

  // ==========================================================================
  // Copies
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= {3{Width'(ResetValue)}};
    end else if (enable_i) begin
      copy_q <= {3{Width'(d_i)}};
    end else if (refresh_i) begin
      copy_q <= {3{voted}};
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The disable condition reads the asynchronous reset as data, which is
  // harmless in simulation-only code.
  /* verilator lint_off SYNCASYNCNET */
  a_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      enable_i || refresh_i
  ) |-> (copy_q[0] == copy_q[1]) && (copy_q[1] == copy_q[2]))
  else $error("lul_tmr_reg: copies differ after a load");

  // a load wins over a refresh of the same cycle
  a_load_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && enable_i |=> q_o === $past(d_i))
  else $error("lul_tmr_reg: a load was not stored in %m");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
