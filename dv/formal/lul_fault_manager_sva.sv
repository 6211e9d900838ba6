// ============================================================================
// lul_fault_manager_sva.sv : commit rules of the fault manager
// ============================================================================

module lul_fault_manager_sva
  import lul_pkg::*;
#(
    parameter  lul_cfg_t    Cfg        = LulCfgBarrel,
    parameter  type         verdict_t  = lul_pkg::lul_verdict_t,
    localparam int unsigned Buffers    = 2 + Cfg.copies,
    localparam int unsigned ValueWidth = Units * (ActWidth + CellWidth)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                road_start_valid_i,
    input logic                                road_start_slot_i,
    input logic           [           7:0]     threshold_i,
    input lul_h_vec_t     [Slots-1:0]          h_committed_o,
    input lul_c_vec_t     [Slots-1:0]          c_committed_o,
    input verdict_t                            verdict_o,
    input logic                                current,
    input logic                                commit_slot,
    input logic                                commit_third,
    input logic                                commit_head,
    input logic                                slot_param_error,
    input logic           [ValueWidth-1:0]     value        [Buffers],
    input logic                                filled       [Buffers]
);

  localparam int unsigned CellBits = ActWidth + CellWidth;

  typedef logic [ValueWidth-1:0] value_t;

  // A value may be committed after the first compare when both first results
  // agree, and after a third pass when a third result repeats a first one.
  logic   first_agree;
  logic   backed      [Buffers];
  logic   any_backed;
  logic   head_backed;
  value_t committed   [Slots];
  value_t committed_q [Slots];
  value_t value_q     [Buffers];
  logic   backed_q    [Buffers];
  logic   commit_q    [Slots];
  logic   good_first_q;
  logic   start_q     [Slots];

  function automatic logic repeats(value_t candidate, int first, int last);
    logic found;
    found = 1'b0;
    for (int b = first; b <= last; b++) found |= filled[b] && value[b] == candidate;
    return found;
  endfunction

  always_comb begin
    first_agree = filled[0] && filled[1] && value[0] == value[1];
    any_backed  = 1'b0;
    head_backed = 1'b0;
    for (int b = 0; b < Buffers; b++) begin
      if (commit_third) begin
        backed[b] = filled[b] && repeats(value[b], 0, 1) && repeats(value[b], 2, Buffers - 1);
      end else begin
        backed[b] = first_agree && b < 2;
      end
      any_backed |= backed[b];
      head_backed |= backed[b] && value[b] == value_t'(verdict_o.score);
    end
    for (int s = 0; s < Slots; s++) begin
      for (int u = 0; u < Units; u++) begin
        committed[s][u*CellBits+:CellBits] = {h_committed_o[s][u], c_committed_o[s][u]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    good_first_q <= !commit_third && first_agree && !slot_param_error;
    for (int b = 0; b < Buffers; b++) begin
      value_q[b]  <= value[b];
      backed_q[b] <= backed[b];
    end
    for (int s = 0; s < Slots; s++) begin
      committed_q[s] <= committed[s];
      commit_q[s]    <= rst_ni && current && commit_slot == 1'(s) && !commit_head;
      start_q[s]     <= road_start_valid_i && road_start_slot_i == 1'(s);
    end
  end

  // reset read as data in the disable condition, simulation only
  /* verilator lint_off SYNCASYNCNET */
  p_first_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      current && !commit_third && !first_agree |-> verdict_o.mismatch || verdict_o.param_error)
  else $error("lul_fault_manager_sva: differing first results not flagged in %m");

  p_double_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      current && commit_third && !any_backed |-> verdict_o.mismatch && !verdict_o.corrected)
  else $error("lul_fault_manager_sva: double fault not flagged in %m");

  p_head_backed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      current && commit_head && !verdict_o.mismatch && !verdict_o.param_error |-> head_backed)
  else $error("lul_fault_manager_sva: head verdict without two agreeing results in %m");

  p_head_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      current |-> verdict_o.decision == (commit_head && !verdict_o.mismatch
                                         && !verdict_o.param_error
                                         && verdict_o.score >= threshold_i))
  else $error("lul_fault_manager_sva: decision not taken from the voted score in %m");

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    p_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        start_q[s] |-> committed[s] == '0)
    else $error("lul_fault_manager_sva: slot %0d not cleared at its start in %m", s);

    p_only_backed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !start_q[s] && committed[s] != committed_q[s] |->
        commit_q[s] && (backed_q[0] && committed[s] == value_q[0] ||
                        backed_q[1] && committed[s] == value_q[1] ||
                        backed_q[2] && committed[s] == value_q[2] ||
                        backed_q[Buffers-1] && committed[s] == value_q[Buffers-1]))
    else $error("lul_fault_manager_sva: slot %0d committed a value without two agreeing results in %m",
                s);

    p_good_commits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !start_q[s] && commit_q[s] && good_first_q |-> committed[s] == value_q[0])
    else $error("lul_fault_manager_sva: slot %0d dropped agreeing first results in %m", s);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lul_fault_manager lul_fault_manager_sva #(
    .Cfg      (Cfg),
    .verdict_t(verdict_t)
) u_fault_manager_sva (
    .commit_slot     (commit_q.slot),
    .commit_third    (commit_q.third),
    .commit_head     (commit_q.head),
    .slot_param_error(param_error_q[commit_q.slot]),
    .*
);
