// ============================================================================
// lul_sequencer_slot.sv : road context of one sequencer slot
// ============================================================================

module lul_sequencer_slot
  import lul_pkg::*;
#(
    parameter lul_cfg_t    Cfg       = LulCfgBarrel,
    parameter int unsigned Index     = 0,
    parameter type         verdict_t = lul_pkg::lul_verdict_t,
    parameter type         retire_t  = lul_pkg::lul_retire_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          refresh_i,
    // candidate load
    input  logic                          load_i,
    input  logic                          load_error_i,
    input  logic         [EntryWidth-1:0] load_entry_i,
    // verilator lint_off UNUSEDSIGNAL
    // The header parity is checked in the sequencer before the load.
    input  lul_header_t                   load_header_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          bank_active_i,
    // record prefetch
    output logic                          fetch_request_o,
    output logic         [LayerWidth-1:0] fetch_layer_o,
    input  logic                          fetch_grant_i,
    input  logic                          record_pending_i,
    input  logic                          record_valid_i,
    input  lul_record_t                   record_i,
    input  logic         [LayerWidth-1:0] record_layer_i,
    output logic                          record_error_o,
    // schedule
    output logic                          ready_o,
    output logic                          chunk_head_o,
    output logic         [           1:0] chunk_pass_o,
    output lul_hsrc_e                     chunk_h_src_o,
    input  logic                          grant_i,
    input  logic                          issuing_i,
    input  logic                          issuing_last_i,
    input  logic                          issuing_head_i,
    input  logic         [           1:0] issuing_pass_i,
    // verdicts and retire
    input  verdict_t                      verdict_i,
    output logic                          verdict_due_o,
    output logic                          abort_o,
    output logic                          squash_o,
    output retire_t                       retire_o,
    input  logic                          retire_accept_i,
    // state
    output logic                          free_o,
    output logic                          running_o,
    output logic                          busy_o,
    output logic                          bank_o,
    output logic         [           1:0] gen_o,
    output logic         [EntryWidth-1:0] entry_o,
    output lul_x_vec_t                    x_o
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================

  // Pass 0 always exists, the end-cap build adds pass 1 on the same copy.
  localparam logic [1:0] LastPass = (Cfg.copies > 1) ? 2'd0 : 2'd1;
  localparam logic [1:0] ThirdPass = 2'd2;

  // Pass 0 of the next step may issue no earlier than four cycles after unit 7 of the last pass.
  localparam logic [2:0] StepGap = 3'd2;

  // After a third pass the next chunk waits for the vote, which it reads from the committed state.
  localparam logic [2:0] VoteGap = 3'd4;

  // The verdict of a step or head comes five cycles after its last issue cycle.
  localparam int unsigned VerdictDelay = 5;

  typedef enum logic [1:0] {
    SlotFree   = 2'd0,
    SlotRun    = 2'd1,
    SlotDrain  = 2'd2,
    SlotRetire = 2'd3
  } slot_state_e;

  typedef struct packed {
    slot_state_e state;
    logic [1:0]  pass;        // pass of the next chunk
    logic        head_phase;  // the next chunk with pass > 0 belongs to the head
    logic        first;       // nothing issued yet for this road
    logic        ahead;       // the current step started before the previous step's verdict
    logic        replay;      // the current step was squashed and issues again from pass 0
    logic        rerun;       // a third pass is pending or was the last chunk granted
  } control_t;

  typedef struct packed {
    logic [2:0]              hold;  // cycles left before the next step may be chosen
    logic [VerdictDelay-1:0] due;   // verdicts owed, bit i arrives in VerdictDelay-1-i cycles
  } timer_t;

  typedef struct packed {
    logic [EntryWidth-1:0]    entry;
    logic                     bank;
    logic                     config_error;
    logic [CountWidth-1:0]    hit_count;
    logic [RoadWidth-1:0]     road;
    logic [CrossingWidth-1:0] crossing;
  } road_t;

  typedef struct packed {
    logic                  corrected;
    logic                  uncorrectable;
    logic                  param_error;
    logic                  input_error;
    logic                  decision;
    logic [ScoreWidth-1:0] score;
  } outcome_t;

  typedef struct packed {
    logic [LayerWidth-1:0] layer;
    logic                  ht;
    logic [TotWidth-1:0]   tot;
    logic [DriftWidth-1:0] drift;
  } step_input_t;

  typedef struct packed {
    logic        next_valid;
    step_input_t next;
    step_input_t current;
    step_input_t previous;    // step before the current one, rerun if the current one is squashed
  } records_t;

  typedef struct packed {
    logic       ready;
    logic       head;
    logic [1:0] pass;
    lul_hsrc_e  h_src;
  } chunk_t;

  // next chunk offered from a control state, with the abort and squash of the cycle
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chunk_t chunk_of(control_t control, logic abort_now, logic squash_now,
                                      logic more, logic record_ok, logic hold_done,
                                      logic issue_busy);
  /* verilator lint_on UNUSEDSIGNAL */
    chunk_t chunk;
    chunk.pass  = control.pass;
    chunk.head  = (control.pass == 2'd0) ? !(more || control.replay) : control.head_phase;
    chunk.h_src = (control.pass == 2'd0 && !control.first && !control.rerun) ? HSrcLatest
                                                                               : HSrcCommitted;
    chunk.ready = (control.state == SlotRun) && !abort_now && (squash_now || hold_done);
    if (control.pass == 2'd0 && !chunk.head && !control.replay && !record_ok) chunk.ready = 1'b0;
    if (issue_busy && !squash_now) chunk.ready = 1'b0;
    return chunk;
  endfunction

  // lowest set bit of a layer mask
  function automatic logic [LayerWidth-1:0] lowest_layer(logic [Layers-1:0] mask);
    lowest_layer = '0;
    for (int l = Layers - 1; l >= 0; l--) begin
      if (mask[l]) lowest_layer = LayerWidth'(l);
    end
  endfunction

  // ==========================================================================
  // State registers
  // ==========================================================================

  control_t              control_q;
  control_t              control_v;
  control_t              control_clean;
  control_t              control_squash;
  chunk_t                chunk_clean;
  chunk_t                chunk_mismatch;
  chunk_t                chunk;
  logic                  issue_busy;
  control_t              control_d;
  timer_t                timer_q;
  timer_t                timer_d;
  road_t                 road_q;
  road_t                 road_d;
  outcome_t              outcome_q;
  outcome_t              outcome_d;
  records_t              records_q;
  records_t              records_d;
  logic     [Layers-1:0] pending_q;
  logic     [Layers-1:0] pending_d;
  logic     [       1:0] gen_q;
  logic     [       1:0] gen_d;
  logic                  control_enable;
  logic                  timer_enable;
  logic                  outcome_enable;
  logic                  records_enable;
  logic                  pending_enable;
  logic                  gen_enable;
  logic     [       2:0] copy_root_clk;

  // ==========================================================================
  // Root clocks
  // ==========================================================================

  // Every register of the slot is a TMR copy, so the slot has copy roots and no data root. A
  // load, the refresh strobe and reset open them directly. Every other load belongs to a road
  // that was loaded or busy in the cycle before, which wakes copy k from wake flop k on the free
  // clock.
  (* keep *) logic [2:0] wake_q;
  logic       wake_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wake_q <= '0;
    else wake_q <= {3{load_i || busy_o}};
  end

  assign wake_now = load_i || refresh_i || !rst_ni;

  for (genvar k = 0; k < 3; k++) begin : g_copy_root
    lul_clock_gate u_copy_root_gate (
        .clk_i        (clk_i),
        .enable_i     (wake_q[k] || wake_now),
        .test_enable_i(1'b0),
        .clk_o        (copy_root_clk[k])
    );
  end

  // ==========================================================================
  // TMR registers
  // ==========================================================================

  lul_tmr_reg #(
      .T         (control_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_control (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (control_enable),
      .refresh_i (refresh_i),
      .d_i       (control_d),
      .q_o       (control_q)
  );

  lul_tmr_reg #(
      .T         (timer_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_timer (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (timer_enable),
      .refresh_i (refresh_i),
      .d_i       (timer_d),
      .q_o       (timer_q)
  );

  lul_tmr_reg #(
      .T         (road_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_road (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (load_i),
      .refresh_i (refresh_i),
      .d_i       (road_d),
      .q_o       (road_q)
  );

  lul_tmr_reg #(
      .T         (outcome_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_outcome (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (outcome_enable),
      .refresh_i (refresh_i),
      .d_i       (outcome_d),
      .q_o       (outcome_q)
  );

  lul_tmr_reg #(
      .T         (records_t),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_records (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (records_enable),
      .refresh_i (refresh_i),
      .d_i       (records_d),
      .q_o       (records_q)
  );

  lul_tmr_reg #(
      .T         (logic [Layers-1:0]),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_pending (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (pending_enable),
      .refresh_i (refresh_i),
      .d_i       (pending_d),
      .q_o       (pending_q)
  );

  lul_tmr_reg #(
      .T         (logic [1:0]),
      .ResetValue('0),
      .CopyClocks(1'b1)
  ) u_gen (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (gen_enable),
      .refresh_i (refresh_i),
      .d_i       (gen_d),
      .q_o       (gen_q)
  );

  // ==========================================================================
  // Events of the cycle
  // ==========================================================================

  logic        running;
  logic        retiring;
  logic        record_arrival;
  logic        record_error;
  step_input_t record_input;
  logic        verdict_hit;
  logic        verdict_due;
  logic        verdict_lost;
  logic        verdict_early_head;
  logic        abort_clean;
  logic        abort_mismatch;
  logic        squash_mismatch;
  logic        abort;
  logic        squash;
  logic        head_done;
  logic        retire_leave;
  logic        more_steps;
  logic        record_ready;
  logic        closing_pass;
  logic        step_start;
  logic        step_consume;
  logic        chunk_done;

  assign running        = (control_q.state == SlotRun) || (control_q.state == SlotDrain);
  assign retiring       = (control_q.state == SlotRetire);
  assign retire_leave   = retiring && retire_accept_i;

  // record return, even parity over the 13 bits
  assign record_arrival = record_valid_i && (control_q.state == SlotRun);
  assign record_error   = record_arrival && (^record_i);

  always_comb begin
    record_input.layer = record_layer_i;
    record_input.ht    = record_i.ht;
    record_input.tot   = record_i.tot;
    record_input.drift = record_i.drift;
  end

  // A verdict is taken only in the cycle in which one is due. A verdict outside it comes from a
  // repeated result and is ignored, and a missing one is taken as lost state. A mismatch after a
  // third pass is a double fault, after the first compare it asks for a rerun.
  assign verdict_due = timer_q.due[VerdictDelay-1] && running;
  assign verdict_hit = verdict_i.valid && (verdict_i.slot == 1'(Index)) && verdict_due;
  assign verdict_lost = verdict_due && !verdict_hit;
  assign verdict_early_head = verdict_hit && verdict_i.head && (control_q.state != SlotDrain);

  // The mismatch bit comes last, from the full compare in the fault manager.
  // Abort, squash and the next chunk are therefore formed for both of its
  // values and selected by it at the end.
  assign abort_clean = verdict_lost || (verdict_hit && verdict_i.param_error) || verdict_early_head
                       || record_error;
  assign abort_mismatch = abort_clean || (verdict_hit && control_q.rerun);
  assign squash_mismatch = verdict_hit && !abort_mismatch;

  assign abort = verdict_i.mismatch ? abort_mismatch : abort_clean;
  assign squash = verdict_i.mismatch && squash_mismatch;
  assign head_done = verdict_hit && verdict_i.head && !abort && !squash;

  // ==========================================================================
  // Next chunk
  // ==========================================================================

  // A squash turns the slot to the third pass in the verdict cycle, so it can be granted at once.
  always_comb begin
    control_clean = control_q;
    if (verdict_hit) control_clean.ahead = 1'b0;
    control_squash            = control_q;
    control_squash.state      = SlotRun;
    control_squash.pass       = ThirdPass;
    control_squash.head_phase = verdict_i.head;
    control_squash.ahead      = 1'b0;
    control_squash.replay     = control_q.ahead;
    control_squash.rerun      = 1'b1;
  end

  assign control_v = squash ? control_squash : control_clean;

  // A read in flight counts as a step still to come.
  assign more_steps   = records_q.next_valid || record_pending_i || record_valid_i || (|pending_q);
  assign record_ready = records_q.next_valid || (record_arrival && !record_error);

  // Only a later pass of the same step may follow its own chunk without a gap.
  always_comb begin
    issue_busy = 1'b0;
    if (issuing_i
        && !(issuing_last_i && control_q.pass == 2'd1 && !control_q.head_phase)) begin
      issue_busy = 1'b1;
    end
  end

  always_comb begin
    chunk_clean = chunk_of(control_clean, abort_clean, 1'b0, more_steps, record_ready,
                           timer_q.hold == '0, issue_busy);
    chunk_mismatch = chunk_of(squash_mismatch ? control_squash : control_clean, abort_mismatch,
                              squash_mismatch, more_steps, record_ready, timer_q.hold == '0,
                              issue_busy);
    chunk = verdict_i.mismatch ? chunk_mismatch : chunk_clean;
  end

  assign ready_o       = chunk.ready;
  assign chunk_head_o  = chunk.head;
  assign chunk_pass_o  = chunk.pass;
  assign chunk_h_src_o = chunk.h_src;

  assign closing_pass = (control_v.pass == LastPass) || (control_v.pass == ThirdPass);
  assign step_start = grant_i && (control_v.pass == 2'd0) && !chunk_head_o;
  assign step_consume = step_start && !control_v.replay;
  assign chunk_done = issuing_i && issuing_last_i
                      && (issuing_pass_i == LastPass || issuing_pass_i == ThirdPass);

  // ==========================================================================
  // Control
  // ==========================================================================

  always_comb begin
    control_d      = control_v;
    control_enable = verdict_hit;

    if (load_i) begin
      control_d       = '0;
      control_d.state = load_error_i ? SlotRetire : SlotRun;
      control_d.first = 1'b1;
      control_enable  = 1'b1;
    end else begin
      if (grant_i) begin
        control_d.pass       = closing_pass ? 2'd0 : control_v.pass + 2'd1;
        control_d.head_phase = chunk_head_o;
        control_d.first      = 1'b0;
        if (control_v.pass != ThirdPass) control_d.rerun = 1'b0;
        if (chunk_head_o && closing_pass) control_d.state = SlotDrain;
        if (step_start) begin
          control_d.ahead  = (|timer_q.due) && !verdict_hit;
          control_d.replay = 1'b0;
        end
        control_enable = 1'b1;
      end
      if (running && (abort || head_done)) begin
        control_d.state = SlotRetire;
        control_enable  = 1'b1;
      end
      if (retire_leave) begin
        control_d.state = SlotFree;
        control_enable  = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Step gap and verdict timers
  // ==========================================================================

  // A squash drops the verdict of a head issued ahead, because its results are dropped too.
  always_comb begin
    timer_d = timer_q;
    if (timer_q.hold != '0) timer_d.hold = timer_q.hold - 3'd1;
    timer_d.due = {timer_q.due[VerdictDelay-2:0], chunk_done};
    if (chunk_done && !issuing_head_i) begin
      timer_d.hold = (issuing_pass_i == ThirdPass) ? VoteGap : StepGap;
    end
    if (load_i || abort || squash) timer_d = '0;
    timer_enable = load_i || abort || squash || chunk_done || (timer_q.hold != '0)
                   || (|timer_q.due);
  end

  // ==========================================================================
  // Generation
  // ==========================================================================

  // Roads that issued nothing leave the generation alone, so four changes take longer than
  // any result stays in flight.
  always_comb begin
    gen_d      = gen_q + 2'd1;
    gen_enable = (load_i && !load_error_i) || (running && abort && !control_q.first) || squash;
  end

  // ==========================================================================
  // Road and outcome
  // ==========================================================================

  always_comb begin
    road_d = '{
        entry: load_entry_i,
        bank: bank_active_i,
        config_error: load_header_i.config_error,
        hit_count: load_header_i.hit_count,
        road: load_header_i.road,
        crossing: load_header_i.crossing
    };
  end

  always_comb begin
    outcome_d      = outcome_q;
    outcome_enable = 1'b0;

    if (load_i) begin
      outcome_d             = '0;
      outcome_d.input_error = load_error_i;
      outcome_enable        = 1'b1;
    end else if (running) begin
      if (verdict_hit && verdict_i.corrected) begin
        outcome_d.corrected = 1'b1;
        outcome_enable      = 1'b1;
      end
      if (abort) begin
        outcome_d.uncorrectable = outcome_q.uncorrectable || verdict_lost || verdict_early_head
                                  || (verdict_hit && verdict_i.mismatch);
        outcome_d.param_error = outcome_q.param_error || (verdict_hit && verdict_i.param_error);
        outcome_d.input_error = outcome_q.input_error || record_error;
        outcome_d.score = '0;
        outcome_d.decision = 1'b0;
        outcome_enable = 1'b1;
      end else if (head_done) begin
        outcome_d.score    = verdict_i.score;
        outcome_d.decision = verdict_i.decision;
        outcome_enable     = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Records and prefetch
  // ==========================================================================

  always_comb begin
    fetch_request_o = (control_q.state == SlotRun) && !abort && !records_q.next_valid
                      && !record_pending_i && !record_valid_i && (|pending_q);
    fetch_layer_o = lowest_layer(pending_q);
  end

  // The load reads the lowest layer at once, the rest waits in the pending mask.
  always_comb begin
    pending_d      = pending_q & (pending_q - Layers'(1));
    pending_enable = fetch_grant_i;
    if (load_i) begin
      pending_d      = load_header_i.mask & (load_header_i.mask - Layers'(1));
      pending_enable = 1'b1;
    end
  end

  // A step may start on the record returning in the same cycle. A replayed step keeps its record.
  always_comb begin
    records_d      = records_q;
    records_enable = 1'b0;

    if (load_i) begin
      records_d.next_valid = 1'b0;
      records_enable       = 1'b1;
    end else begin
      if (step_consume) begin
        records_d.previous   = records_q.current;
        records_d.current    = records_q.next_valid ? records_q.next : record_input;
        records_d.next_valid = 1'b0;
        records_enable       = 1'b1;
      end
      if (record_arrival && !record_error && !(step_consume && !records_q.next_valid)) begin
        records_d.next       = record_input;
        records_d.next_valid = 1'b1;
        records_enable       = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  step_input_t issued_input;

  // The third pass of a step whose successor was squashed takes the older record.
  assign issued_input = (control_q.rerun && control_q.replay) ? records_q.previous
                                                              : records_q.current;

  always_comb begin
    x_o[0] = ActWidth'({issued_input.drift, 4'b0});
    x_o[1] = ActWidth'({issued_input.tot, 3'b0});
    x_o[2] = ActWidth'({issued_input.ht, 8'b0});
    x_o[3] = ActWidth'({issued_input.layer, 4'b0});
  end

  always_comb begin
    retire_o               = '0;
    retire_o.valid         = retiring;
    retire_o.bank          = road_q.bank;
    retire_o.corrected     = outcome_q.corrected;
    retire_o.uncorrectable = outcome_q.uncorrectable;
    retire_o.param_error   = outcome_q.param_error;
    retire_o.input_error   = outcome_q.input_error;
    retire_o.config_error  = road_q.config_error;
    retire_o.decision      = outcome_q.decision;
    retire_o.score         = outcome_q.score;
    retire_o.hit_count     = road_q.hit_count;
    retire_o.road          = road_q.road;
    retire_o.crossing      = road_q.crossing;
  end

  assign verdict_due_o  = verdict_due;
  assign abort_o        = running && abort;
  assign squash_o       = squash;
  assign record_error_o = record_error;
  assign free_o         = (control_q.state == SlotFree);
  assign running_o      = running;
  assign busy_o         = (control_q.state != SlotFree);
  assign bank_o         = road_q.bank;
  assign gen_o          = gen_q;
  assign entry_o        = road_q.entry;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  // The disable condition reads the asynchronous reset as data, which is harmless here.
  /* verilator lint_off SYNCASYNCNET */

  logic retire_waiting;

  assign retire_waiting = retiring && !retire_accept_i;

  load_only_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> free_o || retire_leave)
  else $error("slot %0d loaded while busy", Index);

  grant_only_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> ready_o)
  else $error("slot %0d granted while not ready", Index);

  issue_only_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issuing_i |-> running)
  else $error("slot %0d issued while free or retiring", Index);

  read_grant_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_grant_i |-> fetch_request_o)
  else $error("slot %0d read granted without a request", Index);

  step_has_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_consume |-> record_ready)
  else $error("slot %0d started a step without its record", Index);

  mismatch_reruns_or_aborts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    verdict_hit && verdict_i.mismatch |-> abort_o || squash)
  else $error("slot %0d let a mismatch pass", Index);

  squash_leads_to_third_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    squash |=> control_q.rerun && control_q.state != SlotRetire)
  else $error("slot %0d squashed without a third pass", Index);

  double_fault_aborts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    verdict_hit && control_q.rerun && verdict_i.mismatch |-> abort_o)
  else $error("slot %0d went on after a double fault", Index);

  corrected_only_after_third_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    verdict_hit && verdict_i.corrected |-> control_q.rerun)
  else $error("slot %0d took a corrected verdict without a third pass", Index);

  third_pass_after_squash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_i && chunk_pass_o == ThirdPass |-> control_v.rerun)
  else $error("slot %0d granted a third pass without a mismatch", Index);

  retire_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_waiting |=> $stable(retire_o))
  else $error("slot %0d retire changed while waiting", Index);

  // The wake flops are voted here, so one upset of them does not fire the check.
  logic wake_voted;
  logic tmr_load;

  assign wake_voted = (wake_q[0] & wake_q[1]) | (wake_q[0] & wake_q[2]) | (wake_q[1] & wake_q[2]);
  assign tmr_load   = control_enable || timer_enable || load_i || outcome_enable || records_enable
                      || pending_enable || gen_enable;

  copy_roots_open_on_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tmr_load |-> wake_voted || wake_now)
  else $error("slot %0d loaded a TMR register behind closed copy roots", Index);

  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
