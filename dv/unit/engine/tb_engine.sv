// ============================================================================
// tb_engine.sv : sequencer and fault manager on a behavioural datapath
// ============================================================================

module tb_engine;
  import lul_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned Builds = 2;
  localparam int unsigned MaxCands = 512;
  localparam int unsigned RandomCands = 240;
  localparam int unsigned StreamRoads = 12;
  localparam int unsigned Timeout = 200000;
  localparam logic [7:0] Threshold = 8'd100;

  // fault kinds placed on a candidate
  localparam int FaultNone = 0;
  localparam int FaultMismatch = 1;
  localparam int FaultHead = 2;
  localparam int FaultParam = 3;
  localparam int FaultHeader = 4;
  localparam int FaultRecord = 5;
  localparam int FaultDrop = 6;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors   [Builds];
  bit   finished [Builds];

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

  function automatic logic [ScoreWidth:0] head_score(lul_h_vec_t h);
    logic [          31:0] acc;
    logic [ScoreWidth-1:0] score;
    acc = 32'd5;
    for (int j = 0; j < Units; j++) acc += 32'(h[j]) * (j + 3);
    score = acc[7:0] ^ acc[15:8];
    return {score, score >= Threshold};
  endfunction

  function automatic lul_x_vec_t step_x(lul_record_t record, int layer);
    lul_x_vec_t x;
    x[0] = ActWidth'(record.drift) * 16;
    x[1] = ActWidth'(record.tot) * 8;
    x[2] = ActWidth'(record.ht) * 256;
    x[3] = ActWidth'(layer) * 16;
    return x;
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
        .h_committed_o     (h_committed),
        .c_committed_o     (c_committed),
        .h_latest_o        (h_latest),
        .verdict_o         (verdict),
        .mismatch_o        (mismatch)
    );

    // ------------------------------------------------------------------------
    // Candidates and their expected outcome
    // ------------------------------------------------------------------------

    lul_header_t                     cand_header              [  MaxCands];
    lul_record_word_t                cand_words               [  MaxCands] [RecordWords];
    int                              fault_kind               [  MaxCands];
    int                              fault_step               [  MaxCands];
    int                              fault_unit               [  MaxCands];
    int                              fault_where              [  MaxCands];
    logic             [ScoreWidth:0] ref_head                 [  MaxCands];
    logic                            popped_bank              [  MaxCands];
    int                              released                 [  MaxCands];
    int                              pop_cycle                [  MaxCands];
    int                              retire_cycle             [  MaxCands];
    int                              issue_count              [  MaxCands];
    int                              submitted = 0;
    int                              retired = 0;
    int                              mismatches = 0;
    int                              input_errors = 0;
    int                              planted_mismatches = 0;
    int                              planted_input_errors = 0;
    int                              planted_drops = 0;
    int                              ready_percent = 100;
    int                              bank_percent = 0;
    int                              arrival_gap = 8;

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
    } issue_entry_t;

    issue_entry_t issue_log[    $];
    int           slot_road[Slots];
    int           slot_step[Slots];

    task automatic fail(string message);
      $error("%s: %s", (build == 0) ? "barrel" : "end-cap", message);
      errors[build]++;
    endtask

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

      fault_kind[id] = kind;
      if (kind == FaultMismatch || kind == FaultHead) planted_mismatches++;
      if (kind == FaultHeader || kind == FaultRecord) planted_input_errors++;
      if (kind == FaultDrop) planted_drops++;
      fault_step[id]  = (order.size() > 0) ? int'($urandom_range(order.size() - 1)) : 0;
      fault_unit[id]  = $urandom_range(Units - 1);
      fault_where[id] = $urandom_range(1);
      // A lost last result in both barrel copies, or in end-cap pass 1, leaves no verdict at all.
      if (kind == FaultDrop && $urandom_range(1) == 0) begin
        fault_unit[id]  = Units - 1;
        fault_where[id] = (Copies > 1) ? 2 : 1;
      end
      // even parity, then the planted error
      for (int l = 0; l < Layers; l++) begin
        if (mask[l]) records[l].parity = ^{records[l].ht, records[l].tot, records[l].drift};
      end
      if (kind == FaultRecord) records[order[fault_step[id]]].parity ^= 1'b1;
      for (int w = 0; w < RecordWords; w++) begin
        for (int r = 0; r < RecordsPerWord; r++) cand_words[id][w][r] = records[4*w+r];
      end

      cand_header[id] = '{
          parity: 1'b0,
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
    endtask

    task automatic submit(input logic [Layers-1:0] mask, input int kind, output int id);
      make_candidate(mask, kind, id);
      arrivals.push_back(id);
    endtask

    task automatic wait_done(string phase);
      int start = cycle;
      while (retired < submitted && cycle - start < Timeout) @(posedge clk);
      if (retired < submitted)
        fail($sformatf("%s: %0d of %0d roads retired", phase, retired, submitted));
      repeat (20) @(posedge clk);
    endtask

    // ------------------------------------------------------------------------
    // Candidate pool, record reads, retire and release
    // ------------------------------------------------------------------------

    initial begin
      for (int e = 0; e < QueueDepth; e++) entry_id[e] = -1;
      cand_head    = '0;
      record_data  = '0;
      bank_active  = 1'b0;
      retire_ready = 1'b1;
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
            case (fault_kind[id])
              FaultNone: {expect_retire.score, expect_retire.decision} = ref_head[id];
              FaultMismatch, FaultHead, FaultDrop: expect_retire.uncorrectable = 1'b1;
              FaultParam: expect_retire.param_error = 1'b1;
              default: expect_retire.input_error = 1'b1;
            endcase
            if (retire !== expect_retire) begin
              fail($sformatf("road %0d retired %p, expected %p", id, retire, expect_retire));
            end
            if ((fault_kind[id] == FaultHeader || (fault_kind[id] == FaultRecord
                 && fault_step[id] == 0)) && issue_count[id] != 0) begin
              fail($sformatf(
                   "road %0d issued %0d cycles despite an input error", id, issue_count[id]));
            end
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
            if (road_start_valid) begin
              slot_road[road_start_slot] <= id;
              slot_step[road_start_slot] <= -1;
            end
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
    // Issue log and step tracking
    // ------------------------------------------------------------------------

    always @(posedge clk) begin
      if (rst_n && issue.valid) begin
        int s;
        s = issue.tag.slot;
        issue_log.push_back('{cycle, slot_road[s], s, issue.tag.unit, issue.tag.head, issue.tag.pass
                            });
        issue_count[slot_road[s]]++;
        if (issue.tag.step_first && !issue.tag.head && issue.tag.pass == 0) begin
          slot_step[s] <= slot_step[s] + 1;
        end
        if (issue.tag.rotation != ((issue.tag.pass == 0) ? 2'd0 : 2'd1))
          fail("rotation differs from pass");
        if (issue.tag.step_first != (issue.tag.unit == 0)) fail("step_first off unit 0");
        if (issue.tag.bank != popped_bank[slot_road[s]]) fail("issue carries the wrong bank");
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
        logic       corrupt;
        logic       drop;
        logic       param_error;
      } stage_t;

      stage_t      fetch_q;
      stage_t      multiply_q;
      stage_t      sum_q;
      lul_result_t result_q;
      lul_x_vec_t  held_x;
      lul_h_vec_t  held_h;

      assign result[copy] = result_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fetch_q    <= '0;
          multiply_q <= '0;
          sum_q      <= '0;
          result_q   <= '0;
        end else begin
          stage_t                               issued;
          lul_result_t                          out;
          int                                   road;
          int                                   step;
          int                                   where;
          logic        [ActWidth+CellWidth-1:0] next;

          // F: activations on the first cycle of a chunk, planted faults
          issued = '0;
          if (issue.valid) begin
            issued.valid = 1'b1;
            issued.tag   = issue.tag;
            if (issue.tag.step_first) begin
              issued.x = x_vec;
              issued.h = (issue.tag.h_src == HSrcLatest) ? h_latest[copy][issue.tag.slot]
                                                         : h_committed[issue.tag.slot];
              held_x <= issued.x;
              held_h <= issued.h;
            end else begin
              issued.x = held_x;
              issued.h = held_h;
            end
            road = slot_road[issue.tag.slot];
            step = slot_step[issue.tag.slot];
            if (issue.tag.step_first && !issue.tag.head && issue.tag.pass == 0) step++;
            where = (Copies > 1) ? copy : int'(issue.tag.pass);
            if (issue.tag.head) begin
              issued.corrupt = (fault_kind[road] == FaultHead) && (where == fault_where[road]);
            end else if (step == fault_step[road] && issue.tag.unit == 3'(fault_unit[road])) begin
              issued.corrupt = (fault_kind[road] == FaultMismatch) && (where == fault_where[road]);
              issued.param_error = (fault_kind[road] == FaultParam) && (where == 0);
              issued.drop = (fault_kind[road] == FaultDrop)
                            && (where == fault_where[road] || fault_where[road] == 2);
            end
          end
          fetch_q    <= issued;
          multiply_q <= fetch_q;
          sum_q      <= multiply_q;

          // A: cell state read in this cycle, result shown in the next
          out = '0;
          if (sum_q.valid && !sum_q.drop) begin
            out.valid       = 1'b1;
            out.tag         = sum_q.tag;
            out.param_error = sum_q.param_error;
            if (sum_q.tag.head) begin
              {out.score, out.decision} = head_score(sum_q.h);
              if (sum_q.corrupt) out.score[0] = !out.score[0];
            end else begin
              next = unit_step(sum_q.tag.unit, sum_q.x, sum_q.h,
                               c_committed[sum_q.tag.slot][sum_q.tag.unit]);
              out.h = next[ActWidth+CellWidth-1:CellWidth];
              out.c = next[CellWidth-1:0];
              if (sum_q.corrupt) out.h[0] = !out.h[0];
            end
          end
          result_q <= out;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && mismatch) mismatches++;
      if (rst_n && input_error) input_errors++;
    end

    // ------------------------------------------------------------------------
    // Schedule helpers
    // ------------------------------------------------------------------------

    // first-cycle times of pass 0 of every step of a road
    function automatic void step_starts(int road, ref int starts[$]);
      starts.delete();
      for (int i = 0; i < issue_log.size(); i++) begin
        if (issue_log[i].road == road && !issue_log[i].head && issue_log[i].pass == 0
            && issue_log[i].unit == 0) begin
          starts.push_back(issue_log[i].cycle);
        end
      end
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
      string name;
      int    id;
      int    other;
      int    starts[$];
      int    span;
      int    stream_first;
      int    stream_last;
      int    kind;
      logic [Layers-1:0] mask;

      name = (build == 0) ? "barrel" : "end-cap";
      errors[build] = 0;
      finished[build] = 1'b0;
      wait (rst_n);
      repeat (3) @(posedge clk);

      // lone 32-hit road
      submit('1, FaultNone, id);
      wait_done("lone road");
      step_starts(id, starts);
      for (int k = 1; k < starts.size(); k++) begin
        if (starts[k] - starts[k-1] != StepPeriod) begin
          fail($sformatf("lone road step %0d period %0d", k, starts[k] - starts[k-1]));
        end
      end
      span = last_step_cycle(id) - starts[0] + 1;
      if (span != 31 * StepPeriod + IssuesPerStep)
        fail($sformatf("lone road steps span %0d", span));
      if (issue_count[id] != 32 * IssuesPerStep + LastPass + 1) begin
        fail($sformatf("lone road issued %0d cycles", issue_count[id]));
      end
      if (head_cycle(id, 0) != last_step_cycle(id) + 4)
        fail("head not four cycles after the last step");
      if (LastPass == 1 && head_cycle(id, 1) != last_step_cycle(id) + 6) begin
        fail("second head cycle not six cycles after the last step");
      end
      $display("%s lone road: load %0d, steps %0d cycles, issue cycles %0d, head +%0d, retire +%0d",
               name, first_issue(id) - pop_cycle[id], span, issue_count[id], head_cycle(id, 0
               ) - last_step_cycle(id), retire_cycle[id] - last_step_cycle(id));

      // two roads side by side
      submit('1, FaultNone, id);
      submit('1, FaultNone, other);
      wait_done("road pair");
      step_starts(id, starts);
      for (int k = 1; k < starts.size(); k++) begin
        if (starts[k-1] >= first_issue(
                other
            ) && starts[k] < last_step_cycle(
                other
            ) && starts[k] - starts[k-1] != PairPeriod) begin
          fail($sformatf("paired step %0d period %0d", k, starts[k] - starts[k-1]));
        end
      end
      span = idle_cycles(first_issue(other), last_step_cycle(id));
      if (span != 0) fail($sformatf("%0d idle issue cycles with two busy slots", span));
      $display("%s road pair: second road loaded %0d cycles after its pop, idle %0d", name,
               first_issue(other) - pop_cycle[other], span);

      // back-to-back stream
      stream_first = submitted;
      for (int r = 0; r < StreamRoads; r++) submit('1, FaultNone, id);
      wait_done("stream");
      stream_last = id;
      span = head_cycle(stream_last, LastPass) - first_issue(stream_first) + 1;
      $display("%s stream: %0d issue port cycles a road, %0d of them idle", name,
               span / StreamRoads, idle_cycles(
               first_issue(stream_first), head_cycle(stream_last, LastPass)) / StreamRoads);
      if (span > RoadCycles * StreamRoads) fail("stream slower than the throughput target");

      // random traffic, faults and back-pressure
      ready_percent = 70;
      bank_percent  = 20;
      arrival_gap   = 8;
      for (int r = 0; r < RandomCands; r++) begin
        mask = Layers'({$urandom, $urandom}) & Layers'({$urandom, $urandom});
        if ($urandom_range(3) == 0) mask = Layers'($urandom);
        if ($urandom_range(7) == 0) mask = Layers'(1) << $urandom_range(Layers - 1);
        if (mask == '0) mask = 32'h8000_0001;
        kind = ($urandom_range(3) == 0) ? int'($urandom_range(FaultDrop, FaultMismatch)) :
            FaultNone;
        submit(mask, kind, id);
        if ($urandom_range(3) == 0) repeat ($urandom_range(300)) @(posedge clk);
      end
      wait_done("random traffic");

      for (int i = 0; i < submitted; i++) begin
        if (released[i] != 1) fail($sformatf("road %0d released %0d times", i, released[i]));
      end
      if (mismatches < planted_mismatches || mismatches > planted_mismatches + planted_drops) begin
        fail($sformatf(
             "%0d mismatch verdicts for %0d planted faults and %0d lost results",
             mismatches,
             planted_mismatches,
             planted_drops
             ));
      end
      if (input_errors != planted_input_errors) begin
        fail($sformatf("%0d input errors for %0d planted", input_errors, planted_input_errors));
      end
      $display("%s: %0d roads, %0d mismatch verdicts, %0d input errors, %0d errors", name,
               submitted, mismatches, input_errors, errors[build]);
      finished[build] = 1'b1;
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================

  initial begin
    wait (finished[0] && finished[1]);
    if (errors[0] + errors[1] == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors[0] + errors[1]);
    $finish;
  end

  initial begin
    #(Timeout * 40);
    $error("FAIL: timeout");
    $finish;
  end

endmodule
