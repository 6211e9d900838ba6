// ============================================================================
// tb_top.sv : top-level testbench of Lullaby-LSTM
// ============================================================================

module tb_top;
  import lul_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;
  import lul_tb_fault_tests_pkg::*;
  import lul_tb_control_tests_pkg::*;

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

  // --------------------------------------------------------------------------
  // Fault hooks
  // --------------------------------------------------------------------------

  // Flip bits of a stored parameter code word. The word is written from here,
  // as a deposit, and keeps the upset until the design writes it again.
  always @(negedge clk) begin
    if (vif.inject_request === 1'b1) begin
      dut.u_param_store.bank_q[vif.inject_bank][vif.inject_word] =
          dut.u_param_store.bank_q[vif.inject_bank][vif.inject_word] ^ vif.inject_mask;
    end
  end

  // Hold one reset-synchronizer flop at its reset value. The whole chain is
  // forced, to its settled value with one stage cleared, because a bit of a
  // variable cannot be forced on its own.
  bit       upset_active = 1'b0;
  bit [7:0] upset_value;
  always @(negedge clk) begin
    if (vif.upset_request === 1'b1 && !upset_active) begin
      upset_active = 1'b1;
      case (vif.upset_chain)
        0: begin
          upset_value = 8'(dut.u_reset_sync.g_chain[0].chain_q) & ~(8'h01 << vif.upset_stage);
          force dut.u_reset_sync.g_chain[0].chain_q = upset_value;
        end
        1: begin
          upset_value = 8'(dut.u_reset_sync.g_chain[1].chain_q) & ~(8'h01 << vif.upset_stage);
          force dut.u_reset_sync.g_chain[1].chain_q = upset_value;
        end
        default: begin
          upset_value = 8'(dut.u_reset_sync.g_chain[2].chain_q) & ~(8'h01 << vif.upset_stage);
          force dut.u_reset_sync.g_chain[2].chain_q = upset_value;
        end
      endcase
    end else if (vif.upset_request !== 1'b1 && upset_active) begin
      upset_active = 1'b0;
      release dut.u_reset_sync.g_chain[0].chain_q;
      release dut.u_reset_sync.g_chain[1].chain_q;
      release dut.u_reset_sync.g_chain[2].chain_q;
    end
  end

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
