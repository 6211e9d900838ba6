// ============================================================================
// lul_tb_if.sv : top-level testbench signals and fault hooks
// ============================================================================

interface lul_tb_if (
    input logic clk
);
  import lul_pkg::*;

  // ports of the block
  logic                              rst_n;
  logic                              bunch_reset;
  logic          [       Layers-1:0] layer_valid;
  lul_hit_t      [       Layers-1:0] layer_hit;
  logic                              decision_valid;
  logic                              decision_ready;
  lul_decision_t                     decision;
  logic                              scl;
  logic                              sda_low;
  logic                              sda;
  logic                              sda_oe;
  logic          [              2:0] address_sel;
  logic                              alarm;

  // parameter word upset, applied at the next falling edge
  logic                              inject_request;
  logic                              inject_bank;
  logic          [WordAddrWidth-1:0] inject_word;
  logic          [     CodeBits-1:0] inject_mask;

  // reset-synchronizer upset, held while requested
  logic                              upset_request;
  int                                upset_chain;
  int                                upset_stage;

endinterface
