// ============================================================================
// lul_tmr_reg.sv : triplicated register with majority vote
// ============================================================================

module lul_tmr_reg #(
    parameter type T = logic,
    parameter T ResetValue = '0,
    parameter bit CopyClocks = 1'b0
) (
    input  logic       clk_i,
    // one clock per copy, read with CopyClocks only and left open otherwise
    // verilator lint_off UNUSEDSIGNAL
    input  logic [2:0] copy_clk_i = '0,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       rst_ni,
    input  logic       enable_i,
    input  logic       refresh_i,
    input  T           d_i,
    output T           q_o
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

  // Each copy has its own clock gate and keeps its hold multiplexer, so an
  // extra edge from an upset gate latch reloads that copy with its own value.
  // The gates also open during reset, because a reset held from power-up gives
  // a simulator no falling edge and the copies would then see no edge at all.
  // With CopyClocks each gate takes the clock of its own copy, which a unit
  // may gate ahead of it, one gate per copy.
  logic       copy_enable;
  logic [2:0] copy_clk;

  assign copy_enable = enable_i || refresh_i || !rst_ni;

  for (genvar copy = 0; copy < 3; copy++) begin : g_copy
    logic gate_clk;

    if (CopyClocks) begin : g_own_clock
      assign gate_clk = copy_clk_i[copy];
    end else begin : g_free_clock
      assign gate_clk = clk_i;
    end

    lul_clock_gate u_clock_gate (
        .clk_i        (gate_clk),
        .enable_i     (copy_enable),
        .test_enable_i(1'b0),
        .clk_o        (copy_clk[copy])
    );

    always_ff @(posedge copy_clk[copy] or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_q[copy] <= Width'(ResetValue);
      end else if (enable_i) begin
        copy_q[copy] <= Width'(d_i);
      end else if (refresh_i) begin
        copy_q[copy] <= voted;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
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
  // verilator coverage_on

endmodule
