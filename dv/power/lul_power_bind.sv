// ============================================================================
// lul_power_bind.sv : window monitor in the top-level testbench
// ============================================================================

bind tb_top lul_power_window u_power_window (
    .clk           (clk),
    .decision_valid(vif.decision_valid),
    .decision_ready(vif.decision_ready),
    .layer_valid   (vif.layer_valid),
    .scl           (vif.scl)
);
