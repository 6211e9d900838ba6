// ============================================================================
// tb_top.sv : top-level testbench of Lullaby-LSTM
// ============================================================================

module tb_top;
  import lul_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;
  import lul_tb_fault_tests_pkg::*;
  import lul_tb_control_tests_pkg::*;
  import lul_tb_campaign_pkg::*;
  import lul_tb_cover_tests_pkg::*;
  import lul_tb_review_tests_pkg::*;
  import lul_tb_upset_tests_pkg::*;
  import lul_tb_power_tests_pkg::*;
  import lul_tb_load_tests_pkg::*;

`ifdef LUL_ENDCAP
  localparam lul_cfg_t Cfg = LulCfgEndcap;
`else
  localparam lul_cfg_t Cfg = LulCfgBarrel;
`endif

  // 80 MHz
  logic clk = 1'b0;
  always #6.25 clk = !clk;

  lul_tb_if vif (.clk(clk));

  // Inputs are defined from time zero, and reset falls just after it, so a
  // block that starts from a random state sees an edge on its asynchronous
  // reset
  initial begin
    vif.rst_n          = 1'b1;
    vif.bunch_reset    = 1'b0;
    vif.layer_valid    = '0;
    vif.layer_hit      = '0;
    vif.decision_ready = 1'b0;
    vif.scl            = 1'b1;
    vif.sda_low        = 1'b0;
    vif.address_sel    = 3'(I2cAddressSel);
    vif.inject_request = 1'b0;
    vif.upset_request  = 1'b0;
    #1 vif.rst_n = 1'b0;
  end

  // open-drain SDA, the testbench and the target pull low
  assign vif.sda = !(vif.sda_low | vif.sda_oe);

`ifdef LUL_GATE_LEVEL
  // --------------------------------------------------------------------------
  // Synthesized netlist
  // --------------------------------------------------------------------------

  // The netlist keeps the ports of the build's wrapper. The fault hooks reach
  // inside lul_top by RTL names and are left out.
`ifdef LUL_ENDCAP
  lul_endcap dut (
`else
  lul_barrel dut (
`endif
      .clk_i            (clk),
      .rst_ni           (vif.rst_n),
      .bunch_reset_i    (vif.bunch_reset),
      .layer_valid_i    (vif.layer_valid),
      .layer_hit_i      (vif.layer_hit),
      .decision_valid_o (vif.decision_valid),
      .decision_ready_i (vif.decision_ready),
      .decision_o       (vif.decision),
      .scl_i            (vif.scl),
      .sda_i            (vif.sda),
      .sda_oe_o         (vif.sda_oe),
      .i2c_address_sel_i(vif.address_sel),
      .alarm_o          (vif.alarm)
  );
`else
  lul_top #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (vif.rst_n),
      .bunch_reset_i    (vif.bunch_reset),
      .layer_valid_i    (vif.layer_valid),
      .layer_hit_i      (vif.layer_hit),
      .decision_valid_o (vif.decision_valid),
      .decision_ready_i (vif.decision_ready),
      .decision_o       (vif.decision),
      .scl_i            (vif.scl),
      .sda_i            (vif.sda),
      .sda_oe_o         (vif.sda_oe),
      .i2c_address_sel_i(vif.address_sel),
      .alarm_o          (vif.alarm)
  );

  tb_faults u_faults (.vif(vif));

  // upsets of the campaign, sites compiled in from the generated table
  lul_upset_hook u_upset_hook (.clk(clk));

  lul_tb_cover #(.Copies(Cfg.copies)) u_cover (.vif(vif));

`endif

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  initial begin
    string   name;
    string   build;
    lul_env  env;
    lul_test test;

    if (!$value$plusargs("TEST=%s", name)) name = "single_road";
    lul_log::verbose = $test$plusargs("VERBOSE");
    env = new(vif, name, Cfg.copies);
    test = lul_test_factory::create(name, env);
    if (test == null) test = lul_fault_test_factory::create(name, env);
    if (test == null) test = lul_control_test_factory::create(name, env);
    if (test == null) test = lul_campaign_test_factory::create(name, env);
    if (test == null) test = lul_cover_test_factory::create(name, env);
    if (test == null) test = lul_review_test_factory::create(name, env);
    if (test == null) test = lul_upset_test_factory::create(name, env);
    if (test == null) test = lul_power_test_factory::create(name, env);
    if (test == null) test = lul_load_test_factory::create(name, env);
`ifdef LUL_GATE_LEVEL
`ifdef LUL_GLS
    if (test == null) test = lul_gls_tests_pkg::lul_gls_test_factory::create(name, env);
`endif
`endif
    if (test == null) begin
      $display("TEST %s FAILED: no such test", name);
      $fatal(1, "unknown test");
    end
    build = (Cfg.copies == 2) ? "barrel" : "end-cap";
    $display("TEST %s on the %s build", name, build);
    test.run();
    env.finish();
  end

endmodule
