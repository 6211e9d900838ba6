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

  // directed upsets, four channels served by tb_faults at falling edges
  logic                              fault_request[4];
  int                                fault_target [4];
  int                                fault_mode   [4];
  int                                fault_copy   [4];
  int                                fault_index  [4];
  int                                fault_bit    [4];
  int                                fault_bit2   [4];
  int                                fault_pass   [4];
  int                                fault_head   [4];
  int                                fault_unit   [4];
  int                                fault_delay  [4];
  longint                            fault_value  [4];
  int                                fault_count  [4];

  // views of the design for the timing of upsets
  longint                            hook_cycle;
  logic                              tmr_differ;
  int                                refresh_phase;
  int                                watch_bank;
  int                                watch_word;
  longint                            watch_change;
  logic          [             1023:0] config_view;
  lul_road_t                         road_entry;
  longint                            road_entry_change;
  int                                gate_edges;
  longint                            head_write   [2];
  logic          [               17:0] slot_road    [2];
  longint                            threshold_change;
  longint                            head_load    [2][2];
  logic          [               17:0] head_load_road [2][2];

endinterface
