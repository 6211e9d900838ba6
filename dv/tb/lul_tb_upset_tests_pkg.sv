// ============================================================================
// lul_tb_upset_tests_pkg.sv : upsets corrected in place and retire bound
// ============================================================================

package lul_tb_upset_tests_pkg;
  import lul_pkg::*;
  import lul_model_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;
  import lul_tb_fault_tests_pkg::*;
  import lul_tb_review_tests_pkg::*;

  // ==========================================================================
  // Hooks of these tests, served by tb_faults
  // ==========================================================================

  // verilog_format: off
  localparam int FtStageValid    = 120;  // copy: datapath, index: 0 multiply, 1 accumulate, 2 sums
  localparam int FtFlagsGateSlot = 121;  // copy: slot, FtFlagsGate of that slot alone
  localparam int FtEmitStraw     = 122;  // road builder straws of a write-out word's four records
  localparam int FtEmitLow       = 123;  // road builder lower window bounds of those records
  localparam int FtEmitHigh      = 124;  // road builder upper window bounds of those records
  localparam int FtEmitStep      = 125;  // road builder step of the bounds from layer to layer
  localparam int FmMatchLater    = 110;  // FmMatch, delay falling edges after the entry is found
  localparam int FmMatchWaiting  = 111;  // FtHeader, while its candidate waits in the pool
  localparam int FmStageIdle     = 112;  // FtStageValid, in an idle cycle after the tag passed
  // verilog_format: on

  // header fields, with crossing [11:0], road [17:12], mask [49:18], hit count [55:50]
  localparam int HeaderRoad  = CrossingWidth;
  localparam int HeaderMask  = CrossingWidth + RoadWidth;
  localparam int HeaderCount = HeaderMask + Layers;

  // ==========================================================================
  // Base of the upset tests
  // ==========================================================================

  class lul_upset_test extends lul_review_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic arm_hook(int ch, int target, int mode, int copy, int index, int bit_a,
                            int bit_b = -1, longint value = 0, int pass = -1, int head = -1,
                            int unit = -1, int delay = 0);
      env.vif.fault_target[ch]  = target;
      env.vif.fault_mode[ch]    = mode;
      env.vif.fault_copy[ch]    = copy;
      env.vif.fault_index[ch]   = index;
      env.vif.fault_bit[ch]     = bit_a;
      env.vif.fault_bit2[ch]    = bit_b;
      env.vif.fault_value[ch]   = value;
      env.vif.fault_pass[ch]    = pass;
      env.vif.fault_head[ch]    = head;
      env.vif.fault_unit[ch]    = unit;
      env.vif.fault_delay[ch]   = delay;
      start_count[ch]           = env.vif.fault_count[ch];
      env.vif.fault_request[ch] = 1'b1;
    endtask

    // one event on a road's track, some crossings ahead
    task automatic send_event(int road, int layers, int ahead, output int crossing,
                              output longint at);
      bit       [31:0] valid;
      lul_hit_t        hits  [Layers];
      road_hits(road, first_layers(layers), valid, hits);
      crossing = env.crossing_ahead(ahead);
      at       = env.schedule_event(crossing, valid, hits);
    endtask

    // the only word allowed for a road of an event is its word aborted
    // with input_error
    function void expect_input_error(int crossing, int road);
      int found = 0;
      foreach (env.sb.pending[i]) begin
        if (env.sb.pending[i].crossing != crossing) continue;
        foreach (env.sb.pending[i].outcomes[o]) begin
          lul_slot       slot = env.sb.pending[i].outcomes[o].find(road);
          lul_decision_t w;
          if (slot == null) continue;
          w = lul_env::aborted(slot.options[0], 1'b0, 1'b1);
          slot.options.delete();
          slot.options.push_back(w);
          found++;
        end
      end
      if (found == 0)
        lul_log::error($sformatf("testbench: no expected word of crossing %0d road %0d", crossing,
                                 road));
    endfunction

    // drop the expected words of a crossing
    function void forget(int crossing);
      for (int i = env.sb.pending.size() - 1; i >= 0; i--)
        if (env.sb.pending[i].crossing == crossing) env.sb.pending.delete(i);
    endfunction

    // index of the word of a road taken since first, or -1
    function int word_of(int first, int crossing, int road);
      for (int i = first; i < env.sb.words.size(); i++)
        if (env.sb.words[i].crossing == CrossingWidth'(crossing) &&
            env.sb.words[i].road == RoadWidth'(road))
          return i;
      return -1;
    endfunction

    function bit aborted_word(lul_decision_t w);
      return w.flags.uncorrectable || w.flags.param_error || w.flags.input_error;
    endfunction

    // words taken since first that carry no abort flag
    function void check_not_aborted(string label, int first, int count);
      lul_log::check(env.sb.words.size() == first + count, $sformatf(
                     "%s: %0d words, expected %0d", label, env.sb.words.size() - first, count));
      for (int i = first; i < env.sb.words.size(); i++)
        lul_log::check(!aborted_word(env.sb.words[i]), $sformatf(
                       "%s: road aborted: %s", label, word_text(env.sb.words[i])));
    endfunction
  endclass

  // ==========================================================================
  // upset_header_event
  // ==========================================================================

  // Roads road_a, 10, 11 and 12 share one track, so every event gives four
  // candidates and road 12 waits in the pool while the first two run. Its
  // header takes a single-bit upset while it waits, which is corrected
  // where it is read, so every word is the fault-free word and nothing is
  // counted. A double-bit upset aborts road 12 alone with input_error and
  // counts INPUT_ERROR. The double-bit upsets hit mask bits only, so that
  // the crossing, road and hit count of the aborted word stay defined.
  //
  // An event buffer takes a single-bit upset of the FaultLayer hit during
  // the scan or the write-out, which is corrected where it is read. Straw
  // bits move the hit off the track and tot bits change the score, so an
  // uncorrected bit shows in the words. A double-bit upset of that hit at
  // the start of the scan discards the event, counts EVENT_PARITY and sets
  // the loss flag in the next word.
  class test_upset_header_event extends lul_upset_test;
    localparam int Waiting  = 12;
    localparam int Track    = 4;
    localparam int HitBase  = $bits(lul_event_hit_t) * FaultLayer;
    localparam int StrawBit = HitBase + 17;
    localparam int TotBit   = HitBase + 4;
    localparam int DriftBit = HitBase + 9;

    int header_doubles = 0;
    int event_doubles  = 0;

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic header_case(string label, int bit_a, int bit_b = -1);
      int          crossing;
      longint      at;
      int          first = env.sb.words.size();
      int unsigned prior;
      int unsigned after;
      int          index;

      env.read_counter(RegInputError, prior);
      send_event(road_a, 32, 6, crossing, at);
      arm_hook(0, FtHeader, FmMatchWaiting, 0, 0, bit_a, bit_b,
               (longint'(Waiting) << HeaderRoad) | crossing);
      env.wait_until(at + 2 * env.window + 8);
      wait_applied(0, 400, label);
      disarm(0);
      if (bit_b >= 0) begin
        expect_input_error(crossing, Waiting);
        header_doubles++;
      end
      env.drain(3000);

      lul_log::check(env.sb.words.size() == first + Track, $sformatf(
                     "%s: %0d words for %0d candidates", label, env.sb.words.size() - first,
                     Track));
      index = word_of(first, crossing, Waiting);
      env.read_counter(RegInputError, after);
      lul_log::check(after - prior == int'(bit_b >= 0), $sformatf(
                     "%s: INPUT_ERROR +%0d", label, after - prior));
      lul_log::note($sformatf("%s: INPUT_ERROR +%0d, %s", label, after - prior,
                              index < 0 ? "no word" : word_text(env.sb.words[index])));
    endtask

    task automatic event_case(string label, int delay, int bit_a, int bit_b = -1);
      int          crossing;
      longint      at;
      int          first = env.sb.words.size();
      int unsigned prior;
      int unsigned after;

      env.read_counter(RegEventParity, prior);
      send_event(road_a, 32, 6, crossing, at);
      arm_hook(0, FtEventHit, FmMatchLater, 0, 0, bit_a, bit_b, longint'(crossing), -1, -1, -1,
               delay);
      wait_applied(0, 400, label);
      disarm(0);
      if (bit_b >= 0) begin
        forget(crossing);
        env.sb.note_loss(env.cycle, 1'b1);
        event_doubles++;
      end
      env.drain(3000);

      lul_log::check(env.sb.words.size() == first + ((bit_b >= 0) ? 0 : Track), $sformatf(
                     "%s: %0d words", label, env.sb.words.size() - first));
      env.read_counter(RegEventParity, after);
      lul_log::check(after - prior == int'(bit_b >= 0), $sformatf(
                     "%s: EVENT_PARITY +%0d", label, after - prior));
      lul_log::note($sformatf("%s: EVENT_PARITY +%0d, %0d words", label, after - prior,
                              env.sb.words.size() - first));
      if (bit_b >= 0) begin
        one_road(road_b);
        lul_log::check(last_word().flags.loss, $sformatf(
                       "%s: no loss flag in the word after the discarded event", label));
      end
    endtask

    task automatic body();
      start_up();
      for (int r = 10; r <= Waiting; r++) env.write_road(r, 60, 20, 2, 1'b1);

      // pool header of the waiting candidate
      header_case("header mask bit", HeaderMask + 9);
      header_case("header hit-count bit", HeaderCount + 2);
      header_case("header crossing bit", 4);
      header_case("header road bit", HeaderRoad + 1);
      header_case("header mask bits 9 and 20", HeaderMask + 9, HeaderMask + 20);
      header_case("header mask bits 3 and 30", HeaderMask + 3, HeaderMask + 30);

      // event buffer, scan from delay 0, write-out of four candidates later
      event_case("event straw bit at the scan", 0, StrawBit);
      event_case("event drift bit in the scan", 4, DriftBit);
      event_case("event tot bit at the end of the scan", 12, TotBit);
      event_case("event tot bit in the write-out", 22, TotBit);
      event_case("event tot bit late in the write-out", 30, TotBit);
      event_case("event straw and tot bits at the scan", 0, StrawBit, TotBit);

      one_road(road_b);
      env.expect_count("INPUT_ERROR", header_doubles, header_doubles);
      env.expect_count("EVENT_PARITY", event_doubles, event_doubles);
      check_status_bit(StInputError, 1'b1, "INPUT_ERROR");
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // fifo_head_written_back
  // ==========================================================================

  // With WINDOW = 7 the hit of FaultLayer waits 14 cycles at the head of its
  // elastic FIFO. One bit of the head is upset right after the hit arrives
  // and another bit of the same word eight cycles later, 4 cycles
  // before the close. The first error must have been corrected and written
  // back by then, so the hit reaches the event intact and FIFO_CORRECTED
  // counts each correction once. The pairs cover straw, drift, tot and check
  // bits.
  class test_fifo_head_written_back extends lul_upset_test;
    localparam int Window = 7;

    int corrections = 0;

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic head_case(int bit_a, int bit_b);
      bit          [31:0] valid;
      lul_hit_t           hits   [Layers];
      int                 crossing;
      longint             at;
      longint             close;
      longint             first_cycle;
      longint             gap;
      int                 first = env.sb.words.size();
      int unsigned        prior;
      int unsigned        after;
      string              label = $sformatf("head bits %0d then %0d", bit_a, bit_b);

      env.read_counter(RegFifoCorrected, prior);
      road_hits(road_a, AllLayers, valid, hits);
      crossing = env.crossing_ahead(6);
      at       = env.schedule_event(crossing, valid, hits);
      close    = close_of(crossing);

      env.wait_until(at + 2);
      arm(0, FtFifoHead, FmNow, 0, 0, bit_a);
      wait_applied(0, 4, {label, ", first upset"});
      first_cycle = env.cycle;
      disarm(0);
      env.wait_until(close - 4);
      arm(0, FtFifoHead, FmNow, 0, 0, bit_b);
      wait_applied(0, 4, {label, ", second upset"});
      gap = env.cycle - first_cycle;
      lul_log::check(env.cycle < close, $sformatf(
                     "%s: second upset at cycle %0d, the crossing closes at %0d", label,
                     env.cycle, close));
      disarm(0);
      env.drain(3000);

      env.read_counter(RegFifoCorrected, after);
      corrections += 2;
      lul_log::check(env.sb.words.size() == first + 1, $sformatf(
                     "%s: %0d words for one road", label, env.sb.words.size() - first));
      lul_log::check(after - prior == 2, $sformatf(
                     "%s: FIFO_CORRECTED +%0d, expected +2", label, after - prior));
      lul_log::note($sformatf("%s, %0d cycles apart: FIFO_CORRECTED +%0d, %s", label,
                              gap, after - prior, word_text(last_word())));
    endtask

    task automatic body();
      start_up(Window);
      head_case(14, 9);
      head_case(3, 17);
      head_case(35, 5);
      one_road(road_b);
      env.expect_count("FIFO_CORRECTED", corrections, corrections);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // valid_flop_idle
  // ==========================================================================

  // The multiply, accumulate or sum valid flop of one datapath copy is set
  // in an idle cycle of that copy while a road runs: in the first idle
  // cycle after unit 7 of a step and in the second idle cycle between two
  // steps of a lone road, and in the first idle cycle after the head of a
  // road of 8 layers while a road of 32 layers runs in the other slot and a
  // candidate waits to be loaded into the slot that retires. The valids are
  // voted, so the flop set is copy 0 of the stage valid register, and the
  // vote keeps the stale bundle out of the pipeline. Every road must end
  // with the model's score, decision and flags and must not be aborted. The
  // corrected flag may be set.
  class test_valid_flop_idle extends lul_upset_test;
    localparam int Twin = 10;

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic step_case(string label, int copy, int stage, int delay);
      longint at;
      int     first = env.sb.words.size();
      send_road(road_a, 32, 3, 0, at);
      env.wait_until(at + 80);
      arm_hook(0, FtStageValid, FmStageIdle, copy, stage, 0, -1, 0, -1, 0, 7, delay);
      env.drain(3000);
      disarm(0);
      lul_log::check(applied(0) == 1, $sformatf("%s: %0d upsets applied", label, applied(0)));
      check_not_aborted(label, first, 1);
      lul_log::note($sformatf("%s: %s", label, word_text(last_word())));
    endtask

    // road_b runs, then road_a and its twin come in one event of 8 layers
    task automatic head_case(string label, int copy, int stage);
      longint at;
      longint other;
      int     first = env.sb.words.size();
      arm_hook(0, FtStageValid, FmStageIdle, copy, stage, 0, -1, 0, -1, 1, -1, 0);
      send_road(road_b, 32, 3, 0, other);
      send_road(road_a, 8, 6, 0, at);
      env.drain(3000);
      disarm(0);
      lul_log::check(applied(0) == 1, $sformatf("%s: %0d upsets applied", label, applied(0)));
      check_not_aborted(label, first, 3);
      for (int i = first; i < env.sb.words.size(); i++)
        lul_log::note($sformatf("%s: %s", label, word_text(env.sb.words[i])));
    endtask

    task automatic body();
      string stages[3] = '{"multiply", "accumulate", "sum"};
      start_up();
      env.allow_faults(1'b1, 1'b0, 1'b0);
      env.expect_count("MISMATCH", 0, 16'hFFFF);
      env.expect_count("CORRECTED_FIRST", 0, 16'hFFFF);
      env.expect_count("CORRECTED_SECOND", 0, 16'hFFFF);
      for (int copy = 0; copy < env.copies; copy++)
        for (int stage = 0; stage < 3; stage++) begin
          string name = $sformatf("%s valid of copy %0d", stages[stage], copy);
          step_case({name, ", after unit 7"}, copy, stage, 0);
          step_case({name, ", between steps"}, copy, stage, 1);
        end

      env.write_road(Twin, 60, 20, 2, 1'b1);
      for (int copy = 0; copy < env.copies; copy++)
        for (int stage = 0; stage < 3; stage++)
          head_case($sformatf("%s valid of copy %0d, after a head", stages[stage], copy), copy,
                    stage);
      env.allow_faults(1'b0, 1'b0, 1'b0);
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // gate_edge_lost
  // ==========================================================================

  // One edge of a single-flop gate enable is lost during a road: the flag
  // gate of either slot of the fault manager at a first result and in the
  // four cycles after unit 7 of the second result, and the late h7 load of
  // the MAC array of each copy at its first, sixth, twelfth and
  // twenty-first load. Slot 1 is reached by a road of road_b that holds
  // slot 0. Every road must end with its word, voted or masked, never
  // aborted. A lost flag edge in a third pass needs a second upset to start
  // that pass and is left to single_flop_gates.
  class test_gate_edge_lost extends lul_upset_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic edge_case(string label, int target, int copy, int index, int unit, int delay,
                             int mode, bit companion);
      longint at;
      longint other;
      int     first = env.sb.words.size();

      arm_hook(1, target, FmGateWatch, copy, index, mode, -1, 0, -1, -1, unit, delay);
      if (companion) send_road(road_b, 32, 3, 0, other);
      send_road(road_a, 32, companion ? 5 : 3, 0, at);
      env.drain(3000);
      disarm(1);

      lul_log::check(applied(1) == 1, $sformatf("%s: %0d lost edges", label, applied(1)));
      check_not_aborted(label, first, companion ? 2 : 1);
      for (int i = first; i < env.sb.words.size(); i++)
        if (env.sb.words[i].road == RoadWidth'(road_a))
          lul_log::note($sformatf("%s: %s", label, word_text(env.sb.words[i])));
    endtask

    task automatic body();
      start_up();
      env.allow_faults(1'b1, 1'b0, 1'b0);
      env.expect_count("MISMATCH", 0, 16'hFFFF);
      env.expect_count("CORRECTED_FIRST", 0, 16'hFFFF);
      env.expect_count("CORRECTED_SECOND", 0, 16'hFFFF);

      // flag gate of each slot
      for (int slot = 0; slot < 2; slot++) begin
        string name = $sformatf("flags of slot %0d", slot);
        edge_case({name, ", first result"}, FtFlagsGateSlot, slot, 0, 1, 0, 0, slot == 1);
        for (int delay = 0; delay < 4; delay++)
          edge_case($sformatf("%s, %0d cycles after unit 7 of the second result", name, delay),
                    FtFlagsGateSlot, slot, 1, 7, delay, 0, slot == 1);
      end

      // late h7 load of each copy
      for (int copy = 0; copy < env.copies; copy++) begin
        int loads[4] = '{0, 5, 11, 20};
        foreach (loads[k])
          edge_case($sformatf("late h7 of copy %0d, load %0d dropped", copy, loads[k] + 1),
                    FtLateHidden, copy, 0, 0, loads[k], 0, 1'b0);
      end

      env.allow_faults(1'b0, 1'b0, 1'b0);
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // retire_after_input_error
  // ==========================================================================

  // The port is stalled and one event gives count candidates on roads 20
  // and up. The output queue fills, both slots end holding a finished road,
  // and the other candidates wait in the pool. Each waiting header then
  // takes a double-bit upset, so the slot that retires first is reloaded in
  // its retire cycle with a candidate that fails its check and retires at
  // once with input_error, and so on for every waiting candidate. When the
  // port is ready again the other slot's finished road must leave within
  // Bound cycles. Before it can only come the words queued or on show at
  // the release, at most output_depth + 1, and the other candidates of the
  // pool, at most queue_depth - 1, one word per cycle. Two cycles more are
  // allowed for the retire and the queue's output register.
  class test_retire_after_input_error extends lul_upset_test;
    localparam int FirstRoad = 20;
    localparam int Group     = 14;
    localparam int Hits      = 12;
    localparam int Bound     = (LulCfgBarrel.output_depth + 1) + (QueueDepth - 1) + 2;

    int failed_total = 0;

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic stall_case(int count);
      bit          [31:0] valid;
      lul_hit_t           hits         [Layers];
      int                 crossing;
      longint             at;
      int                 first = env.sb.words.size();
      int                 failed       [$];
      logic        [17:0] held         [2];
      longint             written      [2];
      longint             release_cycle;
      int                 taken        [2];
      int                 last;
      string              label = $sformatf("%0d candidates", count);

      env.ready_percent = 0;
      road_hits(FirstRoad, first_layers(Hits), valid, hits);
      crossing = env.crossing_ahead(6);
      at       = env.schedule_event(crossing, valid, hits);
      env.wait_until(at + longint'(count) * latency_limit);

      // every waiting header fails its check
      for (int r = FirstRoad + count - 1; r >= FirstRoad; r--) begin
        arm_hook(0, FtHeader, FmMatchWaiting, 0, 0, HeaderMask + 3, HeaderMask + 7,
                 (longint'(r) << HeaderRoad) | crossing);
        env.wait_cycles(3);
        if (applied(0) > 0) begin
          failed.push_back(r);
          expect_input_error(crossing, r);
        end
        disarm(0);
      end
      failed_total += failed.size();
      lul_log::check(failed.size() > 0, {label, ": no candidate waited behind the slots"});
      lul_log::check(env.sb.words.size() == first, {label, ": a word was taken while stalled"});

      // the roads the slots hold
      for (int s = 0; s < 2; s++) begin
        bit good;
        held[s]    = env.vif.slot_road[s];
        written[s] = env.vif.head_write[s];
        good       = int'(held[s][11:0]) == crossing;
        foreach (failed[k]) if (int'(held[s][17:12]) == failed[k]) good = 1'b0;
        lul_log::check(good, $sformatf("%s: slot %0d holds crossing %0d road %0d", label, s,
                                       held[s][11:0], held[s][17:12]));
      end

      release_cycle     = env.cycle + 1;
      env.ready_percent = 100;
      env.drain(3000);

      lul_log::check(env.sb.words.size() == first + count, $sformatf(
                     "%s: %0d words", label, env.sb.words.size() - first));
      foreach (taken[s]) taken[s] = word_of(first, crossing, int'(held[s][17:12]));
      if (taken[0] < 0 || taken[1] < 0) begin
        lul_log::error($sformatf("%s: no word of a road held in a slot", label));
        return;
      end
      last = (env.sb.word_cycle[taken[1]] > env.sb.word_cycle[taken[0]]) ? 1 : 0;
      lul_log::check(written[last] < release_cycle, $sformatf(
                     "%s: head of slot %0d written at cycle %0d, after the release", label, last,
                     written[last]));
      lul_log::note($sformatf(
                    {
                      "%s: %0d failing headers; slot %0d road %0d, head written at cycle %0d, ",
                      "port ready at %0d, word taken at %0d: %0d cycles after the head, ",
                      "%0d after the release (bound %0d)"
                    },
                    label, failed.size(), last, held[last][17:12], written[last], release_cycle,
                    env.sb.word_cycle[taken[last]], env.sb.word_cycle[taken[last]] - written[last],
                    env.sb.word_cycle[taken[last]] - release_cycle, Bound));
      lul_log::check(env.sb.word_cycle[taken[last]] - release_cycle <= Bound, $sformatf(
                     "%s: the finished road of slot %0d left %0d cycles after the release, bound %0d",
                     label, last, env.sb.word_cycle[taken[last]] - release_cycle, Bound));
    endtask

    task automatic body();
      start_up();
      for (int r = FirstRoad; r < FirstRoad + 9; r++) env.write_road(r, 120, 4, 2, 1'b1);
      stall_case(9);
      for (int r = FirstRoad + 9; r < FirstRoad + Group; r++) env.write_road(r, 120, 4, 2, 1'b1);
      stall_case(Group);
      one_road(road_b);
      env.expect_count("INPUT_ERROR", failed_total, failed_total);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // straw_window_upset
  // ==========================================================================

  // The road builder holds the straws of the four records of a write-out word
  // (emit_straw_q) for the window compare alone, and the window bounds and
  // their step (emit_low_q, emit_high_q, emit_step_q) for the same compare.
  // One road of 32 hits, every hit in its window, is sent alone, and one bit
  // of one of these registers is flipped delay falling edges after it first
  // loads for that road, so while the road's word is written out. A straw bit
  // of weight 16 moves a hit 16 straws, out of the window of half-width 2.
  // The road's word is judged against the model: it must be the model's word
  // or carry corrected, uncorrectable, param_error or input_error. A word that
  // differs and carries none of them fails the test. The upset campaign found
  // such a word at straw bit 20 in the barrel build: one hit dropped, hits 30
  // for 31. The judgement is first checked on made-up words. The fault
  // counters may count, since a flagged word may come with its counter.
  class test_straw_window_upset extends lul_upset_test;
    // verilog_format: off
    localparam string FaultNames[13] = '{
        "FIFO_ECC", "FIFO_CORRECTED", "LAPPED", "EVENT_PARITY", "MISMATCH", "CORRECTED_FIRST",
        "CORRECTED_SECOND", "DOUBLE_FAULT", "INPUT_ERROR", "PARAM_SINGLE", "PARAM_DOUBLE",
        "SCRUB_CORRECTED", "CONFIG_PARITY"};
    // verilog_format: on

    int silent = 0;

    function new(lul_env env);
      super.new(env);
    endfunction

    // correct, flagged or silent
    function string outcome_of(lul_decision_t w, lul_decision_t expected);
      if (same_word(w, expected)) return "correct";
      if (w.flags.corrected || w.flags.uncorrectable || w.flags.param_error || w.flags.input_error)
        return "flagged";
      return "silent";
    endfunction

    // the judgement on made-up words of a road of 31 hits
    function void check_outcomes();
      lul_decision_t expected = '0;
      lul_decision_t w;
      expected.crossing  = 12'd1734;
      expected.road      = 6'd7;
      expected.hit_count = 6'd31;
      expected.score     = 8'd35;
      expected.bank      = 1'b1;
      expected           = lul_model::with_parity(expected);
      lul_log::check(outcome_of(expected, expected) == "correct", "judgement: the model's word");
      w = expected;
      w.hit_count = 6'd30;
      w = lul_model::with_parity(w);
      lul_log::check(outcome_of(w, expected) == "silent", "judgement: one hit dropped, no flag");
      w.flags.corrected = 1'b1;
      lul_log::check(outcome_of(w, expected) == "flagged", "judgement: one hit dropped, corrected");
      w.flags.corrected = 1'b0;
      w.flags.input_error = 1'b1;
      lul_log::check(outcome_of(w, expected) == "flagged", "judgement: one hit dropped, input_error");
      w = lul_env::aborted(expected, 1'b1, 1'b0);
      lul_log::check(outcome_of(w, expected) == "flagged", "judgement: aborted, uncorrectable");
      w = expected;
      w.score = '0;
      w.flags.param_error = 1'b1;
      lul_log::check(outcome_of(w, expected) == "flagged", "judgement: aborted, param_error");
      w = expected;
      w.flags.loss = 1'b1;
      lul_log::check(outcome_of(w, expected) == "correct", "judgement: the model's word with loss");
    endfunction

    task automatic window_case(string label, int target, int bit_a, int delay);
      bit            [31:0] valid;
      lul_hit_t             hits    [Layers];
      lul_decision_t        list    [$];
      lul_decision_t        expected;
      lul_event_exp         e = new();
      int                   crossing;
      int                   found = -1;
      int                   first = env.sb.words.size();
      longint               at;
      string                outcome;

      road_hits(road_a, AllLayers, valid, hits);
      crossing = env.crossing_ahead(6);
      env.view.road_table.event_words(crossing, valid, hits, list);
      foreach (list[i]) if (int'(list[i].road) == road_a) found = i;
      if (found < 0 || list.size() != 1 || int'(list[found].hit_count) != Layers) begin
        lul_log::error($sformatf("testbench: %s: %0d candidates, road %0d not alone with %0d hits",
                                 label, list.size(), road_a, Layers));
        return;
      end
      e.crossing = crossing;
      e.mask     = valid;
      e.hits     = hits;
      expected   = env.road_word(e, env.view, road_a, Layers, env.active_bank);

      env.sb.expect_words = 1'b0;
      arm_hook(0, target, FmLoad, 0, 0, bit_a, -1, 0, -1, -1, -1, delay);
      at = env.schedule_event(crossing, valid, hits);
      for (int i = 0; i < 4000 && word_of(first, crossing, road_a) < 0; i++) env.wait_cycles(1);
      env.wait_cycles(600);
      disarm(0);
      env.sb.expect_words = 1'b1;
      lul_log::check(applied(0) == 1, $sformatf("%s: %0d upsets applied, expected 1", label,
                                                applied(0)));
      lul_log::check(env.sb.words.size() == first + 1, $sformatf(
                     "%s: %0d words for one road", label, env.sb.words.size() - first));

      found = word_of(first, crossing, road_a);
      if (found < 0) begin
        lul_log::error($sformatf("%s: no word for %s", label, word_text(expected)));
        return;
      end
      outcome = outcome_of(env.sb.words[found], expected);
      lul_log::note($sformatf("%s: %s, event at cycle %0d\n          seen     %s\n          expected %s",
                              label, outcome, at, word_text(env.sb.words[found]),
                              word_text(expected)));
      if (outcome == "silent") begin
        silent++;
        lul_log::error($sformatf("%s: silent wrong word %s, expected %s", label,
                                 word_text(env.sb.words[found]), word_text(expected)));
      end
    endtask

    task automatic body();
      check_outcomes();
      start_up();
      foreach (FaultNames[i]) env.expect_count(FaultNames[i], 0, 16'hFFFF);
      one_road(road_b);

      // straws: bit 4 of the straw of record 2, as in the campaign, then of
      // records 0 and 3 in later words
      window_case("emit_straw_q bit 20, first word", FtEmitStraw, 20, 0);
      window_case("emit_straw_q bit 4, fourth word", FtEmitStraw, 4, 3);
      window_case("emit_straw_q bit 28, last word", FtEmitStraw, 28, 7);

      // window bounds of records 0 and 2, of records 1 and 3 (bit 56 raises
      // the bound, so no hit leaves), and their step, which a road of
      // road_b's slope sets apart first
      window_case("emit_low_q bit 12, first word", FtEmitLow, 12, 0);
      window_case("emit_low_q bit 41, third word", FtEmitLow, 41, 2);
      window_case("emit_high_q bit 25, first word", FtEmitHigh, 25, 0);
      window_case("emit_high_q bit 56, third word", FtEmitHigh, 56, 2);
      one_road(road_b);
      window_case("emit_step_q bit 3, first word", FtEmitStep, 3, 0);
      one_road(road_b);
      window_case("emit_step_q bit 8, first word", FtEmitStep, 8, 0);

      lul_log::note($sformatf("%0d silent wrong words", silent));
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // Factory
  // ==========================================================================

  class lul_upset_test_factory;
    static function lul_test create(string name, lul_env env);
      case (name)
        "upset_header_event": begin
          test_upset_header_event test = new(env);
          return test;
        end
        "fifo_head_written_back": begin
          test_fifo_head_written_back test = new(env);
          return test;
        end
        "valid_flop_idle": begin
          test_valid_flop_idle test = new(env);
          return test;
        end
        "gate_edge_lost": begin
          test_gate_edge_lost test = new(env);
          return test;
        end
        "retire_after_input_error": begin
          test_retire_after_input_error test = new(env);
          return test;
        end
        "straw_window_upset": begin
          test_straw_window_upset test = new(env);
          return test;
        end
        default: return null;
      endcase
    endfunction
  endclass

endpackage
