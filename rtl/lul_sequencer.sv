// ============================================================================
// lul_sequencer.sv : two-slot road scheduler of the LSTM engine
// ============================================================================

module lul_sequencer
  import lul_pkg::*;
#(
    parameter lul_cfg_t Cfg           = LulCfgBarrel,
    parameter type      cand_head_t   = lul_pkg::lul_cand_head_t,
    parameter type      record_read_t = lul_pkg::lul_record_read_t,
    parameter type      release_t     = lul_pkg::lul_release_t,
    parameter type      issue_t       = lul_pkg::lul_issue_t,
    parameter type      verdict_t     = lul_pkg::lul_verdict_t,
    parameter type      retire_t      = lul_pkg::lul_retire_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              refresh_i,
    input  cand_head_t                        cand_head_i,
    output logic                              cand_pop_o,
    output record_read_t                      record_read_o,
    input  lul_record_word_t                  record_data_i,
    output release_t                          release_o,
    input  logic                              bank_active_i,
    output issue_t                            issue_o,
    output lul_x_vec_t                        x_o,
    output logic             [Slots-1:0][1:0] slot_gen_o,
    output logic                              road_start_valid_o,
    output logic                              road_start_slot_o,
    input  verdict_t                          verdict_i,
    output logic             [Slots-1:0]      verdict_due_o,
    output retire_t                           retire_o,
    input  logic                              retire_ready_i,
    output logic             [Slots-1:0]      slot_busy_o,
    output logic             [Slots-1:0]      slot_bank_o,
    output logic                              input_error_o
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================

  localparam logic [1:0] LastPass = (Cfg.copies > 1) ? 2'd0 : 2'd1;
  localparam logic [1:0] ThirdPass = 2'd2;

  typedef logic [$clog2(RecordWords)-1:0] word_t;

  // chunk on the issue port, one step pass of 8 cycles or one head cycle
  typedef struct packed {
    logic                 active;
    logic                 slot;
    logic [UnitWidth-1:0] unit;
    logic                 head;
    logic [1:0]           pass;
    lul_hsrc_e            h_src;
  } issuer_t;

  typedef struct packed {
    logic                  valid;
    logic                  slot;
    logic [LayerWidth-1:0] layer;
  } read_tag_t;

  function automatic logic [LayerWidth-1:0] lowest_layer(logic [Layers-1:0] mask);
    lowest_layer = '0;
    for (int l = Layers - 1; l >= 0; l--) begin
      if (mask[l]) lowest_layer = LayerWidth'(l);
    end
  endfunction

  // The end-cap build turns the lanes by one position a pass. The barrel build runs pass 0 at
  // rotation 0 and its third pass at rotation 1.
  function automatic logic [1:0] pass_rotation(logic [1:0] pass);
    if (Cfg.copies > 1) return (pass == ThirdPass) ? 2'd1 : 2'd0;
    return pass;
  endfunction

  // ==========================================================================
  // Slot signals
  // ==========================================================================

  logic                         load            [Slots];
  logic                         fetch_request   [Slots];
  logic        [LayerWidth-1:0] fetch_layer     [Slots];
  logic                         fetch_grant     [Slots];
  logic                         record_pending  [Slots];
  logic                         record_valid    [Slots];
  logic                         record_error    [Slots];
  logic                         ready           [Slots];
  logic                         chunk_head      [Slots];
  logic        [           1:0] chunk_pass      [Slots];
  lul_hsrc_e                    chunk_h_src     [Slots];
  logic                         grant           [Slots];
  logic                         issuing         [Slots];
  logic                         abort           [Slots];
  logic                         squash          [Slots];
  retire_t                      slot_retire     [Slots];
  logic                         retire_accept   [Slots];
  logic                         slot_free       [Slots];
  logic                         slot_running    [Slots];
  logic                         slot_bank       [Slots];
  logic        [           1:0] slot_gen        [Slots];
  logic        [EntryWidth-1:0] slot_entry      [Slots];
  lul_x_vec_t                   slot_x          [Slots];

  issuer_t                      issuer_q;
  issuer_t                      issuer_d;
  logic                         issuer_enable;
  logic                         issuing_last;
  read_tag_t                    read_q;
  read_tag_t                    read_d;
  read_tag_t                    record_tag_q;
  lul_record_t                  record_q;

  // ==========================================================================
  // Retire and release
  // ==========================================================================

  logic                         root_clk;
  logic        [           2:0] copy_root_clk;
  logic                         retire_slot_q;
  logic                         retire_slot;
  logic                         retire_valid;
  logic                         retire_accepted;

  // The slot on show stays until taken, so retire_o holds while the output stage is full. A
  // taken retire hands the turn to the other slot, because a slot reloaded in its retire cycle
  // with a header error retires again at once and would otherwise hold the other slot back.
  assign retire_slot     = slot_retire[retire_slot_q].valid ? retire_slot_q : !retire_slot_q;
  assign retire_valid    = slot_retire[retire_slot].valid;
  assign retire_accepted = retire_valid && retire_ready_i;

  lul_tmr_reg #(
      .T         (logic),
      .ResetValue(1'b0),
      .CopyClocks(1'b1)
  ) u_retire_slot (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (retire_valid && (retire_accepted || (retire_slot != retire_slot_q))),
      .refresh_i (refresh_i),
      .d_i       (retire_accepted ? !retire_slot : retire_slot),
      .q_o       (retire_slot_q)
  );

  always_comb begin
    retire_o       = slot_retire[retire_slot];
    retire_o.valid = retire_valid;
  end

  assign release_o = '{valid: retire_accepted, entry: slot_entry[retire_slot]};

  always_comb begin
    for (int s = 0; s < Slots; s++) retire_accept[s] = retire_accepted && (retire_slot == 1'(s));
  end

  // ==========================================================================
  // Candidate load
  // ==========================================================================

  // A slot whose retire is taken in this cycle can load at once.
  logic loadable[Slots];
  logic load_slot;
  logic header_error;
  logic load_read;

  always_comb begin
    for (int s = 0; s < Slots; s++) loadable[s] = slot_free[s] || retire_accept[s];
  end

  assign load_slot          = !loadable[0];
  assign cand_pop_o         = cand_head_i.valid && (loadable[0] || loadable[1]);
  assign header_error       = ^cand_head_i.header;
  assign load_read          = cand_pop_o && !header_error && (|cand_head_i.header.mask);

  assign road_start_valid_o = cand_pop_o && !header_error;
  assign road_start_slot_o  = load_slot;

  always_comb begin
    for (int s = 0; s < Slots; s++) load[s] = cand_pop_o && (load_slot == 1'(s));
  end

  // ==========================================================================
  // Record reads
  // ==========================================================================

  // The load takes the port first. Each slot asks at most once per step, so slot 1 never starves.
  always_comb begin
    record_read_o = '0;
    read_d        = '0;
    for (int s = 0; s < Slots; s++) fetch_grant[s] = 1'b0;

    if (load_read) begin
      read_d = '{valid: 1'b1, slot: load_slot, layer: lowest_layer(cand_head_i.header.mask)};
      record_read_o.entry = cand_head_i.entry;
    end else if (fetch_request[0]) begin
      read_d = '{valid: 1'b1, slot: 1'b0, layer: fetch_layer[0]};
      record_read_o.entry = slot_entry[0];
      fetch_grant[0] = 1'b1;
    end else if (fetch_request[1]) begin
      read_d = '{valid: 1'b1, slot: 1'b1, layer: fetch_layer[1]};
      record_read_o.entry = slot_entry[1];
      fetch_grant[1] = 1'b1;
    end
    record_read_o.valid = read_d.valid;
    record_read_o.word  = word_t'(read_d.layer >> $clog2(RecordsPerWord));
  end

  lul_tmr_reg #(
      .T         (read_tag_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_read (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (read_d.valid || read_q.valid),
      .refresh_i (refresh_i),
      .d_i       (read_d),
      .q_o       (read_q)
  );

  // The macro output is slow, so the record is registered before the parity
  // check and the slot logic see it. This costs one cycle on the first step
  // of a road, while later records are fetched ahead.
  lul_tmr_reg #(
      .T         (read_tag_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_record_tag (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (read_q.valid || record_tag_q.valid),
      .refresh_i (refresh_i),
      .d_i       (read_q),
      .q_o       (record_tag_q)
  );

  // The gate opens on the voted read tag, a register, so the candidate load path stays off the
  // enable.
  logic record_clk;

  lul_clock_gate u_clock_gate_record (
      .clk_i        (root_clk),
      .enable_i     (read_q.valid),
      .test_enable_i(1'b0),
      .clk_o        (record_clk)
  );

  always_ff @(posedge record_clk) begin
    if (read_q.valid) record_q <= record_data_i[read_q.layer[$clog2(RecordsPerWord)-1:0]];
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      record_pending[s] = read_q.valid && (read_q.slot == 1'(s));
      record_valid[s]   = record_tag_q.valid && (record_tag_q.slot == 1'(s));
    end
  end

  // ==========================================================================
  // Slots
  // ==========================================================================

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    lul_sequencer_slot #(
        .Cfg      (Cfg),
        .Index    (s),
        .verdict_t(verdict_t),
        .retire_t (retire_t)
    ) u_slot (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .refresh_i       (refresh_i),
        .load_i          (load[s]),
        .load_error_i    (header_error),
        .load_entry_i    (cand_head_i.entry),
        .load_header_i   (cand_head_i.header),
        .bank_active_i   (bank_active_i),
        .fetch_request_o (fetch_request[s]),
        .fetch_layer_o   (fetch_layer[s]),
        .fetch_grant_i   (fetch_grant[s]),
        .record_pending_i(record_pending[s]),
        .record_valid_i  (record_valid[s]),
        .record_i        (record_q),
        .record_layer_i  (record_tag_q.layer),
        .record_error_o  (record_error[s]),
        .ready_o         (ready[s]),
        .chunk_head_o    (chunk_head[s]),
        .chunk_pass_o    (chunk_pass[s]),
        .chunk_h_src_o   (chunk_h_src[s]),
        .grant_i         (grant[s]),
        .issuing_i       (issuing[s]),
        .issuing_last_i  (issuing_last),
        .issuing_head_i  (issuer_q.head),
        .issuing_pass_i  (issuer_q.pass),
        .verdict_i       (verdict_i),
        .verdict_due_o   (verdict_due_o[s]),
        .abort_o         (abort[s]),
        .squash_o        (squash[s]),
        .retire_o        (slot_retire[s]),
        .retire_accept_i (retire_accept[s]),
        .free_o          (slot_free[s]),
        .running_o       (slot_running[s]),
        .busy_o          (slot_busy_o[s]),
        .bank_o          (slot_bank[s]),
        .gen_o           (slot_gen[s]),
        .entry_o         (slot_entry[s]),
        .x_o             (slot_x[s])
    );

    assign slot_gen_o[s]  = slot_gen[s];
    assign slot_bank_o[s] = slot_bank[s];
  end

  assign input_error_o = (cand_pop_o && header_error) || record_error[0] || record_error[1];

  // ==========================================================================
  // Root clocks
  // ==========================================================================

  // A waiting candidate, the refresh strobe and reset open the roots directly. Every other load
  // belongs to a road that was loaded or busy in the cycle before, which wakes the roots from
  // three flops on the free clock, one per copy root. The data root takes their vote.
  (* keep *) logic [2:0] wake_q;
  logic       wake_voted;
  logic       wake_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wake_q <= '0;
    else wake_q <= {3{cand_pop_o || slot_busy_o[0] || slot_busy_o[1]}};
  end

  assign wake_now   = cand_head_i.valid || refresh_i || !rst_ni;
  assign wake_voted = (wake_q[0] & wake_q[1]) | (wake_q[0] & wake_q[2]) | (wake_q[1] & wake_q[2]);

  lul_clock_gate u_root_gate (
      .clk_i        (clk_i),
      .enable_i     (wake_voted || wake_now),
      .test_enable_i(1'b0),
      .clk_o        (root_clk)
  );

  for (genvar k = 0; k < 3; k++) begin : g_copy_root
    lul_clock_gate u_copy_root_gate (
        .clk_i        (clk_i),
        .enable_i     (wake_q[k] || wake_now),
        .test_enable_i(1'b0),
        .clk_o        (copy_root_clk[k])
    );
  end

  // ==========================================================================
  // Chunk choice
  // ==========================================================================

  logic boundary;
  logic granted;
  logic grant_slot;

  assign issuing_last = issuer_q.active && (issuer_q.head || (issuer_q.unit == '1));

  always_comb begin
    for (int s = 0; s < Slots; s++) issuing[s] = issuer_q.active && (issuer_q.slot == 1'(s));
  end

  // An aborted or squashed chunk gives up the rest of its cycles.
  assign boundary   = !issuer_q.active || issuing_last || abort[issuer_q.slot]
                      || squash[issuer_q.slot];
  assign granted = boundary && (ready[0] || ready[1]);
  assign grant_slot = ready[!issuer_q.slot] ? !issuer_q.slot : issuer_q.slot;

  always_comb begin
    for (int s = 0; s < Slots; s++) grant[s] = granted && (grant_slot == 1'(s));
  end

  // ==========================================================================
  // Issue port
  // ==========================================================================

  always_comb begin
    issuer_d      = issuer_q;
    issuer_enable = issuer_q.active || granted;

    if (granted) begin
      issuer_d = '{
          active: 1'b1,
          slot: grant_slot,
          unit: '0,
          head: chunk_head[grant_slot],
          pass: chunk_pass[grant_slot],
          h_src: chunk_h_src[grant_slot]
      };
    end else if (boundary) begin
      issuer_d.active = 1'b0;
    end else begin
      issuer_d.unit = issuer_q.unit + 1'b1;
    end
  end

  lul_tmr_reg #(
      .T         (issuer_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_issuer (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (issuer_enable),
      .refresh_i (refresh_i),
      .d_i       (issuer_d),
      .q_o       (issuer_q)
  );

  always_comb begin
    issue_o                = '0;
    issue_o.valid          = issuer_q.active;
    issue_o.tag.slot       = issuer_q.slot;
    issue_o.tag.gen        = slot_gen[issuer_q.slot];
    issue_o.tag.unit       = issuer_q.unit;
    issue_o.tag.head       = issuer_q.head;
    issue_o.tag.step_first = (issuer_q.unit == '0);
    issue_o.tag.pass       = issuer_q.pass;
    issue_o.tag.rotation   = pass_rotation(issuer_q.pass);
    issue_o.tag.bank       = slot_bank[issuer_q.slot];
    issue_o.tag.h_src      = issuer_q.h_src;
  end

  assign x_o = slot_x[issuer_q.slot];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  // The disable condition reads the asynchronous reset as data, which is harmless here.
  /* verilator lint_off SYNCASYNCNET */

  // A 32-layer road with a third pass on every step retires well within this.
  localparam int unsigned RetireLimit = 4096;

  logic        [QueueDepth-1:0] held_q;
  logic        [QueueDepth-1:0] held_d;
  logic        [           2:0] verdicts_owed_q[Slots];
  int unsigned                  held_count;
  int unsigned                  busy_count;
  logic                         retire_waiting;

  assign held_count     = $countones(held_q);
  assign busy_count     = 32'(slot_busy_o[0]) + 32'(slot_busy_o[1]);
  assign retire_waiting = retire_o.valid && !retire_ready_i;

  // entries between pop and release
  always_comb begin
    held_d = held_q;
    if (release_o.valid) held_d[release_o.entry] = 1'b0;
    if (cand_pop_o) held_d[cand_head_i.entry] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else if (cand_pop_o || release_o.valid) held_q <= held_d;
  end

  // verdicts owed per slot, one per step, head or third pass whose last pass has issued
  for (genvar s = 0; s < Slots; s++) begin : g_owed
    logic owe;
    logic pay;

    assign owe = issuing[s] && issuing_last && !abort[s] && !squash[s]
                 && (issuer_q.pass == LastPass || issuer_q.pass == ThirdPass);
    assign pay = verdict_i.valid && (verdict_i.slot == 1'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) verdicts_owed_q[s] <= '0;
      else if (load[s] || abort[s] || squash[s]) verdicts_owed_q[s] <= '0;
      else if (owe != pay)
        verdicts_owed_q[s] <= owe ? verdicts_owed_q[s] + 3'd1 : verdicts_owed_q[s] - 3'd1;
    end

    one_verdict_per_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pay |-> verdicts_owed_q[s] != '0)
    else $error("verdict for slot %0d without an open step", s);

    verdict_for_running_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pay |-> slot_running[s])
    else $error("verdict for slot %0d while it runs no road", s);
  end

  // Every load owes one release, and an abort owes it too until the retire
  // is taken.
  for (genvar s = 0; s < Slots; s++) begin : g_release
    logic release_owed_q;
    logic aborted_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        release_owed_q <= 1'b0;
        aborted_q      <= 1'b0;
      end else begin
        if (load[s]) release_owed_q <= 1'b1;
        else if (retire_accept[s]) release_owed_q <= 1'b0;
        if (abort[s]) aborted_q <= 1'b1;
        else if (retire_accept[s]) aborted_q <= 1'b0;
      end
    end

    loaded_slot_retires :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load[s] |-> ##[1:RetireLimit] slot_retire[s].valid)
    else $error("slot %0d loaded and not retired within %0d cycles", s, RetireLimit);

    release_once_per_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni) retire_accept[s] |-> release_owed_q)
    else $error("slot %0d released an entry it does not hold", s);

    released_before_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load[s] |-> !release_owed_q || retire_accept[s])
    else $error("slot %0d loaded before its entry was released", s);

    aborted_road_retires :
    assert property (@(posedge clk_i) disable iff (!rst_ni) abort[s] |=> slot_retire[s].valid)
    else $error("slot %0d aborted a road without retiring it", s);

    aborted_road_released :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load[s] |-> !aborted_q || retire_accept[s])
    else $error("slot %0d reloaded before its aborted road released its entry", s);

    aborted_road_stays :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      aborted_q && !retire_accept[s] |=> aborted_q && slot_retire[s].valid)
    else $error("slot %0d left the retire of an aborted road untaken", s);
  end

  popped_entry_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_pop_o |-> !held_q[cand_head_i.entry])
  else $error("entry %0d popped twice", cand_head_i.entry);

  released_entry_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_o.valid |-> held_q[release_o.entry])
  else $error("entry %0d released without a pop", release_o.entry);

  held_matches_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_count == busy_count)
  else $error("held entries differ from busy slots");

  pop_needs_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_pop_o |-> cand_head_i.valid)
  else $error("pop without a waiting candidate");

  no_issue_from_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_o.valid |-> slot_running[issue_o.tag.slot])
  else $error("issue from slot %0d, which runs no road", issue_o.tag.slot);

  issue_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o.valid |-> !$isunknown(issue_o))
  else $error("issue with unknown bits");

  x_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o.valid |-> !$isunknown(x_o))
  else $error("x with unknown bits");

  retire_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_waiting |=> $stable(retire_o))
  else $error("retire changed before it was taken");

  retire_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_o.valid |-> !$isunknown(retire_o))
  else $error("retire with unknown bits");

  // The wake flops are voted here, so one upset of them does not fire the checks.
  logic tmr_load;

  assign tmr_load = u_retire_slot.enable_i || u_read.enable_i || u_record_tag.enable_i
                    || u_issuer.enable_i;

  copy_roots_open_on_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tmr_load |-> wake_voted || wake_now)
  else $error("TMR register loaded behind closed copy roots");

  root_open_on_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q.valid |-> wake_voted || wake_now)
  else $error("record register loaded behind a closed root");

  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
