// ============================================================================
// lul_fault_manager.sv : result compare, vote and committed LSTM state
// ============================================================================

module lul_fault_manager
  import lul_pkg::*;
#(
    parameter lul_cfg_t Cfg = LulCfgBarrel,
    parameter type result_t  = lul_pkg::lul_result_t,
    parameter type verdict_t = lul_pkg::lul_verdict_t
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     refresh_i,
    input  result_t      [Cfg.copies-1:0]            result_i,
    input  logic         [     Slots-1:0][      1:0] slot_gen_i,
    input  logic                                     road_start_valid_i,
    input  logic                                     road_start_slot_i,
    input  logic         [     Slots-1:0]            verdict_due_i,
    input  logic         [      7:0]                 threshold_i,
    output lul_h_vec_t   [     Slots-1:0]            h_committed_o,
    output lul_c_vec_t   [     Slots-1:0]            c_committed_o,
    output lul_h_vec_t   [Cfg.copies-1:0][Slots-1:0] h_latest_o,
    output verdict_t                                 verdict_o,
    output logic                                     mismatch_o,
    output logic                                     corrected_first_o,
    output logic                                     corrected_second_o,
    output logic                                     double_fault_o
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================

  localparam int unsigned Copies = Cfg.copies;
  localparam int unsigned ThirdBuffer = 2;
  localparam int unsigned Buffers = ThirdBuffer + Copies;
  localparam int unsigned HeadBit = Units;
  localparam int unsigned PositionWidth = $clog2(Units + 1);

  localparam logic [1:0] LastPass = (Copies > 1) ? 2'd0 : 2'd1;
  localparam logic [1:0] ThirdPass = 2'd2;

  typedef struct packed {
    logic [ActWidth-1:0]  h;
    logic [CellWidth-1:0] c;
  } cell_t;

  typedef cell_t [Units-1:0] step_t;

  typedef logic [ScoreWidth-1:0] head_t;

  // a step or a zero-extended head, as seen by the compare and the vote
  localparam int unsigned ValueWidth = $bits(step_t);
  typedef logic [ValueWidth-1:0] value_t;

  typedef struct packed {
    logic       valid;
    logic       slot;
    logic       head;
    logic       third;
    logic [1:0] gen;
  } commit_t;

  // Buffers 0 and 1 hold the first two results, one per copy in the barrel build and one per
  // pass in the end-cap build. The third pass writes from ThirdBuffer on, one buffer per copy.
  function automatic logic [1:0] buffer_of(logic copy, logic [1:0] pass);
    if (Copies > 1) return (pass == ThirdPass) ? 2'(ThirdBuffer) + 2'(copy) : 2'(copy);
    return pass;
  endfunction

  function automatic logic [1:0] latest_buffer(logic copy);
    if (Copies > 1) return 2'(copy);
    return LastPass;
  endfunction

  function automatic logic same(logic filled_a, value_t value_a, logic filled_b, value_t value_b);
    return filled_a && filled_b && (value_a == value_b);
  endfunction

  // ==========================================================================
  // Result acceptance
  // ==========================================================================

  logic                     accept  [Copies];
  logic                     trigger [Copies];
  logic [              1:0] target  [Copies];
  logic [PositionWidth-1:0] position[Copies];

  // Head results take the entry after the eight units.
  always_comb begin
    for (int c = 0; c < Copies; c++) begin
      accept[c] = result_i[c].valid && (result_i[c].tag.gen == slot_gen_i[result_i[c].tag.slot]);
      trigger[c] = accept[c]
                   && (result_i[c].tag.pass == LastPass || result_i[c].tag.pass == ThirdPass)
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
  logic            clear_first  [Slots];
  logic            clear_third  [Slots];
  commit_t         commit_q;
  commit_t         commit_d;
  logic  [Copies-1:0] root_clk;
  logic  [       2:0] copy_root_clk;

  // Each buffer of each slot has its own gate, opened by a result for it. The write condition
  // stays on every entry, because an extra edge from an upset gate latch must not load the
  // result of another unit or slot into a buffer that the vote reads.
  for (genvar s = 0; s < Slots; s++) begin : g_buffer_slot
    for (genvar b = 0; b < Buffers; b++) begin : g_buffer
      logic write_step[Copies];
      logic write_head[Copies];
      logic buffer_enable;
      logic buffer_clk;

      always_comb begin
        buffer_enable = 1'b0;
        for (int c = 0; c < Copies; c++) begin
          write_step[c] = accept[c] && (result_i[c].tag.slot == 1'(s)) && (target[c] == 2'(b))
                          && !result_i[c].tag.head;
          write_head[c] = accept[c] && (result_i[c].tag.slot == 1'(s)) && (target[c] == 2'(b))
                          && result_i[c].tag.head;
          buffer_enable |= write_step[c] || write_head[c];
        end
      end

      lul_clock_gate u_clock_gate_buffer (
          .clk_i        (root_clk[b%Copies]),
          .enable_i     (buffer_enable),
          .test_enable_i(1'b0),
          .clk_o        (buffer_clk)
      );

      // Each unit entry has a second gate behind the buffer gate, so a result clocks its own
      // entry and not the whole step. No entry has a reset, because the written mask guards every
      // read for a verdict.
      for (genvar u = 0; u < Units; u++) begin : g_entry
        logic entry_write[Copies];
        logic entry_enable;
        logic entry_clk;

        always_comb begin
          entry_enable = 1'b0;
          for (int c = 0; c < Copies; c++) begin
            entry_write[c] = write_step[c] && (result_i[c].tag.unit == UnitWidth'(u));
            entry_enable |= entry_write[c];
          end
        end

        lul_clock_gate u_clock_gate_entry (
            .clk_i        (buffer_clk),
            .enable_i     (entry_enable),
            .test_enable_i(1'b0),
            .clk_o        (entry_clk)
        );

        always_ff @(posedge entry_clk) begin
          for (int c = 0; c < Copies; c++) begin
            if (entry_write[c]) step_q[s][b][u] <= '{h: result_i[c].h, c: result_i[c].c};
          end
        end
      end

      always_ff @(posedge buffer_clk) begin
        for (int c = 0; c < Copies; c++) begin
          if (write_head[c]) head_q[s][b] <= result_i[c].score;
        end
      end
    end
  end

  // written entries and parameter errors since the last verdict
  typedef struct packed {
    logic [Buffers-1:0][Units:0] written;
    logic                        param_error;
  } flags_t;

  flags_t flags_q[Slots];
  flags_t flags_d[Slots];

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      param_error_d[s] = clear_third[s] ? 1'b0 : param_error_q[s];
      for (int b = 0; b < Buffers; b++) begin
        if ((b < ThirdBuffer) ? clear_first[s] : clear_third[s]) written_d[s][b] = '0;
        else written_d[s][b] = written_q[s][b];
      end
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
    logic flags_enable;

    always_comb begin
      touched = clear_third[s];
      for (int c = 0; c < Copies; c++) begin
        if (accept[c] && (result_i[c].tag.slot == 1'(s))) touched = 1'b1;
      end
    end

    // The register loads on every result and road start of the slot and every commit cycle.
    // This superset of touched keeps the generation compare of the verdict, which lies on the
    // slowest path of the engine, off the gate enables, and a load that is not touched writes
    // the voted value back.
    always_comb begin
      flags_enable = commit_q.valid || (road_start_valid_i && (road_start_slot_i == 1'(s)));
      for (int c = 0; c < Copies; c++) begin
        if (result_i[c].valid && (result_i[c].tag.slot == 1'(s))) flags_enable = 1'b1;
      end
    end

    always_comb begin
      flags_d[s] = flags_q[s];
      if (touched) begin
        for (int b = 0; b < Buffers; b++) flags_d[s].written[b] = written_d[s][b];
        flags_d[s].param_error = param_error_d[s];
      end
    end

    // Held in three copies, each behind a gate of its own, because one lost edge of a shared
    // gate drops the written bits of both copies' results in the barrel build.
    lul_tmr_reg #(
        .T         (flags_t),
        .ResetValue('0),
        .CopyClocks(1'b1)
    ) u_flags (
        .clk_i     (clk_i),
        .copy_clk_i(copy_root_clk),
        .rst_ni    (rst_ni),
        .enable_i (flags_enable),
        .refresh_i(refresh_i),
        .d_i      (flags_d[s]),
        .q_o      (flags_q[s])
    );

    always_comb begin
      for (int b = 0; b < Buffers; b++) written_q[s][b] = flags_q[s].written[b];
      param_error_q[s] = flags_q[s].param_error;
    end

    // verilator coverage_off
`ifndef SYNTHESIS
    // The enable is wider than the load, so no edge is lost whatever the generation compare says.
    /* verilator lint_off SYNCASYNCNET */
    flags_loaded_on_touch :
    assert property (@(posedge clk_i) disable iff (!rst_ni) touched |-> flags_enable)
    else $error("flags of slot %0d touched without a load", s);
    /* verilator lint_on SYNCASYNCNET */
`endif
    // verilator coverage_on
  end

  // ==========================================================================
  // Commit cycle
  // ==========================================================================

  // Copies run in lockstep, so copy 0 names the step unless it was dropped.
  always_comb begin
    commit_d = '0;
    for (int c = Copies - 1; c >= 0; c--) begin
      if (trigger[c]) begin
        commit_d = '{
            valid: 1'b1,
            slot: result_i[c].tag.slot,
            head: result_i[c].tag.head,
            third: result_i[c].tag.pass == ThirdPass,
            gen: result_i[c].tag.gen
        };
      end
    end
  end

  // An upset of the head bit alone would leave the slot waiting for a head verdict that never
  // comes, and the road without a word, so the commit cycle is held in three copies.
  lul_tmr_reg #(
      .T         (commit_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_commit (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i (commit_d.valid || commit_q.valid),
      .refresh_i(refresh_i),
      .d_i      (commit_d),
      .q_o      (commit_q)
  );

  // ==========================================================================
  // Root clocks
  // ==========================================================================

  // Results, road starts, the refresh strobe and reset open the roots directly. A commit cycle
  // is known a cycle ahead, so it wakes the roots from three flops on the free clock, one per
  // copy root, and the data root takes their vote.
  (* keep *) logic [2:0] wake_q;
  logic       wake_voted;
  logic       wake_now;
  logic       root_enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wake_q <= '0;
    else wake_q <= {3{commit_d.valid}};
  end

  always_comb begin
    wake_now = road_start_valid_i || refresh_i || !rst_ni;
    for (int c = 0; c < Copies; c++) wake_now |= result_i[c].valid;
  end

  assign wake_voted  = (wake_q[0] & wake_q[1]) | (wake_q[0] & wake_q[2]) | (wake_q[1] & wake_q[2]);
  assign root_enable = wake_voted || wake_now;

  // The buffers that each datapath copy writes sit behind a data root of their own. With one
  // root for all, a lost edge in the cycle that both copies' results arrive would leave both
  // buffers stale and equal, and the compare would commit the stale step.
  for (genvar k = 0; k < Copies; k++) begin : g_data_root
    lul_clock_gate u_root_gate (
        .clk_i        (clk_i),
        .enable_i     (root_enable),
        .test_enable_i(1'b0),
        .clk_o        (root_clk[k])
    );
  end

  for (genvar k = 0; k < 3; k++) begin : g_copy_root
    lul_clock_gate u_copy_root_gate (
        .clk_i        (clk_i),
        .enable_i     (wake_q[k] || wake_now),
        .test_enable_i(1'b0),
        .clk_o        (copy_root_clk[k])
    );
  end

  // ==========================================================================
  // Compare and vote
  // ==========================================================================

  logic   commit_slot;
  logic   current;
  value_t value          [Buffers];
  logic   filled         [Buffers];
  logic   match          [ Copies] [2];
  value_t third_value;
  logic   third_filled;
  logic   third_resolved;
  logic   third_first    [      2];
  value_t vote;
  step_t  vote_step;
  head_t  vote_head;

  assign commit_slot = commit_q.slot;
  // A commit cycle that the sequencer's schedule does not expect comes from a repeated result and
  // is ignored.
  assign current     = commit_q.valid && (commit_q.gen == slot_gen_i[commit_slot])
                       && verdict_due_i[commit_slot];

  // Every buffer is read whole in the commit cycle, so an upset in a stored result is caught.
  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      if (commit_q.head) begin
        value[b]  = value_t'(head_q[commit_slot][b]);
        filled[b] = written_q[commit_slot][b][HeadBit];
      end else begin
        value[b]  = step_q[commit_slot][b];
        filled[b] = &written_q[commit_slot][b][Units-1:0];
      end
    end
    for (int r = 0; r < Copies; r++) begin
      for (int i = 0; i < 2; i++) begin
        match[r][i] = same(filled[ThirdBuffer+r], value[ThirdBuffer+r], filled[i], value[i]);
      end
    end
  end

  // The two copies' third results must agree, or exactly one of them must repeat a first result.
  // When each copy repeats its own first result the faulty copy cannot be told, so the step is
  // taken as a double fault.
  if (Copies > 1) begin : g_third_pair
    logic pair_equal;
    logic known_a;
    logic known_b;
    logic take_b;

    assign pair_equal = same(
        filled[ThirdBuffer], value[ThirdBuffer], filled[ThirdBuffer+1], value[ThirdBuffer+1]
    );
    assign known_a = match[0][0] || match[0][1];
    assign known_b = match[1][0] || match[1][1];
    assign take_b = !pair_equal && known_b && !known_a;
    assign third_resolved = pair_equal || (known_a != known_b);
    assign third_value = take_b ? value[ThirdBuffer+1] : value[ThirdBuffer];
    assign third_filled = take_b ? filled[ThirdBuffer+1] : filled[ThirdBuffer];
    assign third_first[0] = take_b ? match[1][0] : match[0][0];
    assign third_first[1] = take_b ? match[1][1] : match[0][1];
  end else begin : g_third_single
    assign third_resolved = 1'b1;
    assign third_value    = value[ThirdBuffer];
    assign third_filled   = filled[ThirdBuffer];
    assign third_first[0] = match[0][0];
    assign third_first[1] = match[0][1];
  end

  // With the first two inputs equal the majority is their value, so the same vote also serves
  // a commit after the first compare.
  assign vote      = (value[0] & value[1]) | (value[0] & third_value) | (value[1] & third_value);
  assign vote_step = step_t'(vote);
  assign vote_head = head_t'(vote[$bits(head_t)-1:0]);

  // ==========================================================================
  // Verdict
  // ==========================================================================

  logic first_equal;
  logic double_fault;
  logic mismatch;
  logic param_error;
  logic good;
  logic rerun;
  logic commit[Slots];

  assign first_equal  = same(filled[0], value[0], filled[1], value[1]);
  assign double_fault = !third_resolved || !(third_first[0] || third_first[1]);
  assign mismatch     = commit_q.third ? double_fault : !first_equal;
  assign param_error  = param_error_q[commit_slot];
  assign good         = !mismatch && !param_error;

  // The sequencer reruns the step, so the first two results stay for the vote.
  assign rerun        = current && !commit_q.third && !first_equal && !param_error;

  always_comb begin
    verdict_o             = '0;
    verdict_o.valid       = current;
    verdict_o.slot        = commit_slot;
    verdict_o.head        = commit_q.head;
    verdict_o.mismatch    = mismatch;
    verdict_o.corrected   = commit_q.third && good;
    verdict_o.param_error = param_error;
    // The decision is taken from the voted score and the THRESHOLD of the verdict cycle. A
    // decision per pass would let a THRESHOLD write between the passes of a head look like an
    // upset.
    if (commit_q.head && good) begin
      verdict_o.score    = vote_head;
      verdict_o.decision = vote_head >= threshold_i;
    end
  end

  assign mismatch_o         = current && !commit_q.third && !first_equal;
  assign corrected_first_o  = current && commit_q.third && good && !third_first[0];
  assign corrected_second_o = current && commit_q.third && good && !third_first[1];
  assign double_fault_o     = current && commit_q.third && double_fault;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      commit[s] = current && (commit_slot == 1'(s)) && !commit_q.head && good;
      clear_third[s] = (current && (commit_slot == 1'(s)))
                       || (road_start_valid_i && (road_start_slot_i == 1'(s)));
      clear_first[s] = clear_third[s] && !(rerun && (commit_slot == 1'(s)));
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
        h_d[u] = start ? '0 : vote_step[u].h;
        c_d[u] = start ? '0 : vote_step[u].c;
      end
    end

    lul_tmr_reg #(
        .T         (lul_h_vec_t),
        .ResetValue('0),
        .CopyClocks(1'b1)
    ) u_h (
        .clk_i     (clk_i),
        .copy_clk_i(copy_root_clk),
        .rst_ni    (rst_ni),
        .enable_i (enable),
        .refresh_i(refresh_i),
        .d_i      (h_d),
        .q_o      (h_committed_o[s])
    );

    lul_tmr_reg #(
        .T         (lul_c_vec_t),
        .ResetValue('0),
        .CopyClocks(1'b1)
    ) u_c (
        .clk_i     (clk_i),
        .copy_clk_i(copy_root_clk),
        .rst_ni    (rst_ni),
        .enable_i (enable),
        .refresh_i(refresh_i),
        .d_i      (c_d),
        .q_o      (c_committed_o[s])
    );
  end

  // ==========================================================================
  // Latest h of each copy
  // ==========================================================================

  // The MAC array reads unit 7 a cycle after the other units, once it is written here.
  always_comb begin
    for (int c = 0; c < Copies; c++) begin
      for (int s = 0; s < Slots; s++) begin
        for (int u = 0; u < Units; u++) h_latest_o[c][s][u] = step_q[s][latest_buffer(1'(c))][u].h;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  // The disable condition reads the asynchronous reset as data, which is harmless here.
  /* verilator lint_off SYNCASYNCNET */

  logic [1:0] written_gen_q[Slots] [Buffers][Units+1];
  logic       fresh_q      [Slots];
  logic       rerun_open_q [Slots];
  logic       agree        [    3];
  logic       vote_backed;

  // generation of every stored entry, results seen since the last verdict, third passes owed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        fresh_q[s]      <= 1'b0;
        rerun_open_q[s] <= 1'b0;
        for (int b = 0; b < Buffers; b++) begin
          for (int u = 0; u <= Units; u++) written_gen_q[s][b][u] <= '0;
        end
      end
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (verdict_o.valid && verdict_o.slot == 1'(s)) fresh_q[s] <= 1'b0;
        if (clear_third[s]) rerun_open_q[s] <= rerun && (commit_slot == 1'(s));
      end
      for (int c = 0; c < Copies; c++) begin
        if (accept[c]) begin
          written_gen_q[result_i[c].tag.slot][target[c]][position[c]] <= result_i[c].tag.gen;
          fresh_q[result_i[c].tag.slot] <= 1'b1;
        end
      end
    end
  end

  // inputs that agree with the committed value
  always_comb begin
    agree[0] = same(filled[0], value[0], 1'b1, vote);
    agree[1] = same(filled[1], value[1], 1'b1, vote);
    agree[2] = same(third_filled, third_value, 1'b1, vote);
  end

  assign vote_backed = (agree[0] && agree[1]) || (agree[0] && agree[2]) || (agree[1] && agree[2]);

  for (genvar s = 0; s < Slots; s++) begin : g_check
    logic stale;

    // A vote reads first results of the generation before the rerun. Entries lost on the way
    // are not written and take no part.
    always_comb begin
      stale = 1'b0;
      for (int b = 0; b < Buffers; b++) begin
        for (int u = 0; u < Units; u++) begin
          if (written_q[s][b][u] && commit_q.third && b < ThirdBuffer) begin
            stale |= (written_gen_q[s][b][u] != slot_gen_i[s] - 2'd1);
          end else if (written_q[s][b][u] && (commit_q.third || b < ThirdBuffer)) begin
            stale |= (written_gen_q[s][b][u] != slot_gen_i[s]);
          end
        end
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

    third_pass_after_mismatch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      current && commit_q.third && commit_slot == 1'(s) |-> rerun_open_q[s])
    else $error("slot %0d delivered a third pass without a mismatch", s);
  end

  double_fault_never_commits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    current && commit_q.third && double_fault |-> !commit[0] && !commit[1] && verdict_o.mismatch)
  else $error("double fault of slot %0d committed", commit_slot);

  vote_commits_majority :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    current && commit_q.third |-> (good && vote_backed) || verdict_o.mismatch
                                  || verdict_o.param_error)
  else $error("vote of slot %0d neither backed by two results nor refused", commit_slot);

  corrected_only_by_vote :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_o.corrected |-> commit_q.third)
  else $error("corrected verdict without a third pass");

  for (genvar c = 0; c < Copies; c++) begin : g_known
    result_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) result_i[c].valid |-> !$isunknown(
        result_i[c]
    ))
    else $error("copy %0d delivered an unknown result", c);

    pass_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_i[c].valid |-> result_i[c].tag.pass == LastPass || result_i[c].tag.pass == 2'd0
                            || result_i[c].tag.pass == ThirdPass)
    else $error("copy %0d delivered a result of pass %0d", c, result_i[c].tag.pass);
  end

  // The wake flops are voted here, so one upset of them does not fire the checks.
  logic tmr_load;
  logic buffer_load;

  always_comb begin
    tmr_load    = u_commit.enable_i;
    buffer_load = 1'b0;
    for (int c = 0; c < Copies; c++) buffer_load |= accept[c];
  end

  for (genvar s = 0; s < Slots; s++) begin : g_root_check
    copy_roots_open_on_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tmr_load || g_slot_flags[s].flags_enable || g_committed[s].enable |-> wake_voted || wake_now)
    else $error("TMR register of slot %0d loaded behind closed copy roots", s);
  end

  root_open_on_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_load |-> root_enable)
  else $error("result buffer loaded behind a closed root");

  verdict_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_o.valid |-> !$isunknown(
      verdict_o
  ))
  else $error("verdict with unknown bits");

  // Commit rules, reckoned from the buffers without the vote logic above. R is the third result
  // that the rules pick, and a step or head may be voted only when R repeats A1 or B1 (P1 or P2).
  logic   first_same;
  logic   known[Copies];
  logic   r_defined;
  value_t r_value;
  logic   r_repeats;
  logic   committing;

  always_comb begin
    first_same = filled[0] && filled[1] && (value[0] == value[1]);
    for (int r = 0; r < Copies; r++) begin
      known[r] = filled[ThirdBuffer+r] && ((filled[0] && value[ThirdBuffer+r] == value[0])
                                           || (filled[1] && value[ThirdBuffer+r] == value[1]));
    end

    r_defined = filled[ThirdBuffer];
    r_value   = value[ThirdBuffer];
    if (Copies > 1) begin
      if (filled[ThirdBuffer] && filled[ThirdBuffer+1]
          && value[ThirdBuffer] == value[ThirdBuffer+1]) begin
        r_defined = 1'b1;
      end else begin
        r_defined = known[0] != known[Copies-1];
        if (known[Copies-1]) r_value = value[ThirdBuffer+1];
      end
    end

    r_repeats  = r_defined && ((filled[0] && r_value == value[0])
                               || (filled[1] && r_value == value[1]));
    committing = current && !verdict_o.mismatch && !verdict_o.param_error;
  end

  differing_first_never_commits_unvoted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    committing && !commit_q.third |-> first_same)
  else $error("slot %0d committed first results that differ", commit_slot);

  vote_only_on_repeated_third :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    committing && commit_q.third |-> r_repeats && vote == ((value[0] & value[1])
                                                          | (value[0] & r_value)
                                                          | (value[1] & r_value)))
  else $error("slot %0d voted without a third result that repeats a first one", commit_slot);

  double_fault_never_commits_by_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    current && commit_q.third && !r_repeats |-> !commit[0] && !commit[1] && verdict_o.mismatch
                                                && !verdict_o.corrected)
  else $error("slot %0d committed a double fault", commit_slot);

  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
