// ============================================================================
// lul_tb_cover.sv : cover points of the top-level testbench
// ============================================================================

// internal views used where no port shows the event
`define LUL_COVER_DUT      tb_top.dut
`define LUL_COVER_STATUS   `LUL_COVER_DUT.status
`define LUL_COVER_BUSY     `LUL_COVER_DUT.slot_busy
`define LUL_COVER_ISSUE    `LUL_COVER_DUT.issue
`define LUL_COVER_VERDICT  `LUL_COVER_DUT.verdict
`define LUL_COVER_RETIRE   `LUL_COVER_DUT.retire
`define LUL_COVER_READY    `LUL_COVER_DUT.retire_ready
`define LUL_COVER_CAND     `LUL_COVER_DUT.cand_write
`define LUL_COVER_RESULTS  `LUL_COVER_DUT.results
`define LUL_COVER_RELOAD   `LUL_COVER_DUT.reload
`define LUL_COVER_REG_RSP  `LUL_COVER_DUT.reg_rsp
`define LUL_COVER_WRAP     `LUL_COVER_DUT.u_ingest.counter_last
`define LUL_COVER_RESET_N  `LUL_COVER_DUT.rst_n

module lul_tb_cover #(
    parameter int unsigned Copies = 2
) (
    lul_tb_if vif
);
  import lul_pkg::*;

  // ==========================================================================
  // Points
  // ==========================================================================

  typedef enum int {
    CpSharedHit,
    CpThirdPassUpset,
    CpReloadMidRoad,
    CpPoolOverflow,
    CpCellSaturated,
    CpThirdPassBesideIssue,
    CpRetireHeld,
    CpPortStall,
    CpFlagCorrected,
    CpFlagUncorrectable,
    CpFlagParamError,
    CpFlagInputError,
    CpFlagLoss,
    CpFlagConfigError,
    CpFlagBank,
    CpFlagDecision,
    CpDropLate,
    CpDropOrder,
    CpDropOverflow,
    CpDropDiscard,
    CpDropFlush,
    CpDropFifoEcc,
    CpDropLapped,
    CpDropCandOverflow,
    CpDropEventParity,
    CpBunchResetAtWrap,
    CpBunchResetAwayFromWrap,
    CpRefusedWrite,
    CpRefusedShadowBank,
    CpCount
  } point_e;

  localparam string Names[CpCount] = '{
    "shared_hit",
    "third_pass_upset",
    "reload_mid_road",
    "pool_overflow",
    "cell_saturated",
    "third_pass_beside_issue",
    "retire_held",
    "port_stall",
    "flag_corrected",
    "flag_uncorrectable",
    "flag_param_error",
    "flag_input_error",
    "flag_loss",
    "flag_config_error",
    "flag_bank",
    "flag_decision",
    "drop_late",
    "drop_order",
    "drop_overflow",
    "drop_discard",
    "drop_flush",
    "drop_fifo_ecc",
    "drop_lapped",
    "drop_cand_overflow",
    "drop_event_parity",
    "bunch_reset_at_wrap",
    "bunch_reset_away_from_wrap",
    "refused_write",
    "refused_shadow_bank"
  };

  // ==========================================================================
  // Covergroup and own counts
  // ==========================================================================

  // One simulator samples covergroups but reports no coverage of them, so every
  // sample is also counted here and written to the log at the end.
  int unsigned hits[CpCount];
  point_e      point;

  covergroup cg_points;
    option.per_instance = 1;
    coverpoint point {
      bins corner_shared_hit         = {CpSharedHit};
      bins corner_third_pass_upset   = {CpThirdPassUpset};
      bins corner_reload_mid_road    = {CpReloadMidRoad};
      bins corner_pool_overflow      = {CpPoolOverflow};
      bins corner_cell_saturated     = {CpCellSaturated};
      bins slots_third_beside_issue  = {CpThirdPassBesideIssue};
      bins slots_retire_held         = {CpRetireHeld};
      bins port_stall                = {CpPortStall};
      bins flag_corrected            = {CpFlagCorrected};
      bins flag_uncorrectable        = {CpFlagUncorrectable};
      bins flag_param_error          = {CpFlagParamError};
      bins flag_input_error          = {CpFlagInputError};
      bins flag_loss                 = {CpFlagLoss};
      bins flag_config_error         = {CpFlagConfigError};
      bins flag_bank                 = {CpFlagBank};
      bins flag_decision             = {CpFlagDecision};
      bins drop_late                 = {CpDropLate};
      bins drop_order                = {CpDropOrder};
      bins drop_overflow             = {CpDropOverflow};
      bins drop_discard              = {CpDropDiscard};
      bins drop_flush                = {CpDropFlush};
      bins drop_fifo_ecc             = {CpDropFifoEcc};
      bins drop_lapped               = {CpDropLapped};
      bins drop_cand_overflow        = {CpDropCandOverflow};
      bins drop_event_parity         = {CpDropEventParity};
      bins bunch_reset_at_wrap       = {CpBunchResetAtWrap};
      bins bunch_reset_away          = {CpBunchResetAwayFromWrap};
      bins refused_write             = {CpRefusedWrite};
      bins refused_shadow_bank       = {CpRefusedShadowBank};
    }
  endgroup

  cg_points points = new();

  function automatic void note(point_e which, bit condition);
    if (!condition) return;
    hits[which]++;
    point = which;
    points.sample();
  endfunction

  // ==========================================================================
  // Tracking
  // ==========================================================================

  lul_header_t       header;
  logic [11:0]       event_crossing;
  logic [Layers-1:0] event_mask;
  bit                event_open;
  bit   [Slots-1:0]  third_active;
  longint            faults_seen;

  function automatic longint fault_total();
    longint total = 0;
    foreach (vif.fault_count[ch]) total += vif.fault_count[ch];
    return total;
  endfunction

  // Cell states are taken from the result stage, where each is computed. The
  // committed copies hold stale values between roads and are not used.
  function automatic bit cell_at_limit();
    lul_result_t results[Copies];
    foreach (results[k]) results[k] = `LUL_COVER_RESULTS[k];
    foreach (results[k]) begin
      if (results[k].valid !== 1'b1 || results[k].tag.head) continue;
      if (results[k].c == CellWidth'(2047) || results[k].c == CellWidth'(-2048)) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial faults_seen = 0;

  always @(posedge vif.clk) begin
    lul_status_t status;
    lul_issue_t  issue;
    longint      faults;

    status = `LUL_COVER_STATUS;
    issue  = `LUL_COVER_ISSUE;
    faults = fault_total();

    if (`LUL_COVER_RESET_N === 1'b1) begin
      // corner cases
      header = `LUL_COVER_CAND.header;
      if (`LUL_COVER_CAND.valid && `LUL_COVER_CAND.last) begin
        if (!event_open || header.crossing != event_crossing) event_mask = '0;
        note(CpSharedHit, (event_mask & header.mask) != '0);
        event_crossing = header.crossing;
        event_mask |= header.mask;
        event_open = 1'b1;
      end
      note(CpThirdPassUpset, faults != faults_seen && third_active != '0);
      note(CpReloadMidRoad, `LUL_COVER_RELOAD === 1'b1 && `LUL_COVER_BUSY != '0);
      note(CpPoolOverflow, status.cand_overflow);
      note(CpCellSaturated, cell_at_limit());

      // slots and retire
      for (int s = 0; s < Slots; s++) begin
        note(CpThirdPassBesideIssue, `LUL_COVER_BUSY == '1 && third_active[s] && issue.valid
             && int'(issue.tag.slot) != s);
      end
      note(CpRetireHeld, `LUL_COVER_RETIRE.valid && !`LUL_COVER_READY);
      note(CpPortStall, vif.decision_valid && !vif.decision_ready);

      // flags of taken words
      if (vif.decision_valid && vif.decision_ready) begin
        note(CpFlagCorrected, vif.decision.flags.corrected);
        note(CpFlagUncorrectable, vif.decision.flags.uncorrectable);
        note(CpFlagParamError, vif.decision.flags.param_error);
        note(CpFlagInputError, vif.decision.flags.input_error);
        note(CpFlagLoss, vif.decision.flags.loss);
        note(CpFlagConfigError, vif.decision.flags.config_error);
        note(CpFlagBank, vif.decision.bank);
        note(CpFlagDecision, vif.decision.decision);
      end

      // drop reasons
      note(CpDropLate, status.ingest.late != '0);
      note(CpDropOrder, status.ingest.order != '0);
      note(CpDropOverflow, status.ingest.overflow != '0);
      note(CpDropDiscard, status.ingest.discard != '0);
      note(CpDropFlush, status.ingest.flush != '0);
      note(CpDropFifoEcc, status.ingest.ecc_error != '0);
      note(CpDropLapped, status.ingest.lapped);
      note(CpDropCandOverflow, status.cand_overflow);
      note(CpDropEventParity, status.event_parity);

      // bunch resets and host writes
      note(CpBunchResetAtWrap, vif.bunch_reset && `LUL_COVER_WRAP);
      note(CpBunchResetAwayFromWrap, vif.bunch_reset && !`LUL_COVER_WRAP);
      note(CpRefusedWrite, `LUL_COVER_REG_RSP.valid && `LUL_COVER_REG_RSP.error);
      note(CpRefusedShadowBank, status.write_refused);

      // third pass of a slot runs from its first issue to the slot's next
      // verdict that is not itself a mismatch
      if (issue.valid && issue.tag.pass == 2'd2) third_active[issue.tag.slot] = 1'b1;
      if (`LUL_COVER_VERDICT.valid && !`LUL_COVER_VERDICT.mismatch)
        third_active[`LUL_COVER_VERDICT.slot] = 1'b0;
    end else begin
      third_active = '0;
      event_open   = 1'b0;
    end
    faults_seen = faults;
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  final begin
    for (int p = 0; p < CpCount; p++) $display("COVER %-28s %0d", Names[p], hits[p]);
`ifndef VERILATOR
    $display("COVERGROUP cg_points %0.1f%%", points.get_coverage());
`endif
  end

endmodule
