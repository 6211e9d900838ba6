// ============================================================================
// lul_tmr_reg_sva.sv : vote and refresh checks of the TMR register
// ============================================================================

module lul_tmr_reg_sva #(
    parameter type T = logic,
    parameter T ResetValue = '0
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      enable_i,
    input logic                      refresh_i,
    input T                          d_i,
    input T                          q_o,
    input logic [2:0][$bits(T)-1:0]  copy_q
);

  localparam int unsigned Width = $bits(T);

  logic [Width-1:0] reference_q;
  logic [Width-1:0] spread;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reference_q <= Width'(ResetValue);
    else if (enable_i) reference_q <= Width'(d_i);
  end

  // bits in which two or more copies differ from the reference
  assign spread = ((copy_q[0] ^ reference_q) & (copy_q[1] ^ reference_q)) |
                  ((copy_q[0] ^ reference_q) & (copy_q[2] ^ reference_q)) |
                  ((copy_q[1] ^ reference_q) & (copy_q[2] ^ reference_q));

  // reset read as data in the disable condition, simulation only
  /* verilator lint_off SYNCASYNCNET */
  p_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spread == '0 |-> Width'(q_o) == reference_q)
  else $error("lul_tmr_reg_sva: one upset copy per bit changed the output in %m");

  p_refresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i || refresh_i |=> copy_q[0] == reference_q && copy_q[1] == reference_q &&
                                copy_q[2] == reference_q)
  else $error("lul_tmr_reg_sva: a load or refresh left a copy apart in %m");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lul_tmr_reg lul_tmr_reg_sva #(
    .T         (T),
    .ResetValue(ResetValue)
) u_tmr_reg_sva (
    .*
);
