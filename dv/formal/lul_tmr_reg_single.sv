// ============================================================================
// lul_tmr_reg_single.sv : TMR register as one plain register
// ============================================================================

// Stands in for lul_tmr_reg in the unit proofs, which inject no upsets. The
// TMR proof shows that without upsets the voted output equals this register.
// The copy clocks are taken and left unread, as the gates are.
module lul_tmr_reg #(
    parameter type T = logic,
    parameter T ResetValue = '0,
    parameter bit CopyClocks = 1'b0
) (
    input  logic       clk_i,
    input  logic [2:0] copy_clk_i = '0,
    input  logic       rst_ni,
    input  logic       enable_i,
    input  logic       refresh_i,
    input  T           d_i,
    output T           q_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) q_o <= ResetValue;
    else if (enable_i) q_o <= d_i;
  end

endmodule
