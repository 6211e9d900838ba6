// ============================================================================
// lul_endcap.sv : endcap build of the engine
// ============================================================================

module lul_endcap
  import lul_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       bunch_reset_i,
  input  logic          [Layers-1:0] layer_valid_i,
  input  lul_hit_t      [Layers-1:0] layer_hit_i,
  output logic                       decision_valid_o,
  input  logic                       decision_ready_i,
  output lul_decision_t              decision_o,
  input  logic                       scl_i,
  input  logic                       sda_i,
  output logic                       sda_oe_o,
  input  logic          [2:0]        i2c_address_sel_i,
  output logic                       alarm_o
);

  lul_top #(
    .Cfg(LulCfgEndcap)
  ) u_top (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .bunch_reset_i    (bunch_reset_i),
    .layer_valid_i    (layer_valid_i),
    .layer_hit_i      (layer_hit_i),
    .decision_valid_o (decision_valid_o),
    .decision_ready_i (decision_ready_i),
    .decision_o       (decision_o),
    .scl_i            (scl_i),
    .sda_i            (sda_i),
    .sda_oe_o         (sda_oe_o),
    .i2c_address_sel_i(i2c_address_sel_i),
    .alarm_o          (alarm_o)
  );

endmodule
