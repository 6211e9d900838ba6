// ============================================================================
// lul_gls_x_check.sv : control outputs known after reset
// ============================================================================

// The check starts once the block has left reset, two cycles after rst_ni
// rises, and runs at every falling edge until the end of the test. The
// summary line is read by the make target, which fails without it.
module lul_gls_x_check
  import lul_pkg::*;
(
    lul_tb_if vif
);

  localparam int ResetTail = 2;
  localparam int MinCycles = 500;

  bit     unknown_at_start = 1'b0;
  bit     reset_seen       = 1'b0;
  int     tail             = -1;
  longint checked          = 0;
  longint unknowns         = 0;
  longint words            = 0;
  longint first_word       = -1;

  function automatic void flag(string port);
    unknowns++;
    if (unknowns <= 10) $error("X CHECK %s unknown %0d cycles after reset", port, checked);
  endfunction

  // the netlist has not been reset yet
  initial begin
    #0.5;
    unknown_at_start = $isunknown({vif.decision_valid, vif.sda_oe, vif.alarm});
  end

  always @(negedge vif.clk) begin
    if (vif.rst_n !== 1'b1) begin
      reset_seen = 1'b1;
      tail       = ResetTail;
    end else if (reset_seen && tail > 0) tail--;
    else if (reset_seen && tail == 0) begin
      checked++;
      if ($isunknown(vif.decision_valid)) flag("decision_valid_o");
      if ($isunknown(vif.sda_oe)) flag("sda_oe_o");
      if ($isunknown(vif.alarm)) flag("alarm_o");
      if (vif.decision_valid === 1'b1) begin
        if ($isunknown(vif.decision)) flag("decision_o");
        if (vif.decision_ready === 1'b1) begin
          words++;
          if (first_word < 0) first_word = checked;
        end
      end
    end
  end

  final begin
    if (checked >= MinCycles && words > 0 && unknowns == 0)
      $display("X CHECK PASSED: %0d cycles after reset, %0d words, the first after %0d cycles, %s",
               checked, words, first_word,
               unknown_at_start ? "outputs unknown before reset" : "outputs known before reset");
    else
      $display("X CHECK FAILED: %0d cycles after reset, %0d words, %0d unknown values", checked,
               words, unknowns);
  end

endmodule

bind tb_top lul_gls_x_check u_gls_x_check (.vif(vif));
