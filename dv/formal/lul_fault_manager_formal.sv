// ============================================================================
// lul_fault_manager_formal.sv : commit rules of the fault manager
// ============================================================================

module lul_fault_manager_formal
  import lul_pkg::*;
#(
    parameter bit Endcap = 1'b0,
    localparam lul_cfg_t Cfg = Endcap ? LulCfgEndcap : LulCfgBarrel
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        refresh_i,
    input lul_result_t [Cfg.copies-1:0] result_i,
    input logic        [Slots-1:0][1:0] slot_gen_i,
    input logic                        road_start_valid_i,
    input logic                        road_start_slot_i,
    input logic        [Slots-1:0]     verdict_due_i,
    input logic        [7:0]           threshold_i,
    input logic                        track_slot_i,
    input logic        [1:0]           track_buffer_i,
    input logic        [UnitWidth-1:0] track_unit_i
);

  localparam int unsigned Buffers = 2 + Cfg.copies;
  localparam int unsigned CellBits = ActWidth + CellWidth;
  localparam int unsigned ValueWidth = Units * CellBits;

  typedef logic [ValueWidth-1:0] value_t;

  lul_h_vec_t   [Slots-1:0]            h_committed;
  lul_c_vec_t   [Slots-1:0]            c_committed;
  lul_h_vec_t   [Cfg.copies-1:0][Slots-1:0] h_latest;
  lul_verdict_t                        verdict;
  logic                                mismatch;
  logic                                corrected_first;
  logic                                corrected_second;
  logic                                double_fault;

  lul_fault_manager #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .refresh_i         (refresh_i),
      .result_i          (result_i),
      .slot_gen_i        (slot_gen_i),
      .road_start_valid_i(road_start_valid_i),
      .road_start_slot_i (road_start_slot_i),
      .verdict_due_i     (verdict_due_i),
      .threshold_i       (threshold_i),
      .h_committed_o     (h_committed),
      .c_committed_o     (c_committed),
      .h_latest_o        (h_latest),
      .verdict_o         (verdict),
      .mismatch_o        (mismatch),
      .corrected_first_o (corrected_first),
      .corrected_second_o(corrected_second),
      .double_fault_o    (double_fault)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // ==========================================================================
  // Inputs of the commit slot
  // ==========================================================================

  // Buffers 0 and 1 hold the first results, of the two copies (A1, B1) in
  // the barrel build and of the two passes (P1, P2) in the end-cap build.
  // The third-pass results follow, one buffer per copy. A step buffer counts
  // as filled once all eight units are written.
  logic   slot;
  logic   head;
  value_t value  [Buffers];
  logic   filled [Buffers];

  assign slot = u_dut.commit_q.slot;
  assign head = u_dut.commit_q.head;

  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      if (head) begin
        value[b]  = value_t'(u_dut.head_q[slot][b]);
        filled[b] = u_dut.written_q[slot][b][Units];
      end else begin
        value[b]  = value_t'(u_dut.step_q[slot][b]);
        filled[b] = &u_dut.written_q[slot][b][Units-1:0];
      end
    end
  end

  // A value may be committed after the first compare when both first results
  // agree, and after a third pass when a third result repeats a first one.
  logic   first_agree;
  logic   backed     [Buffers];
  logic   any_backed;

  assign first_agree = filled[0] && filled[1] && value[0] == value[1];

  always_comb begin
    any_backed = 1'b0;
    for (int b = 0; b < Buffers; b++) begin
      if (u_dut.commit_q.third) begin
        backed[b] = filled[b] && repeats(value[b], 0, 1) && repeats(value[b], 2, Buffers - 1);
      end else begin
        backed[b] = first_agree && b < 2;
      end
      any_backed |= backed[b];
    end
  end

  function automatic logic repeats(value_t candidate, int first, int last);
    logic found;
    found = 1'b0;
    for (int b = first; b <= last; b++) found |= filled[b] && value[b] == candidate;
    return found;
  endfunction

  function automatic logic is_backed(value_t candidate, value_t values[Buffers],
                                     logic marks[Buffers]);
    logic found;
    found = 1'b0;
    for (int b = 0; b < Buffers; b++) found |= marks[b] && candidate == values[b];
    return found;
  endfunction

  // ==========================================================================
  // Committed state one cycle later
  // ==========================================================================

  value_t committed      [Slots];
  value_t committed_q    [Slots];
  value_t value_q        [Buffers];
  logic   backed_q       [Buffers];
  logic   current_q;
  logic   slot_q;
  logic   head_q;
  logic   good_first_q;
  logic   start_q        [Slots];

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      for (int u = 0; u < Units; u++) begin
        committed[s][u*CellBits+:CellBits] = {h_committed[s][u], c_committed[s][u]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    current_q    <= rst_ni && u_dut.current;
    slot_q       <= slot;
    head_q       <= head;
    good_first_q <= !u_dut.commit_q.third && first_agree && !u_dut.param_error_q[slot];
    for (int b = 0; b < Buffers; b++) begin
      value_q[b]  <= value[b];
      backed_q[b] <= backed[b];
    end
    for (int s = 0; s < Slots; s++) begin
      committed_q[s] <= committed[s];
      start_q[s]     <= road_start_valid_i && road_start_slot_i == 1'(s);
    end
  end

  // ==========================================================================
  // Tracked result
  // ==========================================================================

  // One buffer entry, chosen freely at the first cycle, is followed from the
  // result port. A result of the slot's current generation goes to the
  // buffer of its copy, or of its pass in the end-cap build, and a third
  // pass to the buffers behind the first two.
  logic                 track_slot_q;
  logic [1:0]           track_buffer_q;
  logic [UnitWidth-1:0] track_unit_q;
  logic                 tracked_q;
  logic [CellBits-1:0]  tracked_value_q;

  function automatic logic [1:0] buffer_of(int copy, logic [1:0] pass);
    if (Cfg.copies > 1) return (pass == 2'd2) ? 2'(2 + copy) : 2'(copy);
    return pass;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      track_slot_q   <= track_slot_i;
      track_buffer_q <= track_buffer_i;
      track_unit_q   <= track_unit_i;
    end
    tracked_q <= 1'b0;
    for (int c = 0; c < Cfg.copies; c++) begin
      if (rst_ni && result_i[c].valid && !result_i[c].tag.head &&
          result_i[c].tag.gen == slot_gen_i[result_i[c].tag.slot] &&
          result_i[c].tag.slot == track_slot_q && result_i[c].tag.unit == track_unit_q &&
          buffer_of(c, result_i[c].tag.pass) == track_buffer_q) begin
        tracked_q       <= 1'b1;
        tracked_value_q <= {result_i[c].h, result_i[c].c};
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      p_track_range : assume (32'(track_buffer_q) < Buffers);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (started_q && rst_ni && u_dut.current) begin
      p_first_flagged : assert (u_dut.commit_q.third || first_agree || verdict.mismatch ||
                                verdict.param_error);
      p_double_flagged : assert (!u_dut.commit_q.third || any_backed ||
                                 (verdict.mismatch && !verdict.corrected));
      p_head_backed : assert (!head || verdict.mismatch || verdict.param_error ||
                              is_backed(value_t'(verdict.score), value, backed));
      p_head_decision : assert (verdict.decision == (head && !verdict.mismatch &&
                                !verdict.param_error && verdict.score >= threshold_i));
    end
  end

  always_comb begin
    if (started_q && rst_ni && tracked_q) begin
      p_result_stored : assert (
          u_dut.step_q[track_slot_q][track_buffer_q][track_unit_q] == tracked_value_q &&
          u_dut.written_q[track_slot_q][track_buffer_q][track_unit_q]);
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic commit_here;

    assign commit_here = current_q && slot_q == 1'(s) && !head_q;

    always_comb begin
      if (started_q && rst_ni) begin
        p_start : assert (!start_q[s] || committed[s] == '0);
        p_only_backed : assert (start_q[s] || committed[s] == committed_q[s] ||
                                (commit_here && is_backed(committed[s], value_q, backed_q)));
        p_good_commits : assert (start_q[s] || !commit_here || !good_first_q ||
                                 committed[s] == value_q[0]);
      end
    end
  end

endmodule
