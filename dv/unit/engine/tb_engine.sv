// ============================================================================
// tb_engine.sv : sequencer and fault manager on a behavioural datapath
// ============================================================================

module tb_engine;
  import lul_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned Builds = 2;
  localparam int unsigned MaxCands = 1024;
  localparam int unsigned RandomCands = 240;
  localparam int unsigned StreamRoads = 12;
  localparam int unsigned StuckRoads = 16;
  localparam int unsigned Timeout = 400000;
  localparam int unsigned MaxErrors = 50;

  // A voted step of a lone road starts its successor this many cycles later than a clean one.
  localparam int RerunCycles = 15;

  // fault kinds placed on a candidate
  localparam int FaultNone = 0;
  localparam int FaultFirst = 1;  // one wrong first result
  localparam int FaultHead = 2;  // one wrong first head result
  localparam int FaultParam = 3;
  localparam int FaultHeader = 4;
  localparam int FaultRecord = 5;
  localparam int FaultDrop = 6;  // one first result lost
  localparam int FaultLost = 7;  // the result that closes the step lost everywhere
  localparam int FaultThirdOnly = 8;  // planted on a third pass that never runs
  localparam int FaultRepeat = 9;  // input 0 wrong on its first and third pass, other values
  localparam int FaultTwin = 10;  // barrel: copy 0 wrong twice with the same value
  localparam int FaultDoubleFirst = 11;  // both first results wrong, different values
  localparam int FaultDoubleThird = 12;  // one first result and the third result wrong
  localparam int FaultHeadDouble = 13;  // both first head results wrong
  localparam int FaultStuck = 14;  // permanent fault of copy 0 that depends on the rotation
  localparam int FaultStuckAll = 15;  // permanent fault that no rotation escapes
  localparam int FaultExtra = 16;  // copy 0 repeats a closing result in its next idle cycle
  localparam int FaultKinds = 17;

  // expected end of a road
  localparam int EndClean = 0;
  localparam int EndCorrected = 1;
  localparam int EndDouble = 2;
  localparam int EndLost = 3;
  localparam int EndParam = 4;
  localparam int EndInput = 5;

  // result inputs: barrel A1, B1, RA, RB; end-cap P1, P2, R
  localparam int FaultInputs = 4;

  typedef logic [ActWidth+CellWidth-1:0] cell_mask_t;
  typedef logic [ScoreWidth-1:0] head_mask_t;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int          cycle = 0;
  int          errors       [Builds];
  int unsigned passed       [Builds];
  int unsigned extras_sent  [Builds];
  bit          finished     [Builds];

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // ==========================================================================
  // Behavioural model of one LSTM unit and of the head
  // ==========================================================================

  // Any mixing of every input will do, the test checks routing and timing, not arithmetic.
  function automatic logic [ActWidth+CellWidth-1:0] unit_step(
      int unsigned unit, lul_x_vec_t x, lul_h_vec_t h, logic [CellWidth-1:0] c);
    logic [31:0] acc;
    acc = unit * 17 + 32'(c) * 13 + 32'(x[0]) * 3 + 32'(x[1]) * 5 + 32'(x[2]) * 7 + 32'(x[3]) * 11;
    for (int j = 0; j < Units; j++) acc += 32'(h[j]) * (2 * j + unit + 1);
    return {acc[9:0] ^ acc[19:10], acc[11:0] ^ {c[5:0], c[11:6]}};
  endfunction

  function automatic logic [ScoreWidth-1:0] head_score(lul_h_vec_t h);
    logic [31:0] acc;
    acc = 32'd5;
    for (int j = 0; j < Units; j++) acc += 32'(h[j]) * (j + 3);
    return acc[7:0] ^ acc[15:8];
  endfunction

  function automatic lul_x_vec_t step_x(lul_record_t record, int layer);
    lul_x_vec_t x;
    x[0] = ActWidth'(record.drift) * 16;
    x[1] = ActWidth'(record.tot) * 8;
    x[2] = ActWidth'(record.ht) * 256;
    x[3] = ActWidth'(layer) * 16;
    return x;
  endfunction

  // three different single-bit masks
  function automatic void pick_bits(int width, output int bits[3]);
    bits[0] = $urandom_range(width - 1);
    do bits[1] = $urandom_range(width - 1); while (bits[1] == bits[0]);
    do bits[2] = $urandom_range(width - 1); while (bits[2] == bits[0] || bits[2] == bits[1]);
  endfunction

  // ==========================================================================
  // One test bench per build
  // ==========================================================================

  for (genvar build = 0; build < Builds; build++) begin : g_build
    localparam lul_cfg_t Cfg = (build == 0) ? LulCfgBarrel : LulCfgEndcap;
    localparam int Copies = Cfg.copies;
    localparam int LastPass = (Copies > 1) ? 0 : 1;
    localparam int IssuesPerStep = 8 * (LastPass + 1);
    localparam int StepPeriod = (Copies > 1) ? 11 : 19;
    localparam int PairPeriod = 2 * IssuesPerStep;
    localparam int RoadCycles = (Copies > 1) ? 266 : 533;

    // ------------------------------------------------------------------------
    // Units under test
    // ------------------------------------------------------------------------

    lul_cand_head_t                           cand_head;
    logic                                     cand_pop;
    lul_record_read_t                         record_read;
    lul_record_word_t                         record_data;
    lul_release_t                             release_entry;
    logic                                     bank_active;
    lul_issue_t                               issue;
    lul_x_vec_t                               x_vec;
    logic             [ Slots-1:0][      1:0] slot_gen;
    logic                                     road_start_valid;
    logic                                     road_start_slot;
    lul_verdict_t                             verdict;
    logic             [ Slots-1:0]            verdict_due;
    logic             [           7:0]        threshold;
    lul_retire_t                              retire;
    logic                                     retire_ready;
    logic             [ Slots-1:0]            slot_busy;
    logic             [ Slots-1:0]            slot_bank;
    logic                                     input_error;
    lul_result_t      [Copies-1:0]            result;
    lul_h_vec_t       [ Slots-1:0]            h_committed;
    lul_c_vec_t       [ Slots-1:0]            c_committed;
    lul_h_vec_t       [Copies-1:0][Slots-1:0] h_latest;
    logic                                     mismatch;
    logic                                     corrected_first;
    logic                                     corrected_second;
    logic                                     double_fault;

    lul_sequencer #(
        .Cfg(Cfg)
    ) u_sequencer (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .refresh_i         (cycle % 64 == 63),
        .cand_head_i       (cand_head),
        .cand_pop_o        (cand_pop),
        .record_read_o     (record_read),
        .record_data_i     (record_data),
        .release_o         (release_entry),
        .bank_active_i     (bank_active),
        .issue_o           (issue),
        .x_o               (x_vec),
        .slot_gen_o        (slot_gen),
        .road_start_valid_o(road_start_valid),
        .road_start_slot_o (road_start_slot),
        .verdict_i         (verdict),
        .verdict_due_o     (verdict_due),
        .retire_o          (retire),
        .retire_ready_i    (retire_ready),
        .slot_busy_o       (slot_busy),
        .slot_bank_o       (slot_bank),
        .input_error_o     (input_error)
    );

    lul_fault_manager #(
        .Cfg(Cfg)
    ) u_fault_manager (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .refresh_i         (cycle % 64 == 31),
        .result_i          (result),
        .slot_gen_i        (slot_gen),
        .road_start_valid_i(road_start_valid),
        .road_start_slot_i (road_start_slot),
        .verdict_due_i     (verdict_due),
        .threshold_i       (threshold),
        .h_committed_o     (h_committed),
        .c_committed_o     (c_committed),
        .h_latest_o        (h_latest),
        .verdict_o         (verdict),
        .mismatch_o        (mismatch),
        .corrected_first_o (corrected_first),
        .corrected_second_o(corrected_second),
        .double_fault_o    (double_fault)
    );

    // ------------------------------------------------------------------------
    // Candidates, planted faults and expected outcome
    // ------------------------------------------------------------------------

    lul_header_t                     cand_header              [  MaxCands];
    lul_record_word_t                cand_words               [  MaxCands] [RecordWords];
    int                              cand_steps               [  MaxCands];
    int                              fault_kind               [  MaxCands];
    int                              fault_layer              [  MaxCands];
    int                              fault_unit               [  MaxCands];
    int                              fault_order              [  MaxCands];
    cell_mask_t                      step_flip                [  MaxCands] [FaultInputs];
    head_mask_t                      head_flip                [  MaxCands] [FaultInputs];
    bit                              step_drop                [  MaxCands] [FaultInputs];
    bit                              step_param               [  MaxCands];
    cell_mask_t                      stuck_flip               [  MaxCands] [          3];
    head_mask_t                      stuck_head               [  MaxCands] [          3];
    int                              expect_end               [  MaxCands];
    int                              expect_pulses            [  MaxCands] [          4];
    int                              seen_pulses              [  MaxCands] [          4];
    logic             [ScoreWidth-1:0] ref_head               [  MaxCands];
    logic             [           7:0] issue_threshold        [  MaxCands];
    logic             [           7:0] verdict_threshold      [  MaxCands];
    logic                            popped_bank              [  MaxCands];
    int                              released                 [  MaxCands];
    int                              pop_cycle                [  MaxCands];
    int                              retire_cycle             [  MaxCands];
    int                              issue_count              [  MaxCands];
    int                              submitted = 0;
    int                              retired = 0;
    int                              ends                     [         6];
    int                              pulse_total              [         4];
    int                              input_errors = 0;
    int                              planted_input_errors = 0;
    int                              ready_percent = 100;
    int                              bank_percent = 0;
    int                              arrival_gap = 8;
    int                              threshold_moves = 0;

    // candidate pool
    int                              entry_id                 [QueueDepth];
    int                              wait_list                [         $];
    int                              arrivals                 [         $];
    int                              last_accept = -100;

    // issue log
    typedef struct {
      int cycle;
      int road;
      int slot;
      int unit;
      bit head;
      int pass;
      int layer;
    } issue_entry_t;

    issue_entry_t issue_log[    $];
    int           slot_road[Slots];

    task automatic fail(string message);
      $error("%s: %s", (build == 0) ? "barrel" : "end-cap", message);
      errors[build]++;

      // a broken unit repeats its failure every cycle, so the run ends early
      if (errors[0] + errors[1] >= MaxErrors) begin
        $error("FAIL: stopped after %0d errors", MaxErrors);
        $finish;
      end
    endtask

    task automatic check(bit condition, string message);
      if (condition) passed[build]++;
      else fail(message);
    endtask

    // Expected end and verdict pulses (mismatch, first outvoted, second outvoted, double fault).
    function automatic void expect_outcome(int id);
      int steps = cand_steps[id];
      int where = 0;
      expect_pulses[id] = '{0, 0, 0, 0};
      for (int i = 0; i < FaultInputs; i++) begin
        if (step_flip[id][i] != '0 && i < 2) where = i;
        if (head_flip[id][i] != '0 && i < 2) where = i;
        if (step_drop[id][i] && i < 2) where = i;
      end
      case (fault_kind[id])
        FaultNone, FaultThirdOnly, FaultExtra: expect_end[id] = EndClean;
        FaultFirst, FaultHead, FaultDrop: begin
          expect_end[id] = EndCorrected;
          expect_pulses[id] = '{1, where == 0, where == 1, 0};
        end
        FaultRepeat: begin
          expect_end[id] = (Copies > 1) ? EndCorrected : EndDouble;
          expect_pulses[id] = (Copies > 1) ? '{1, 1, 0, 0} : '{1, 0, 0, 1};
        end
        FaultTwin, FaultDoubleFirst, FaultDoubleThird, FaultHeadDouble, FaultStuckAll: begin
          expect_end[id] = EndDouble;
          expect_pulses[id] = '{1, 0, 0, 1};
        end
        FaultStuck: begin
          expect_end[id] = EndCorrected;
          expect_pulses[id] = '{steps + 1, steps + 1, 0, 0};
        end
        FaultLost: expect_end[id] = EndLost;
        FaultParam: expect_end[id] = EndParam;
        default: expect_end[id] = EndInput;
      endcase
    endfunction

    // Plant the masks of a fault kind on the step at fault_layer, unit fault_unit.
    function automatic void plant(int id, int kind);
      int         cell_bits[3];
      int         head_bits[3];
      int         where;
      cell_mask_t flip     [3];
      head_mask_t hflip    [3];

      pick_bits(ActWidth + CellWidth, cell_bits);
      pick_bits(ScoreWidth, head_bits);
      for (int i = 0; i < 3; i++) begin
        flip[i]  = cell_mask_t'(1) << cell_bits[i];
        hflip[i] = head_mask_t'(1) << head_bits[i];
      end
      where = $urandom_range(1);

      fault_kind[id] = kind;
      step_param[id] = 1'b0;
      for (int i = 0; i < FaultInputs; i++) begin
        step_flip[id][i] = '0;
        head_flip[id][i] = '0;
        step_drop[id][i] = 1'b0;
      end
      for (int r = 0; r < 3; r++) begin
        stuck_flip[id][r] = '0;
        stuck_head[id][r] = '0;
      end

      case (kind)
        FaultFirst: step_flip[id][where] = flip[0];
        FaultHead: head_flip[id][where] = hflip[0];
        FaultParam: step_param[id] = 1'b1;
        FaultDrop: begin
          // End-cap pass 1 closes the step with unit 7, losing it is FaultLost.
          if (Copies == 1 && where == 1) fault_unit[id] = $urandom_range(Units - 2);
          step_drop[id][where] = 1'b1;
        end
        FaultLost: begin
          fault_unit[id]   = Units - 1;
          step_drop[id][1] = 1'b1;
          if (Copies > 1) step_drop[id][0] = 1'b1;
        end
        FaultThirdOnly: step_flip[id][2+$urandom_range(Copies-1)] = flip[0];
        FaultRepeat: begin
          step_flip[id][0] = flip[0];
          step_flip[id][2] = flip[1];
        end
        FaultTwin: begin
          step_flip[id][0] = flip[0];
          step_flip[id][2] = flip[0];
        end
        FaultDoubleFirst: begin
          step_flip[id][0] = flip[0];
          step_flip[id][1] = flip[1];
        end
        FaultDoubleThird: begin
          step_flip[id][1] = flip[0];
          step_flip[id][2] = flip[1];
          // Both barrel copies wrong on the third pass, with the same or with other values.
          if (Copies > 1) step_flip[id][3] = $urandom_range(1) ? flip[1] : flip[2];
        end
        FaultHeadDouble: begin
          head_flip[id][0] = hflip[0];
          head_flip[id][1] = hflip[1];
        end
        FaultStuck: begin
          stuck_flip[id][0] = flip[0];
          stuck_head[id][0] = hflip[0];
          if (Copies > 1) begin
            stuck_flip[id][1] = flip[1];
            stuck_head[id][1] = hflip[1];
          end
        end
        FaultStuckAll: begin
          for (int r = 0; r < 3; r++) begin
            stuck_flip[id][r] = (Copies > 1) ? flip[0] : flip[r];
            stuck_head[id][r] = (Copies > 1) ? hflip[0] : hflip[r];
          end
        end
        default: ;
      endcase
      expect_outcome(id);
    endfunction

    // Build a candidate with random records on the layers of the mask.
    task automatic make_candidate(input logic [Layers-1:0] mask, input int kind, output int id);
      lul_record_t                          records[Layers];
      int                                   order  [     $];
      logic        [         CellWidth-1:0] c      [ Units];
      lul_h_vec_t                           h;
      logic        [ActWidth+CellWidth-1:0] next;

      id = submitted;
      submitted++;
      for (int l = 0; l < Layers; l++) begin
        records[l] = '0;
        if (mask[l]) begin
          records[l].ht = 1'($urandom);
          records[l].tot = TotWidth'($urandom);
          records[l].drift = DriftWidth'($urandom);
          order.push_back(l);
        end
      end
      cand_steps[id] = order.size();

      if (kind == FaultHeader || kind == FaultRecord) planted_input_errors++;
      fault_order[id] = int'($urandom_range(order.size() - 1));
      fault_layer[id] = order[fault_order[id]];
      fault_unit[id]  = $urandom_range(Units - 1);
      plant(id, kind);

      // even parity, then the planted error
      for (int l = 0; l < Layers; l++) begin
        if (mask[l]) records[l].parity = ^{records[l].ht, records[l].tot, records[l].drift};
      end
      if (kind == FaultRecord) records[fault_layer[id]].parity ^= 1'b1;
      for (int w = 0; w < RecordWords; w++) begin
        for (int r = 0; r < RecordsPerWord; r++) cand_words[id][w][r] = records[4*w+r];
      end

      cand_header[id] = '{
          parity: 1'b0,
          config_error: 1'b0,
          hit_count: CountWidth'($countones(mask)),
          mask: mask,
          road: RoadWidth'($urandom),
          crossing: CrossingWidth'($urandom)
      };
      cand_header[id].parity = ^cand_header[id];
      if (kind == FaultHeader) cand_header[id].parity = !cand_header[id].parity;

      // reference run of the road
      h = '0;
      for (int u = 0; u < Units; u++) c[u] = '0;
      for (int k = 0; k < order.size(); k++) begin
        lul_h_vec_t h_next;
        for (int u = 0; u < Units; u++) begin
          next      = unit_step(u, step_x(records[order[k]], order[k]), h, c[u]);
          h_next[u] = next[ActWidth+CellWidth-1:CellWidth];
          c[u]      = next[CellWidth-1:0];
        end
        h = h_next;
      end
      ref_head[id]     = head_score(h);
      released[id]     = 0;
      issue_count[id]  = 0;
      pop_cycle[id]    = -1;
      retire_cycle[id] = -1;
      seen_pulses[id]  = '{0, 0, 0, 0};
    endtask

    task automatic submit(input logic [Layers-1:0] mask, input int kind, output int id);
      make_candidate(mask, kind, id);
      arrivals.push_back(id);
    endtask

    // Move the planted step fault of a road that has not started yet.
    function automatic void place(int id, int layer, int unit);
      fault_layer[id] = layer;
      fault_unit[id]  = unit;
    endfunction

    task automatic wait_done(string phase);
      int start = cycle;
      while (retired < submitted && cycle - start < Timeout) @(posedge clk);
      check(retired == submitted, $sformatf(
            "%s: %0d of %0d roads retired", phase, retired, submitted));
      repeat (20) @(posedge clk);
    endtask

    // ------------------------------------------------------------------------
    // Candidate pool, record reads, retire and release
    // ------------------------------------------------------------------------

    initial begin
      for (int e = 0; e < QueueDepth; e++) entry_id[e] = -1;
      for (int i = 0; i < 6; i++) ends[i] = 0;
      for (int i = 0; i < 4; i++) pulse_total[i] = 0;
      cand_head    = '0;
      record_data  = '0;
      bank_active  = 1'b0;
      retire_ready = 1'b1;
      threshold    = 8'h80;
    end

    always @(posedge clk) begin
      if (rst_n) begin
        int          id;
        int          free_entry;
        lul_retire_t expect_retire;

        // retire and release
        if (release_entry.valid != (retire.valid && retire_ready)) fail("release without retire");
        if (retire.valid && retire_ready) begin
          id = entry_id[release_entry.entry];
          if (id < 0) begin
            fail($sformatf("release of free entry %0d", release_entry.entry));
          end else begin
            expect_retire           = '0;
            expect_retire.valid     = 1'b1;
            expect_retire.bank      = popped_bank[id];
            expect_retire.hit_count = cand_header[id].hit_count;
            expect_retire.road      = cand_header[id].road;
            expect_retire.crossing  = cand_header[id].crossing;
            case (expect_end[id])
              EndClean: begin
                expect_retire.score    = ref_head[id];
                expect_retire.decision = ref_head[id] >= verdict_threshold[id];
              end
              EndCorrected: begin
                expect_retire.score     = ref_head[id];
                expect_retire.decision  = ref_head[id] >= verdict_threshold[id];
                expect_retire.corrected = 1'b1;
              end
              EndDouble, EndLost: expect_retire.uncorrectable = 1'b1;
              EndParam: expect_retire.param_error = 1'b1;
              default: expect_retire.input_error = 1'b1;
            endcase
            check(retire === expect_retire, $sformatf(
                  "road %0d (fault %0d) retired %p, expected %p",
                  id,
                  fault_kind[id],
                  retire,
                  expect_retire
                  ));
            check(seen_pulses[id] == expect_pulses[id], $sformatf(
                  "road %0d (fault %0d) pulses %p, expected %p",
                  id,
                  fault_kind[id],
                  seen_pulses[id],
                  expect_pulses[id]
                  ));
            if (fault_kind[id] == FaultHeader || (fault_kind[id] == FaultRecord
                                                  && fault_order[id] == 0)) begin
              check(issue_count[id] == 0, $sformatf(
                    "road %0d issued %0d cycles despite an input error", id, issue_count[id]));
            end
            ends[expect_end[id]]++;
            released[id]++;
            retire_cycle[id] = cycle;
            retired++;
          end
        end

        // pop
        if (cand_pop) begin
          if (!cand_head.valid || wait_list.size() == 0) begin
            fail("pop of an empty waiting list");
          end else begin
            void'(wait_list.pop_front());
            id = entry_id[cand_head.entry];
            pop_cycle[id] = cycle;
            popped_bank[id] = bank_active;
            if (road_start_valid != (fault_kind[id] != FaultHeader)) fail("road start mismatch");
            if (road_start_valid) slot_road[road_start_slot] <= id;
          end
        end

        // record read, data the next cycle
        if (record_read.valid) begin
          id = entry_id[record_read.entry];
          if (id < 0) fail("record read of a free entry");
          else record_data <= cand_words[id][record_read.word];
        end

        // allocation sees the pool before this cycle's release
        free_entry = -1;
        for (int e = QueueDepth - 1; e >= 0; e--) if (entry_id[e] < 0) free_entry = e;
        if (arrivals.size() > 0 && free_entry >= 0 && cycle - last_accept >= arrival_gap) begin
          id = arrivals.pop_front();
          entry_id[free_entry] = id;
          wait_list.push_back(free_entry);
          last_accept = cycle;
        end
        if (release_entry.valid) entry_id[release_entry.entry] = -1;

        if (wait_list.size() > 0) begin
          cand_head <= '{
              valid: 1'b1,
              entry: EntryWidth'(wait_list[0]),
              header: cand_header[entry_id[wait_list[0]]]
          };
        end else begin
          cand_head <= '0;
        end

        retire_ready <= ($urandom_range(99) < ready_percent);
        if ($urandom_range(999) < bank_percent) bank_active <= !bank_active;
      end
    end

    // ------------------------------------------------------------------------
    // Issue log and verdict pulses
    // ------------------------------------------------------------------------

    int issue_layer;

    always @(posedge clk) begin
      if (rst_n && issue.valid) begin
        int s;
        s = issue.tag.slot;
        if (issue.tag.step_first) issue_layer = int'(x_vec[3] >> 4);
        issue_log.push_back('{cycle, slot_road[s], s, issue.tag.unit, issue.tag.head,
                            issue.tag.pass, issue.tag.head ? -1 : issue_layer});
        issue_count[slot_road[s]]++;
        if (issue.tag.rotation != ((Copies > 1) ? 2'(issue.tag.pass != 0) : issue.tag.pass)) begin
          fail($sformatf("rotation %0d on pass %0d", issue.tag.rotation, issue.tag.pass));
        end
        if (issue.tag.pass > 2 || (Copies > 1 && issue.tag.pass == 1)) begin
          fail($sformatf("pass %0d issued", issue.tag.pass));
        end
        if (issue.tag.pass != 0 && issue.tag.h_src != HSrcCommitted) begin
          fail("later pass reads the latest h");
        end
        if (issue.tag.step_first != (issue.tag.unit == 0)) fail("step_first off unit 0");
        if (issue.tag.bank != popped_bank[slot_road[s]]) fail("issue carries the wrong bank");
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        logic [3:0] pulses;
        int         id;
        pulses = {double_fault, corrected_second, corrected_first, mismatch};
        if (pulses != '0 && !verdict.valid) fail("verdict pulse without a verdict");
        if (verdict.valid) begin
          id = slot_road[verdict.slot];
          for (int p = 0; p < 4; p++) begin
            if (pulses[p]) begin
              seen_pulses[id][p]++;
              pulse_total[p]++;
            end
          end
        end
        if (input_error) input_errors++;
      end
    end

    // THRESHOLD is written at random, and a decision follows the value of its head verdict cycle.
    always @(posedge clk) begin
      if ($urandom_range(7) == 0) threshold <= 8'($urandom);
      if (rst_n && issue.valid && issue.tag.head && issue.tag.pass == 0) begin
        issue_threshold[slot_road[issue.tag.slot]] = threshold;
      end
      if (rst_n && verdict.valid && verdict.head) begin
        verdict_threshold[slot_road[verdict.slot]] = threshold;
        if (threshold != issue_threshold[slot_road[verdict.slot]]) threshold_moves++;
      end
    end

    // ------------------------------------------------------------------------
    // Datapath copies with the latencies of the timing table
    // ------------------------------------------------------------------------

    for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
      typedef struct packed {
        logic       valid;
        lul_tag_t   tag;
        lul_x_vec_t x;
        lul_h_vec_t h;
        cell_mask_t flip;
        logic       drop;
        logic       extra;
        logic       param_error;
        logic [CellWidth-1:0] c;
      } stage_t;

      stage_t      fetch_q;
      stage_t      multiply_q;
      stage_t      sum_q;
      lul_result_t result_q;
      lul_x_vec_t  held_x;
      lul_h_vec_t  held_h;
      int          held_layer;
      stage_t      fetched;
      stage_t      summed;
      logic        extra_pending;
      lul_result_t extra_result;

      assign result[copy] = result_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fetch_q    <= '0;
          multiply_q <= '0;
          sum_q      <= '0;
          result_q   <= '0;
          extra_pending <= 1'b0;
        end else begin
          stage_t                               issued;
          lul_result_t                          out;
          int                                   road;
          int                                   layer;
          int                                   index;
          int                                   rotation;
          logic        [ActWidth+CellWidth-1:0] next;

          // F: activations on the first cycle of a chunk, planted faults by layer and input
          issued = '0;
          if (issue.valid) begin
            issued.valid = 1'b1;
            issued.tag   = issue.tag;
            if (issue.tag.step_first) begin
              issued.x = x_vec;
              issued.h = (issue.tag.h_src == HSrcLatest) ? h_latest[copy][issue.tag.slot]
                                                         : h_committed[issue.tag.slot];
              layer = int'(x_vec[3] >> 4);
              held_x <= issued.x;
              held_h <= issued.h;
              held_layer <= layer;
            end else begin
              issued.x = held_x;
              issued.h = held_h;
              layer    = held_layer;
            end
            road     = slot_road[issue.tag.slot];
            rotation = int'(issue.tag.rotation);
            if (issue.tag.pass == 2) index = 2 + copy;
            else index = (Copies > 1) ? copy : int'(issue.tag.pass);
            // The unit 7 or head result of the closing pass at the fault layer comes again.
            issued.extra = copy == 0 && fault_kind[road] == FaultExtra
                           && issue.tag.pass == 2'(LastPass)
                           && (issue.tag.head ? fault_unit[road] >= 4
                                              : (fault_unit[road] < 4 && issue.tag.unit == '1
                                                 && layer == fault_layer[road]));
            if (issue.tag.head) begin
              issued.flip = cell_mask_t'(head_flip[road][index]);
              if (copy == 0) issued.flip ^= cell_mask_t'(stuck_head[road][rotation]);
            end else begin
              issued.flip = (copy == 0) ? stuck_flip[road][rotation] : '0;
              if (layer == fault_layer[road] && issue.tag.unit == 3'(fault_unit[road])) begin
                issued.flip ^= step_flip[road][index];
                issued.drop        = step_drop[road][index];
                issued.param_error = step_param[road] && index == 0;
              end
            end
          end
          // I: unit 7 of the newest h is read one cycle after the step's first issue
          fetched = fetch_q;
          if (fetch_q.valid) begin
            if (fetch_q.tag.step_first) begin
              if (fetch_q.tag.h_src == HSrcLatest) begin
                fetched.h[Units-1] = h_latest[copy][fetch_q.tag.slot][Units-1];
              end
              if (!(issue.valid && issue.tag.step_first)) held_h <= fetched.h;
            end else begin
              fetched.h = held_h;
            end
          end

          // M: the unit's committed c is read a cycle ahead of the cell update
          summed = multiply_q;
          if (multiply_q.valid) summed.c = c_committed[multiply_q.tag.slot][multiply_q.tag.unit];

          fetch_q    <= issued;
          multiply_q <= fetched;
          sum_q      <= summed;

          // A: cell state read in this cycle, result shown in the next
          out = '0;
          if (sum_q.valid && !sum_q.drop) begin
            out.valid       = 1'b1;
            out.tag         = sum_q.tag;
            out.param_error = sum_q.param_error;
            if (sum_q.tag.head) begin
              out.score = head_score(sum_q.h) ^ sum_q.flip[ScoreWidth-1:0];
            end else begin
              if (sum_q.tag.gen == slot_gen[sum_q.tag.slot]
                  && sum_q.c != c_committed[sum_q.tag.slot][sum_q.tag.unit]) begin
                fail($sformatf("c of slot %0d unit %0d changed between its read and the update",
                               sum_q.tag.slot, sum_q.tag.unit));
              end
              next = unit_step(sum_q.tag.unit, sum_q.x, sum_q.h, sum_q.c) ^ sum_q.flip;
              out.h = next[ActWidth+CellWidth-1:CellWidth];
              out.c = next[CellWidth-1:0];
            end
          end
          if (out.valid && sum_q.extra) begin
            extra_pending <= 1'b1;
            extra_result  <= out;
          end else if (!out.valid && extra_pending) begin
            out = extra_result;
            extras_sent[build]++;
            extra_pending <= 1'b0;
          end
          result_q <= out;
        end
      end
    end

    // ------------------------------------------------------------------------
    // Schedule helpers
    // ------------------------------------------------------------------------

    // first-cycle times of pass 0 of every step of a road, the last start of each layer
    function automatic void step_starts(int road, ref int starts[$]);
      int layers[$];
      starts.delete();
      for (int i = 0; i < issue_log.size(); i++) begin
        if (issue_log[i].road == road && !issue_log[i].head && issue_log[i].pass == 0
            && issue_log[i].unit == 0) begin
          if (layers.size() > 0 && layers[$] == issue_log[i].layer) begin
            starts[$] = issue_log[i].cycle;
          end else begin
            layers.push_back(issue_log[i].layer);
            starts.push_back(issue_log[i].cycle);
          end
        end
      end
    endfunction

    function automatic int step_start_of(int road, int layer);
      int start = -1;
      for (int i = 0; i < issue_log.size(); i++) begin
        if (issue_log[i].road == road && !issue_log[i].head && issue_log[i].pass == 0
            && issue_log[i].unit == 0 && issue_log[i].layer == layer) begin
          start = issue_log[i].cycle;
        end
      end
      return start;
    endfunction

    function automatic int last_step_cycle(int road);
      int last = -1;
      for (int i = 0; i < issue_log.size(); i++)
      if (issue_log[i].road == road && !issue_log[i].head) last = issue_log[i].cycle;
      return last;
    endfunction

    function automatic int first_issue(int road);
      for (int i = 0; i < issue_log.size(); i++)
      if (issue_log[i].road == road) return issue_log[i].cycle;
      return -1;
    endfunction

    function automatic int head_cycle(int road, int pass);
      for (int i = 0; i < issue_log.size(); i++) begin
        if (issue_log[i].road == road && issue_log[i].head && issue_log[i].pass == pass) begin
          return issue_log[i].cycle;
        end
      end
      return -1;
    endfunction

    // the head that counted, after any squashed one
    function automatic int final_head_cycle(int road, int pass);
      int last = -1;
      for (int i = 0; i < issue_log.size(); i++) begin
        if (issue_log[i].road == road && issue_log[i].head && issue_log[i].pass == pass) begin
          last = issue_log[i].cycle;
        end
      end
      return last;
    endfunction

    function automatic int last_head_cycle(int road);
      int last = -1;
      for (int i = 0; i < issue_log.size(); i++)
      if (issue_log[i].road == road && issue_log[i].head) last = issue_log[i].cycle;
      return last;
    endfunction

    function automatic int idle_cycles(int from, int to);
      int busy = 0;
      for (int i = 0; i < issue_log.size(); i++)
      if (issue_log[i].cycle >= from && issue_log[i].cycle <= to) busy++;
      return to - from + 1 - busy;
    endfunction

    // ------------------------------------------------------------------------
    // Test sequence
    // ------------------------------------------------------------------------

    initial begin
      string              name;
      int                 id;
      int                 other;
      int                 starts          [$];
      int                 span;
      int                 stream_first;
      int                 stream_last;
      int                 kind;
      int                 period;
      int                 directed        [$];
      int                 random_kinds    [$];
      int                 corrected_roads;
      logic  [Layers-1:0] mask;

      name = (build == 0) ? "barrel" : "end-cap";
      errors[build] = 0;
      extras_sent[build] = 0;
      passed[build] = 0;
      finished[build] = 1'b0;
      wait (rst_n);
      repeat (3) @(posedge clk);

      // lone 32-hit road
      submit('1, FaultNone, id);
      wait_done("lone road");
      step_starts(id, starts);
      for (int k = 1; k < starts.size(); k++) begin
        check(starts[k] - starts[k-1] == StepPeriod, $sformatf(
              "lone road step %0d period %0d", k, starts[k] - starts[k-1]));
      end
      span = last_step_cycle(id) - starts[0] + 1;
      check(span == 31 * StepPeriod + IssuesPerStep, $sformatf("lone road steps span %0d", span));
      check(issue_count[id] == 32 * IssuesPerStep + LastPass + 1, $sformatf(
            "lone road issued %0d cycles", issue_count[id]));
      check(head_cycle(id, 0) == last_step_cycle(id) + 4,
            "head not four cycles after the last step");
      if (LastPass == 1) begin
        check(head_cycle(id, 1) == last_step_cycle(id) + 6,
              "second head cycle not six cycles after the last step");
      end
      $display("%s lone road: load %0d, steps %0d cycles, issue cycles %0d, head +%0d, retire +%0d",
               name, first_issue(id) - pop_cycle[id], span, issue_count[id], head_cycle(id, 0
               ) - last_step_cycle(id), retire_cycle[id] - last_step_cycle(id));

      // lone road with one voted step in the middle, the next step squashed and replayed
      submit('1, FaultFirst, id);
      place(id, 12, 3);
      wait_done("lone voted step");
      step_starts(id, starts);
      check(starts.size() == 32, $sformatf("voted road started %0d layers", starts.size()));
      for (int k = 1; k < starts.size(); k++) begin
        period = (k == 13) ? StepPeriod + RerunCycles : StepPeriod;
        check(starts[k] - starts[k-1] == period, $sformatf(
              "voted road step %0d period %0d, expected %0d", k, starts[k] - starts[k-1], period));
      end
      $display("%s lone road with a vote: step 12 to 13 in %0d cycles, %0d more than a clean step",
               name, starts[13] - starts[12], starts[13] - starts[12] - StepPeriod);

      // A vote on the last step squashes the head issued ahead, which then waits for the vote.
      submit('1, FaultFirst, id);
      place(id, Layers - 1, Units - 1);
      wait_done("lone voted last step");
      check(final_head_cycle(id, 0) - last_step_cycle(id) == 6, $sformatf(
            "head %0d cycles after the third pass of the last step",
            final_head_cycle(
                id, 0
            ) - last_step_cycle(
                id
            )
            ));

      // vote on the head
      submit('1, FaultHead, other);
      wait_done("lone voted head");
      $display("%s voted last step: head +%0d after the third pass; voted head: third pass +%0d",
               name, final_head_cycle(id, 0) - last_step_cycle(id), last_head_cycle(other
               ) - head_cycle(other, 0));

      // two roads side by side
      submit('1, FaultNone, id);
      submit('1, FaultNone, other);
      wait_done("road pair");
      step_starts(id, starts);
      for (int k = 1; k < starts.size(); k++) begin
        if (starts[k-1] >= first_issue(other) && starts[k] < last_step_cycle(other)) begin
          check(starts[k] - starts[k-1] == PairPeriod, $sformatf(
                "paired step %0d period %0d", k, starts[k] - starts[k-1]));
        end
      end
      span = idle_cycles(first_issue(other), last_step_cycle(id));
      check(span == 0, $sformatf("%0d idle issue cycles with two busy slots", span));
      $display("%s road pair: second road loaded %0d cycles after its pop, idle %0d", name,
               first_issue(other) - pop_cycle[other], span);

      // a stuck road beside a clean one: third passes take only the stuck slot's turns
      submit('1, FaultStuck, id);
      submit('1, FaultNone, other);
      wait_done("stuck and clean pair");
      step_starts(other, starts);
      for (int k = 1; k < starts.size(); k++) begin
        check(starts[k] - starts[k-1] == PairPeriod, $sformatf(
              "step %0d beside a stuck road period %0d", k, starts[k] - starts[k-1]));
      end
      span = idle_cycles(first_issue(other), last_step_cycle(other));
      check(span == 0, $sformatf("%0d idle issue cycles beside a stuck road", span));
      $display("%s stuck beside clean: clean road idle %0d, stuck road %0d issue cycles", name,
               span, issue_count[id]);

      // back-to-back stream
      stream_first = submitted;
      for (int r = 0; r < StreamRoads; r++) submit('1, FaultNone, id);
      wait_done("stream");
      stream_last = id;
      span = head_cycle(stream_last, LastPass) - first_issue(stream_first) + 1;
      $display("%s stream: %0d issue port cycles a road, %0d of them idle", name,
               span / StreamRoads, idle_cycles(
               first_issue(stream_first), head_cycle(stream_last, LastPass)) / StreamRoads);
      check(span <= RoadCycles * StreamRoads, "stream slower than the throughput target");

      // every fault kind, alone and then all at once
      directed = '{
          FaultFirst,
          FaultHead,
          FaultDrop,
          FaultLost,
          FaultThirdOnly,
          FaultRepeat,
          FaultDoubleFirst,
          FaultDoubleThird,
          FaultHeadDouble,
          FaultStuck,
          FaultStuckAll,
          FaultExtra,
          FaultParam,
          FaultRecord,
          FaultHeader
      };
      if (Copies > 1) directed.push_back(FaultTwin);
      for (int round = 0; round < 2; round++) begin
        foreach (directed[i]) begin
          for (int trial = 0; trial < 2; trial++) begin
            mask = Layers'({$urandom, $urandom}) | Layers'(32'h0001_0001);
            submit(mask, directed[i], id);
            if (round == 0) wait_done($sformatf("fault kind %0d", directed[i]));
          end
        end
      end
      wait_done("fault kinds together");

      // permanent fault on every road of a busy stream
      corrected_roads = ends[EndCorrected];
      for (int r = 0; r < StuckRoads; r++) begin
        mask = ($urandom_range(1) == 0) ? '1 : Layers'({$urandom, $urandom});
        if (mask == '0) mask = '1;
        submit(mask, FaultStuck, id);
      end
      wait_done("stuck stream");
      check(ends[EndCorrected] - corrected_roads == StuckRoads, $sformatf(
            "%0d of %0d stuck roads corrected", ends[EndCorrected] - corrected_roads, StuckRoads));

      // random traffic, faults and back-pressure
      for (int k = 1; k < FaultKinds; k++)
      if (k != FaultTwin || Copies > 1) random_kinds.push_back(k);
      ready_percent = 70;
      bank_percent  = 20;
      arrival_gap   = 8;
      for (int r = 0; r < RandomCands; r++) begin
        mask = Layers'({$urandom, $urandom}) & Layers'({$urandom, $urandom});
        if ($urandom_range(3) == 0) mask = Layers'($urandom);
        if ($urandom_range(7) == 0) mask = Layers'(1) << $urandom_range(Layers - 1);
        if (mask == '0) mask = 32'h8000_0001;
        kind = ($urandom_range(2) == 0) ? random_kinds[$urandom_range(random_kinds.size()-1)] :
            FaultNone;
        submit(mask, kind, id);
        if ($urandom_range(3) == 0) repeat ($urandom_range(300)) @(posedge clk);
      end
      wait_done("random traffic");

      for (int i = 0; i < submitted; i++) begin
        check(released[i] == 1, $sformatf("road %0d released %0d times", i, released[i]));
      end
      check(input_errors == planted_input_errors, $sformatf(
            "%0d input errors for %0d planted", input_errors, planted_input_errors));
      check(threshold_moves > 0, "THRESHOLD never written between a head issue and its verdict");
      $display(
          "%s: %0d roads, %0d clean, %0d corrected, %0d double faults, %0d lost, %0d param, %0d input",
          name, submitted, ends[EndClean], ends[EndCorrected], ends[EndDouble], ends[EndLost],
          ends[EndParam], ends[EndInput]);
      $display("%s: pulses mismatch %0d, first outvoted %0d, second outvoted %0d, double %0d",
               name, pulse_total[0], pulse_total[1], pulse_total[2], pulse_total[3]);
      $display("%s: %0d closing results repeated in an idle cycle", name, extras_sent[build]);
      $display("%s: %0d head verdicts after a THRESHOLD write", name, threshold_moves);
      $display("%s: %0d checks passed, %0d failed", name, passed[build], errors[build]);
      finished[build] = 1'b1;
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================

  initial begin
    wait (finished[0] && finished[1]);
    $display("%0d passed, %0d failed", passed[0] + passed[1], errors[0] + errors[1]);
    if (errors[0] + errors[1] == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors[0] + errors[1]);
    $finish;
  end

  initial begin
    #(Timeout * 80);
    $error("FAIL: timeout");
    $finish;
  end

endmodule
