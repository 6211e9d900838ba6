// ============================================================================
// lul_fault_manager.sv : result compare and committed LSTM state
// ============================================================================

module lul_fault_manager
  import lul_pkg::*;
#(
    parameter lul_cfg_t Cfg = LulCfgBarrel
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     refresh_i,
    input  lul_result_t  [Cfg.copies-1:0]            result_i,
    input  logic         [     Slots-1:0][      1:0] slot_gen_i,
    input  logic                                     road_start_valid_i,
    input  logic                                     road_start_slot_i,
    output lul_h_vec_t   [     Slots-1:0]            h_committed_o,
    output lul_c_vec_t   [     Slots-1:0]            c_committed_o,
    output lul_h_vec_t   [Cfg.copies-1:0][Slots-1:0] h_latest_o,
    output lul_verdict_t                             verdict_o,
    output logic                                     mismatch_o
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================

  localparam int unsigned Copies = Cfg.copies;
  localparam int unsigned Buffers = 2;
  localparam int unsigned HeadBit = Units;
  localparam int unsigned PositionWidth = $clog2(Units + 1);

  localparam logic [1:0] LastPass = (Copies > 1) ? 2'd0 : 2'd1;

  typedef struct packed {
    logic [ActWidth-1:0]  h;
    logic [CellWidth-1:0] c;
  } cell_t;

  typedef cell_t [Units-1:0] step_t;

  typedef struct packed {
    logic [ScoreWidth-1:0] score;
    logic                  decision;
  } head_t;

  typedef struct packed {
    logic       valid;
    logic       slot;
    logic       head;
    logic [1:0] gen;
  } commit_t;

  // The barrel build keeps one buffer per copy, the end-cap build one per pass.
  function automatic logic buffer_of(logic copy, logic [1:0] pass);
    if (Copies > 1) return copy;
    return pass != 2'd0;
  endfunction

  function automatic logic latest_buffer(logic copy);
    if (Copies > 1) return copy;
    return LastPass != 2'd0;
  endfunction

  // ==========================================================================
  // Result acceptance
  // ==========================================================================

  logic                     accept  [Copies];
  logic                     trigger [Copies];
  logic                     target  [Copies];
  logic [PositionWidth-1:0] position[Copies];

  // Head results take the entry after the eight units.
  always_comb begin
    for (int c = 0; c < Copies; c++) begin
      accept[c] = result_i[c].valid && (result_i[c].tag.gen == slot_gen_i[result_i[c].tag.slot]);
      trigger[c] = accept[c] && (result_i[c].tag.pass == LastPass)
                   && (result_i[c].tag.head || (result_i[c].tag.unit == '1));
      target[c] = buffer_of(1'(c), result_i[c].tag.pass);
      position[c] = result_i[c].tag.head ? PositionWidth'(HeadBit) : {1'b0, result_i[c].tag.unit};
    end
  end

  // ==========================================================================
  // Result buffers
  // ==========================================================================

  step_t           step_q       [Slots] [Buffers];
  head_t           head_q       [Slots] [Buffers];
  logic  [Units:0] written_q    [Slots] [Buffers];
  logic  [Units:0] written_d    [Slots] [Buffers];
  logic            param_error_q[Slots];
  logic            param_error_d[Slots];
  logic            clear        [Slots];

  // results of one step, no reset because the written mask guards every read for a verdict
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < Copies; c++) begin
      if (accept[c] && result_i[c].tag.head) begin
        head_q[result_i[c].tag.slot][target[c]] <= '{
            score: result_i[c].score,
            decision: result_i[c].decision
        };
      end
      if (accept[c] && !result_i[c].tag.head) begin
        step_q[result_i[c].tag.slot][target[c]][result_i[c].tag.unit] <= '{
            h: result_i[c].h,
            c: result_i[c].c
        };
      end
    end
  end

  // written entries and parameter errors since the last verdict
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      param_error_d[s] = clear[s] ? 1'b0 : param_error_q[s];
      for (int b = 0; b < Buffers; b++) written_d[s][b] = clear[s] ? '0 : written_q[s][b];
    end
    for (int c = 0; c < Copies; c++) begin
      if (accept[c]) begin
        written_d[result_i[c].tag.slot][target[c]][position[c]] = 1'b1;
        if (result_i[c].param_error) param_error_d[result_i[c].tag.slot] = 1'b1;
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot_flags
    logic touched;

    always_comb begin
      touched = clear[s];
      for (int c = 0; c < Copies; c++) begin
        if (accept[c] && (result_i[c].tag.slot == 1'(s))) touched = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q[s]     <= '{default: '0};
        param_error_q[s] <= 1'b0;
      end else if (touched) begin
        written_q[s]     <= written_d[s];
        param_error_q[s] <= param_error_d[s];
      end
    end
  end

  // ==========================================================================
  // Commit cycle
  // ==========================================================================

  commit_t commit_q;
  commit_t commit_d;

  // Copies run in lockstep, so copy 0 names the step unless it was dropped.
  always_comb begin
    commit_d = '0;
    for (int c = Copies - 1; c >= 0; c--) begin
      if (trigger[c]) begin
        commit_d = '{
            valid: 1'b1,
            slot: result_i[c].tag.slot,
            head: result_i[c].tag.head,
            gen: result_i[c].tag.gen
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
    end else if (commit_d.valid || commit_q.valid) begin
      commit_q <= commit_d;
    end
  end

  // Both buffers are compared whole in this cycle, so an upset in a stored result is caught.
  logic  commit_slot;
  logic  current;
  logic  complete;
  logic  equal;
  logic  mismatch;
  logic  param_error;
  logic  commit      [Slots];
  step_t step_a;
  step_t step_b;
  head_t head_a;
  head_t head_b;

  assign commit_slot = commit_q.slot;
  assign step_a      = step_q[commit_slot][0];
  assign step_b      = step_q[commit_slot][1];
  assign head_a      = head_q[commit_slot][0];
  assign head_b      = head_q[commit_slot][1];
  assign current     = commit_q.valid && (commit_q.gen == slot_gen_i[commit_slot]);

  always_comb begin
    if (commit_q.head) begin
      complete = written_q[commit_slot][0][HeadBit] && written_q[commit_slot][1][HeadBit];
      equal    = (head_a == head_b);
    end else begin
      complete = (&written_q[commit_slot][0][Units-1:0]) && (&written_q[commit_slot][1][Units-1:0]);
      equal = (step_a == step_b);
    end
  end

  assign mismatch    = !(complete && equal);
  assign param_error = param_error_q[commit_slot];

  always_comb begin
    verdict_o             = '0;
    verdict_o.valid       = current;
    verdict_o.slot        = commit_slot;
    verdict_o.head        = commit_q.head;
    verdict_o.mismatch    = mismatch;
    verdict_o.param_error = param_error;
    if (commit_q.head && !mismatch && !param_error) begin
      verdict_o.score    = head_a.score;
      verdict_o.decision = head_a.decision;
    end
  end

  assign mismatch_o = current && mismatch;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      commit[s] = current && (commit_slot == 1'(s)) && !commit_q.head && !mismatch && !param_error;
      clear[s]  = (current && (commit_slot == 1'(s)))
                  || (road_start_valid_i && (road_start_slot_i == 1'(s)));
    end
  end

  // ==========================================================================
  // Committed state
  // ==========================================================================

  for (genvar s = 0; s < Slots; s++) begin : g_committed
    logic       start;
    logic       enable;
    lul_h_vec_t h_d;
    lul_c_vec_t c_d;

    assign start  = road_start_valid_i && (road_start_slot_i == 1'(s));
    assign enable = start || commit[s];

    always_comb begin
      for (int u = 0; u < Units; u++) begin
        h_d[u] = start ? '0 : step_a[u].h;
        c_d[u] = start ? '0 : step_a[u].c;
      end
    end

    lul_tmr_reg #(
        .T         (lul_h_vec_t),
        .ResetValue('0)
    ) u_h (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .enable_i (enable),
        .refresh_i(refresh_i),
        .d_i      (h_d),
        .q_o      (h_committed_o[s])
    );

    lul_tmr_reg #(
        .T         (lul_c_vec_t),
        .ResetValue('0)
    ) u_c (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .enable_i (enable),
        .refresh_i(refresh_i),
        .d_i      (c_d),
        .q_o      (c_committed_o[s])
    );
  end

  // ==========================================================================
  // Latest h of each copy
  // ==========================================================================

  // Unit 7 is taken from the result port, because the next step reads h in the cycle it arrives.
  for (genvar c = 0; c < Copies; c++) begin : g_latest
    for (genvar s = 0; s < Slots; s++) begin : g_slot
      logic forward;

      assign forward = accept[c] && (result_i[c].tag.slot == 1'(s)) && !result_i[c].tag.head
                       && (result_i[c].tag.unit == '1) && (result_i[c].tag.pass == LastPass);

      always_comb begin
        for (int u = 0; u < Units; u++) h_latest_o[c][s][u] = step_q[s][latest_buffer(1'(c))][u].h;
        if (forward) h_latest_o[c][s][Units-1] = result_i[c].h;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The disable condition reads the asynchronous reset as data, which is harmless here.
  /* verilator lint_off SYNCASYNCNET */

  logic [1:0] written_gen_q[Slots] [Buffers][Units+1];
  logic       fresh_q      [Slots];

  // generation of every stored entry, and results seen since the last verdict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        fresh_q[s] <= 1'b0;
        for (int b = 0; b < Buffers; b++) begin
          for (int u = 0; u <= Units; u++) written_gen_q[s][b][u] <= '0;
        end
      end
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (verdict_o.valid && verdict_o.slot == 1'(s)) fresh_q[s] <= 1'b0;
      end
      for (int c = 0; c < Copies; c++) begin
        if (accept[c]) begin
          written_gen_q[result_i[c].tag.slot][target[c]][position[c]] <= result_i[c].tag.gen;
          fresh_q[result_i[c].tag.slot] <= 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_check
    logic stale;

    always_comb begin
      stale = 1'b0;
      for (int b = 0; b < Buffers; b++) begin
        for (int u = 0; u < Units; u++) stale |= (written_gen_q[s][b][u] != slot_gen_i[s]);
      end
    end

    stale_never_committed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit[s] |-> !stale)
    else $error("slot %0d committed a result of an older road", s);

    one_verdict_per_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      verdict_o.valid && verdict_o.slot == 1'(s) |-> fresh_q[s])
    else $error("second verdict for slot %0d without new results", s);

    start_and_commit_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      road_start_valid_i && road_start_slot_i == 1'(s) |-> !commit[s])
    else $error("slot %0d started a road while committing", s);
  end

  for (genvar c = 0; c < Copies; c++) begin : g_known
    result_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) result_i[c].valid |-> !$isunknown(
        result_i[c]
    ))
    else $error("copy %0d delivered an unknown result", c);
  end

  verdict_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_o.valid |-> !$isunknown(
      verdict_o
  ))
  else $error("verdict with unknown bits");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
