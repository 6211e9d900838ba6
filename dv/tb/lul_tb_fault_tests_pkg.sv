// ============================================================================
// lul_tb_fault_tests_pkg.sv : upset and fault-handling tests
// ============================================================================

package lul_tb_fault_tests_pkg;
  import lul_pkg::*;
  import lul_model_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;

  // counters read in one transfer, DISCARD to CONFIG_PARITY
  localparam bit [15:0] FaultBlockFirst = RegDiscard;
  localparam int        FaultBlockBytes = 16'h0170 - RegDiscard;

  // cell_t of a result buffer entry: h in [21:12], c in [11:0] of each unit
  localparam int ResultUnitBits = ActWidth + CellWidth;

  // ==========================================================================
  // Base of the fault tests
  // ==========================================================================

  class lul_fault_test extends lul_test;
    int start_count[4];
    int road_a;
    int road_b;

    function new(lul_env env);
      super.new(env);
      road_a = 5;
      road_b = 9;
    endfunction

    // ------------------------------------------------------------------------
    // Upset requests
    // ------------------------------------------------------------------------

    task automatic arm(int ch, lul_fault_target_e target, lul_fault_mode_e mode, int copy,
                       int index, int bit_a, int bit_b = -1, longint value = 0, int pass = -1,
                       int head = -1, int unit = -1, int delay = 0);
      env.vif.fault_target[ch]  = int'(target);
      env.vif.fault_mode[ch]    = int'(mode);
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

    task automatic disarm(int ch);
      env.vif.fault_request[ch] = 1'b0;
      env.wait_cycles(2);
    endtask

    function int applied(int ch);
      return env.vif.fault_count[ch] - start_count[ch];
    endfunction

    task automatic wait_applied(int ch, int cycles, string what);
      for (int i = 0; i < cycles && applied(ch) == 0; i++) env.wait_cycles(1);
      lul_log::check(applied(ch) > 0, $sformatf("%s: upset not applied in %0d cycles", what, cycles));
    endtask

    // The same bit is upset in the first copies of a TMR register at one
    // falling edge, one channel per copy.
    task automatic upset_copies(lul_fault_target_e target, int bit_a, int copies, string what);
      for (int c = 0; c < copies; c++) arm(c, target, FmNow, c, 0, bit_a);
      for (int c = 0; c < copies; c++) wait_applied(c, 4, what);
      for (int c = 0; c < copies; c++) disarm(c);
    endtask

    // With SCRUB = 1 the refresh strobe comes every RefreshTicks cycles.
    task automatic fast_refresh(bit on);
      env.write_reg(RegScrub, on ? 8'd1 : 8'(ResetScrub));
      env.wait_cycles(8);
    endtask

    // One copy is upset early in a refresh period of SCRUB = 1 and must be
    // seen apart until the next strobe, which must rewrite it. The words in
    // between are checked by the caller.
    localparam int CopyUpsetPhase = 16;
    longint copy_upset_cycle;

    task automatic upset_one_copy(lul_fault_target_e target, int bit_a, string what);
      arm(0, target, FmRefresh, 0, 0, bit_a, -1, 0, -1, -1, -1, CopyUpsetPhase);
      wait_applied(0, RefreshTicks + 20, what);
      disarm(0);
      copy_upset_cycle = env.cycle;
      lul_log::check(env.vif.tmr_differ === 1'b1, {what, ": upset copy not seen"});
    endtask

    task automatic expect_refreshed(string what);
      env.wait_until(copy_upset_cycle + RefreshTicks + 8);
      lul_log::check(env.vif.tmr_differ === 1'b0, {what, ": upset copy not rewritten by the refresh"});
    endtask

    // ------------------------------------------------------------------------
    // Counters and words
    // ------------------------------------------------------------------------

    task automatic read_faults(output int unsigned value[bit [15:0]]);
      byte unsigned data[$];
      env.read_regs(FaultBlockFirst, FaultBlockBytes, data);
      value.delete();
      for (int i = 0; i + 1 < data.size(); i += 2)
        value[FaultBlockFirst+16'(i)] = {data[i+1], data[i]};
    endtask

    function int unsigned delta(int unsigned prior[bit [15:0]], int unsigned later[bit [15:0]],
                                bit [15:0] address);
      return later[address] - prior[address];
    endfunction

    function lul_decision_t last_word();
      if (env.sb.words.size() == 0) return '0;
      return env.sb.words[$];
    endfunction

    // full road on road_a, its word taken
    task automatic one_road(int road = -1, int layers = 32);
      longint at;
      int     first = env.sb.words.size();
      send_road((road < 0) ? road_a : road, layers, 3, 0, at);
      env.drain(3000);
      lul_log::check(env.sb.words.size() == first + 1, $sformatf(
                     "%0d words for one road", env.sb.words.size() - first));
    endtask

    task automatic start_up(int window = 1);
      bring_up(8, 0, window);
      env.write_road(road_a, 60, 20, 2, 1'b1);
      env.write_road(road_b, 200, -24, 3, 1'b1);
      env.set_enable(1'b1);
    endtask

    // STATUS bit and alarm_o
    task automatic check_status_bit(int position, bit expected, string name);
      byte unsigned status;
      env.read_reg(RegStatus, status);
      lul_log::check(status[position] == expected, $sformatf(
                     "STATUS.%s %0b, expected %0b", name, status[position], expected));
      if (expected && !env.alarm_mask[position])
        lul_log::check(env.vif.alarm === 1'b1, $sformatf("alarm_o low with STATUS.%s", name));
    endtask

    // ------------------------------------------------------------------------
    // One upset in a road, which must end correct, voted or masked
    // ------------------------------------------------------------------------

    // The first result of the barrel build is copy 0 and of the end-cap
    // build pass 0
    task automatic voted_road(string label, lul_fault_target_e target, int copy, int index,
                              int bit_a, int pass, int unit, int delay, int slot_channels,
                              output bit reached);
      int unsigned   prior[bit [15:0]];
      int unsigned   later [bit [15:0]];
      int unsigned   mismatch;
      int unsigned   first;
      int unsigned   second;
      lul_decision_t w;
      int            outvoted;

      read_faults(prior);
      if (slot_channels) begin
        arm(0, target, FmLoad, 0, index, bit_a, -1, 0, pass, 0, unit, delay);
        arm(1, target, FmLoad, 1, index, bit_a, -1, 0, pass, 0, unit, delay);
      end else arm(0, target, FmLoad, copy, index, bit_a, -1, 0, pass, 0, unit, delay);
      one_road();
      disarm(0);
      if (slot_channels) disarm(1);
      lul_log::check(applied(0) + (slot_channels ? applied(1) : 0) == 1, $sformatf(
                     "%s: %0d upsets applied, expected 1", label,
                     applied(0) + (slot_channels ? applied(1) : 0)));
      read_faults(later);
      w        = last_word();
      mismatch = delta(prior, later, RegMismatch);
      first    = delta(prior, later, RegCorrectedFirst);
      second   = delta(prior, later, RegCorrectedSecond);
      reached  = mismatch > 0;
      lul_log::note($sformatf("%s: MISMATCH +%0d, CORRECTED_FIRST +%0d, CORRECTED_SECOND +%0d, %s",
                              label, mismatch, first, second, word_text(w)));
      lul_log::check(delta(prior, later, RegDoubleFault) == 0, $sformatf(
                     "%s: DOUBLE_FAULT after a single upset", label));
      lul_log::check(first + second == mismatch, $sformatf(
                     "%s: %0d votes for %0d mismatches", label, first + second, mismatch));
      lul_log::check(w.flags.corrected == (mismatch > 0), $sformatf(
                     "%s: corrected %0b after %0d mismatches", label, w.flags.corrected, mismatch));
      if (mismatch > 0 && !slot_channels && target inside {FtProduct, FtLaneWeight, FtGateSum}) begin
        outvoted = (env.copies == 2) ? copy : pass;
        lul_log::check((outvoted == 0 ? first : second) == mismatch, $sformatf(
                       "%s: the upset input %0d was not the one outvoted", label, outvoted));
      end
    endtask

    // several roads, at least one of them voted
    task automatic voted_roads(string label, lul_fault_target_e target, int index, int bit_a,
                               int unit = -1, int delay = 0, bit slot_channels = 1'b0);
      bit reached;
      int count = 0;
      for (int k = 0; k < 2 * 2; k++) begin
        int copy = (env.copies == 2) ? k % 2 : 0;
        int pass = (env.copies == 2) ? 0 : k % 2;
        voted_road($sformatf("%s copy %0d pass %0d", label, copy, pass), target, copy, index + k,
                   bit_a + k, pass, unit, delay, slot_channels, reached);
        count += int'(reached);
      end
      lul_log::check(count > 0, $sformatf("%s: no upset reached a compare", label));
    endtask

    function void allow_votes();
      env.allow_faults(1'b1, 1'b0, 1'b0);
      env.expect_count("MISMATCH", 0, 16'hFFFF);
      env.expect_count("CORRECTED_FIRST", 0, 16'hFFFF);
      env.expect_count("CORRECTED_SECOND", 0, 16'hFFFF);
    endfunction
  endclass

  // ==========================================================================
  // upset_mac, upset_activation, upset_result_buffer
  // ==========================================================================

  // One upset per road in a datapath register while it holds a first-pass
  // value: the step is voted and the word is the model's, with corrected
  class test_upset_mac extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      start_up();
      allow_votes();
      voted_roads("product", FtProduct, 13, 9, 3);
      voted_roads("lane weight", FtLaneWeight, 4, 4, 5);
      // bits 12 to 15 of the candidate gate g, the third 17-bit field
      voted_roads("gate sum", FtGateSum, 0, 46, 2);
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  class test_upset_activation extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      start_up();
      allow_votes();
      voted_roads("cell", FtCell, 0, 6);
      voted_roads("output gate", FtOutputGate, 0, 12);
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  // A result buffer entry upset after it was written and before its compare,
  // and one upset after its compare, while it still feeds the next step
  class test_upset_result_buffer extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      bit reached;
      int count = 0;
      start_up();
      allow_votes();
      for (int k = 0; k < 4; k++) begin
        voted_road($sformatf("result buffer %0d before compare", k % 2), FtResult, 0, k % 2,
                   CellWidth + 2, -1, 0, 1, 1, reached);
        count += int'(reached);
      end
      lul_log::check(count > 0, "result buffer before compare: no upset reached a compare");
      for (int k = 0; k < 2; k++)
        voted_road($sformatf("result buffer %0d after compare", k), FtResult, 0, k,
                   6 * ResultUnitBits + CellWidth + 1, -1, 7, 2, 1, reached);
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // upset_third_pass, double_fault_step, double_fault_head
  // ==========================================================================

  // A first-pass upset starts a third pass, and a second upset hits the
  // third pass of the same step. The barrel build still votes, because the
  // other copy's third result repeats its first one. The end-cap build has
  // no result left to vote with and aborts the road.
  class test_upset_third_pass extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      int unsigned   prior[bit [15:0]];
      int unsigned   later [bit [15:0]];
      lul_decision_t w;
      start_up();
      env.allow_faults(1'b1, env.copies == 1, 1'b0);
      env.expect_count("MISMATCH", 1, 1);
      env.expect_count("CORRECTED_FIRST", env.copies == 2, env.copies == 2);
      env.expect_count("DOUBLE_FAULT", env.copies == 1, env.copies == 1);
      read_faults(prior);
      // Product targets reach the sum word of a lane group, so each upset
      // is put on the tree that holds gate g in its pass. The forget gate
      // of the first step meets c = 0 and would mask it.
      arm(0, FtProduct, FmLoad, 0, 14, 9, -1, 0, 0, 0, 3);
      arm(1, FtProduct, FmLoad, 0, (env.copies == 2) ? 13 : 12, 11, -1, 0, 2, 0, 3);
      one_road();
      disarm(0);
      disarm(1);
      lul_log::check(applied(0) == 1 && applied(1) == 1, $sformatf(
                     "upsets applied: first pass %0d, third pass %0d", applied(0), applied(1)));
      read_faults(later);
      w = last_word();
      lul_log::note($sformatf("third-pass upset: %s", word_text(w)));
      if (env.copies == 2)
        lul_log::check(w.flags.corrected && !w.flags.uncorrectable, "barrel: word not voted");
      else
        lul_log::check(w.flags.uncorrectable && w.score == 0 && !w.decision,
                       "end-cap: word not aborted as uncorrectable");
      for (int i = 0; i < 4; i++) one_road((i % 2) ? road_b : road_a);
      finish_checks();
    endtask
  endclass

  // Both first results of one step (or of the head) upset at different bits,
  // so the third result equals neither
  class test_double_fault extends lul_fault_test;
    bit head;

    function new(lul_env env, bit head);
      super.new(env);
      this.head = head;
    endfunction

    task automatic body();
      lul_decision_t w;
      byte unsigned  status;
      int            second_copy = (env.copies == 2) ? 1 : 0;
      int            second_pass = (env.copies == 2) ? 0 : 1;
      int            unit = head ? 0 : 3;
      longint        at;
      int unsigned   overflow;

      start_up();
      one_road();
      env.allow_faults(1'b0, 1'b1, 1'b0);
      env.expect_count("MISMATCH", 1, 1);
      env.expect_count("DOUBLE_FAULT", 1, 1);
      if (head) begin
        // both head results of whichever slot runs the road
        for (int ch = 0; ch < 4; ch++) arm(ch, FtHeadResult, FmLoad, ch / 2, ch % 2, ch % 2);
      end else begin
        // tree of gate g in each first pass, as in upset_third_pass
        arm(0, FtProduct, FmLoad, 0, 14, 9, -1, 0, 0, 0, unit);
        arm(1, FtProduct, FmLoad, second_copy, (env.copies == 2) ? 14 : 13, 11, -1, 0,
            second_pass, 0, unit);
      end
      one_road();
      for (int ch = 0; ch < (head ? 4 : 2); ch++) disarm(ch);
      if (head)
        lul_log::check(applied(0) + applied(1) + applied(2) + applied(3) == 2 &&
                       applied(0) == applied(1), $sformatf(
                       "head upsets applied: %0d %0d %0d %0d", applied(0), applied(1), applied(2),
                       applied(3)));
      else
        lul_log::check(applied(0) == 1 && applied(1) == 1, $sformatf(
                       "upsets applied: first %0d, second %0d", applied(0), applied(1)));
      w = last_word();
      lul_log::note($sformatf("double fault in the %s: %s", head ? "head" : "step", word_text(w)));
      lul_log::check(w.flags.uncorrectable && w.score == 0 && !w.decision,
                     "word not aborted as uncorrectable");
      check_status_bit(StUncorrect, 1'b1, "UNCORRECTABLE");

      // The pool entry came back: more roads than the pool holds, then one
      // event of 18 candidates, of which the pool takes exactly 16
      env.allow_faults(1'b0, 1'b0, 1'b0);
      for (int i = 0; i < QueueDepth + 4; i++) one_road((i % 2) ? road_b : road_a, 12);
      for (int r = 40; r < 57; r++) env.write_road(r, 60, 20, 2, 1'b1);
      env.overflow_allowed = 1'b1;
      send_road(road_a, 32, 3, 0, at);
      env.drain();
      env.read_counter(RegCandOverflow, overflow);
      lul_log::check(overflow == 2, $sformatf(
                     "CAND_OVERFLOW %0d after 18 candidates into an empty pool, expected 2",
                     overflow));
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // stuck_lane
  // ==========================================================================

  // A product register of copy 0 held at one value for many roads. Every word
  // must be the model's, voted, or aborted with uncorrectable, and never
  // wrong without a flag.
  class test_stuck_lane extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      lul_track_gen tracks = new($urandom());
      int           clean = 0;
      int           voted = 0;
      int           aborted = 0;
      int           first;

      start_up();
      random_roads(6);
      env.allow_faults(1'b1, 1'b1, 1'b0);
      env.expect_count("MISMATCH", 0, 16'hFFFF);
      env.expect_count("CORRECTED_FIRST", 0, 16'hFFFF);
      env.expect_count("CORRECTED_SECOND", 0, 16'hFFFF);
      env.expect_count("DOUBLE_FAULT", 0, 16'hFFFF);
      first = env.sb.words.size();
      arm(0, FtProduct, FmStuck, 0, 17, 0, -1, 64'h1_5A5A);
      track_traffic(tracks, 40, 6, 12, 20);
      env.drain();
      disarm(0);
      for (int i = first; i < env.sb.words.size(); i++) begin
        if (env.sb.words[i].flags.uncorrectable) aborted++;
        else if (env.sb.words[i].flags.corrected) voted++;
        else clean++;
      end
      lul_log::note($sformatf("stuck lane 17 of copy 0: %0d words, %0d voted, %0d aborted, %0d clean",
                              env.sb.words.size() - first, voted, aborted, clean));
      $display("STUCK_LANE voted %0d aborted %0d clean %0d", voted, aborted, clean);
      if (env.copies == 2)
        lul_log::check(aborted == 0, $sformatf(
                       "barrel: %0d roads aborted, a stuck lane in one copy must be outvoted",
                       aborted));
      lul_log::check(voted + aborted > 0, "the stuck lane never reached a compare");
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // upset_tmr, tmr_refresh
  // ==========================================================================

  // One copy of a TMR register upset during a road is masked: the word is
  // the model's without any flag and nothing is counted
  class test_upset_tmr extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic masked(string label, lul_fault_target_e target, int copy, int bit_a,
                          bit per_slot);
      longint at;
      int     first = env.sb.words.size();
      send_road(road_a, 32, 3, 0, at);
      env.wait_until(at + 120);
      arm(0, target, FmNow, copy, 0, bit_a);
      if (per_slot) arm(1, target, FmNow, copy, 1, bit_a);
      env.wait_cycles(4);
      lul_log::check(applied(0) == 1 && (!per_slot || applied(1) == 1), {label, ": upset not applied"});
      disarm(0);
      if (per_slot) disarm(1);
      env.drain(3000);
      lul_log::check(env.sb.words.size() == first + 1, $sformatf(
                     "%s: %0d words for one road", label, env.sb.words.size() - first));
      lul_log::note($sformatf("%s copy %0d bit %0d: %s", label, copy, bit_a, word_text(last_word())));
    endtask

    task automatic body();
      start_up();
      masked("committed h", FtCommittedH, 0, 3, 1);
      masked("committed c", FtCommittedC, 1, 40, 1);
      masked("committed h", FtCommittedH, 2, 77, 1);
      masked("slot road header", FtSlotRoad, 1, 2, 1);
      masked("slot records", FtSlotRecords, 2, 7, 1);
      masked("slot control", FtSlotControl, 0, 1, 1);
      masked("crossing counter", FtCounter, 1, 4, 0);
      masked("pool busy bits", FtBusy, 2, 0, 0);
      masked("pool busy bits", FtBusy, 0, 9, 0);
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  // A copy upset in the cycle of the refresh strobe is restored by it, so a
  // later upset of another copy of the same register is masked as well. SCRUB
  // is set to 1 so that the strobe comes every 256 cycles.
  class test_tmr_refresh extends lul_fault_test;
    localparam int Interval = 1;
    localparam int Period = RefreshTicks * Interval;
    localparam int RefreshLast = Period - 1;

    function new(lul_env env);
      super.new(env);
    endfunction

    // The copies are compared by tb_faults while channel 0 names the register
    task automatic pair(string label, lul_fault_target_e target, int index, int bit_a);
      arm(0, target, FmRefresh, 0, index, bit_a, -1, 0, -1, -1, -1, RefreshLast);
      wait_applied(0, Period + 20, {label, " before the refresh"});
      env.wait_cycles(3);
      lul_log::check(env.vif.tmr_differ === 1'b0, {label, ": copy 0 not restored by the refresh"});
      disarm(0);
      arm(0, target, FmNow, 1, index, bit_a);
      wait_applied(0, 10, {label, " after the refresh"});
      env.wait_cycles(2);
      lul_log::check(env.vif.tmr_differ === 1'b1, {label, ": upset of copy 1 not seen"});
      env.wait_cycles(Period + 6);
      lul_log::check(env.vif.tmr_differ === 1'b0, {label, ": copy 1 not restored by the refresh"});
      disarm(0);
    endtask

    task automatic body();
      start_up();
      env.write_reg(RegScrub, 8'(Interval));
      one_road();
      pair("pool busy bits", FtBusy, 0, 5);
      pair("committed h of slot 0", FtCommittedH, 0, 15);
      pair("committed c of slot 1", FtCommittedC, 1, 30);
      pair("slot 0 control", FtSlotControl, 0, 2);
      for (int i = 0; i < QueueDepth + 2; i++) one_road((i % 2) ? road_b : road_a, 10);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // upset_param_scrub
  // ==========================================================================

  // A single-bit error in a weight word is corrected on every read and
  // counted in PARAM_SINGLE. The scrubber then writes it back and counts
  // SCRUB_CORRECTED once, and the reads stop counting.
  class test_upset_param_scrub extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      int unsigned single_before;
      int unsigned single_after;
      int unsigned scrubbed;
      int unsigned scrub_double;
      start_up();
      env.write_reg(RegScrub, 8'd0);
      env.inject(env.active_bank, 3, 72'h1 << 17);
      for (int i = 0; i < 3; i++) one_road();
      env.read_counter(RegParamSingle, single_before);
      lul_log::check(single_before > 0, "PARAM_SINGLE zero after roads on a word with an error");

      // scrubber on, two sweeps of both banks
      env.write_reg(RegScrub, 8'd4);
      env.wait_cycles(2 * 2 * BankWords * 4 + 200);
      env.read_counter(RegScrubCorrected, scrubbed);
      lul_log::check(scrubbed == 1, $sformatf("SCRUB_CORRECTED %0d, expected 1", scrubbed));
      env.read_counter(RegParamSingle, single_before);
      for (int i = 0; i < 3; i++) one_road();
      env.read_counter(RegParamSingle, single_after);
      lul_log::check(single_after == single_before, $sformatf(
                     "PARAM_SINGLE went from %0d to %0d after the write-back", single_before,
                     single_after));

      // a double-bit error in the shadow bank, found by the scrubber
      env.inject(!env.active_bank, 20, (72'h1 << 2) | (72'h1 << 50));
      env.wait_cycles(2 * BankWords * 4 + 200);

      // The count rises on every pass over the word, so the scrubber is
      // stopped before it is read.
      env.write_reg(RegScrub, 8'd0);
      env.read_counter(RegScrubDouble, scrub_double);
      lul_log::check(scrub_double >= 1, "SCRUB_DOUBLE zero after a double-bit error");
      check_status_bit(StParamDouble, 1'b1, "PARAM_DOUBLE");
      env.expect_count("PARAM_SINGLE", single_after, single_after);
      env.expect_count("SCRUB_CORRECTED", 1, 1);
      env.expect_count("SCRUB_DOUBLE", scrub_double, scrub_double);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // scrub_host_write
  // ==========================================================================

  // A host byte written between the scrubber's read of a word and its
  // write-back must stay. The scrubber's visits are timed from its first
  // write-back of an injected error, and the host's commit from a first
  // write, then writes are placed on the cycles just before the next visits.
  class test_scrub_host_write extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic timed_write(int address, byte unsigned value, output longint commit,
                               output longint started);
      bit acks[$];
      started = env.vif.hook_cycle;
      env.write_regs(RegParamBase + 16'(address), '{value}, acks);
      commit = env.vif.watch_change;
      lul_log::check(acks.size() == 1 && acks[0], "PARAM write refused");
    endtask

    task automatic body();
      localparam int Interval = 32;
      int           word = 11;
      int           address = 8 * word + 3;
      bit           shadow;
      longint       commit;
      longint       started;
      longint       offset;
      longint       period = 2 * BankWords * Interval;
      longint       visit;
      byte unsigned value;
      int           kept = 0;

      start_up();
      shadow = !env.active_bank;
      env.vif.watch_bank = int'(shadow);
      env.vif.watch_word = word;

      // host commit time within a one-byte write
      env.write_reg(RegScrub, 8'd0);
      timed_write(address, 8'h11, commit, started);
      offset = commit - started;
      lul_log::note($sformatf("a one-byte PARAM write commits %0d cycles after it starts", offset));

      // scrubber visit of the word
      env.write_reg(RegScrub, 8'(Interval));
      env.inject(shadow, word, 72'h1 << 40);
      env.wait_cycles(2);
      started = env.vif.hook_cycle;
      while (env.vif.watch_change <= started && env.vif.hook_cycle < started + 2 * period)
        env.wait_cycles(1);
      visit = env.vif.watch_change;
      lul_log::check(visit > started, "scrubber did not write the word back");

      // writes committed 1 to 4 cycles before the next write-backs
      for (int k = 1; k <= 4; k++) begin
        byte unsigned host = 8'(8'h30 + k);
        longint target;
        env.inject(shadow, word, 72'h1 << (40 + k));
        visit += period * ((env.vif.hook_cycle + offset + 50 - visit) / period + 1);
        target = visit - k;
        while (env.vif.hook_cycle < target - offset) env.wait_cycles(1);
        timed_write(address, host, commit, started);
        lul_log::note($sformatf("host byte committed %0d cycles before the expected write-back",
                                visit - commit));
        env.wait_cycles(Interval * 2);
        env.read_reg(RegParamBase + 16'(address), value);
        lul_log::check(value == host, $sformatf(
                       "PARAM byte %0d reads 0x%02x after the scrubber visit, the host wrote 0x%02x",
                       address, value, host));
        kept += int'(value == host);
      end
      env.write_reg(RegScrub, 8'd0);
      env.expect_count("SCRUB_CORRECTED", 1, 5);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // Buffer upsets of DR-03
  // ==========================================================================

  class lul_buffer_test extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    // Two crossings of road_a two apart, which WINDOW = 4 keeps open
    // together, so that the second hit of FaultLayer waits behind the head
    task automatic two_crossings(output int crossing, output lul_hit_t second_hit,
                                 output longint at);
      bit       [31:0] valid;
      lul_hit_t        hits  [Layers];
      int              base = env.crossing_ahead(6);
      road_hits(road_a, AllLayers, valid, hits);
      void'(env.schedule_event(base, valid, hits));
      road_hits(road_a, AllLayers, valid, hits);
      crossing = (base + 2) % env.orbit;
      hits[FaultLayer].crossing = CrossingWidth'(crossing);
      second_hit = hits[FaultLayer];
      at = env.schedule_event(crossing, valid, hits);
    endtask

    // A crossing bit of the stored second hit, corrected when it is read
    task automatic fifo_entry();
      int       crossing;
      lul_hit_t hit;
      longint   at;
      int unsigned corrected;
      two_crossings(crossing, hit, at);
      arm(0, FtFifoEntry, FmMatch, 0, 0, 20 + 3, -1, longint'(hit));
      wait_applied(0, 40, "FIFO entry");
      disarm(0);
      env.drain(3000);
      env.read_counter(RegFifoCorrected, corrected);
      lul_log::check(corrected == 1, $sformatf("FIFO_CORRECTED %0d after a FIFO entry upset",
                                               corrected));
    endtask

    // The registered head, upset while a second hit waits behind it
    task automatic fifo_head();
      int       crossing;
      lul_hit_t hit;
      longint   at;
      two_crossings(crossing, hit, at);
      // the head loads a cycle after the hit, behind the entry register
      env.wait_until(at + 2);
      arm(0, FtFifoHead, FmNow, 0, 0, 20 + 2);
      wait_applied(0, 4, "FIFO head");
      disarm(0);
      env.drain(3000);
    endtask

    // Straw bits of an event buffer. One flipped bit is corrected and the
    // road's word is the model's. Two flipped bits of one hit discard the
    // event with a loss, which a single bit did before the buffers had a
    // SECDED code (interface section 4.5).
    task automatic event_straw(bit twice);
      longint      at;
      int          crossing;
      int          first = env.sb.words.size();
      int          straw_bit = $bits(lul_event_hit_t) * FaultLayer + 13;
      int unsigned earlier;
      int unsigned parity;
      env.read_counter(RegEventParity, earlier);
      send_road(road_a, 32, 6, 0, at);
      crossing = env.crossing_at(at);
      arm(0, FtEventHit, FmMatch, 0, 0, straw_bit, twice ? straw_bit - 1 : -1,
          longint'(crossing));
      wait_applied(0, 200, "event buffer");
      disarm(0);
      if (twice) begin
        forget(crossing);
        env.sb.note_loss(env.cycle, 1'b1);
      end
      env.drain(3000);
      env.read_counter(RegEventParity, parity);
      if (twice) begin
        lul_log::check(env.sb.words.size() == first,
                       "a word came from an event with a double error");
        lul_log::check(parity == earlier + 1, $sformatf(
                       "EVENT_PARITY %0d after a double event upset, %0d before", parity, earlier));
        one_road(road_b);
        lul_log::check(last_word().flags.loss, "no loss flag after the discarded event");
      end else begin
        lul_log::check(env.sb.words.size() == first + 1 && last_word().flags == '0,
                       "single event upset: no clean word for the road");
        lul_log::check(parity == earlier, $sformatf(
                       "EVENT_PARITY %0d after a single event upset, %0d before", parity, earlier));
      end
    endtask

    // A header mask bit or a record bit of a waiting candidate: the road is
    // aborted with input_error. The header needs a second flipped bit since
    // the headers have a SECDED code (interface section 4.5).
    task automatic queue_entry(bit record);
      longint        at;
      int            crossing;
      bit     [31:0] valid;
      lul_hit_t      hits  [Layers];
      lul_record_t   expected;
      int unsigned   inputs;
      int            layer = 9;
      int            first = env.sb.words.size();
      road_hits(road_a, AllLayers, valid, hits);
      crossing = env.crossing_ahead(6);
      at = env.schedule_event(crossing, valid, hits);
      env.allow_faults(1'b0, 1'b0, 1'b1);
      if (record) begin
        expected = '{parity: 1'b0, ht: hits[layer].ht, tot: hits[layer].tot,
                     drift: hits[layer].drift};
        arm(0, FtRecord, FmMatch, 0, layer / RecordsPerWord, RecordWidth * (layer % RecordsPerWord)
            + 2, -1, (longint'(expected[11:0]) << 18) | (longint'(road_a) << 12) | crossing, -1,
            -1, layer % RecordsPerWord);
      end else
        arm(0, FtHeader, FmMatch, 0, 0, 18 + 31, 18 + 30, (longint'(road_a) << 12) | crossing);
      wait_applied(0, 400, record ? "queue record" : "queue header");
      disarm(0);
      env.drain(3000);
      env.allow_faults(1'b0, 1'b0, 1'b0);
      lul_log::check(env.sb.words.size() == first + 1 && last_word().flags.input_error,
                     $sformatf("%s upset: no word with input_error", record ? "record" : "header"));
      env.read_counter(RegInputError, inputs);
      lul_log::note($sformatf("%s upset: %s, INPUT_ERROR %0d", record ? "record" : "header",
                              word_text(last_word()), inputs));
    endtask

    // One flipped header bit of a waiting candidate, the mask, the crossing
    // or a check bit, is corrected and the road's word is the model's.
    task automatic queue_header_single(int bit_a);
      longint      at;
      int          crossing;
      bit   [31:0] valid;
      lul_hit_t    hits  [Layers];
      int unsigned earlier;
      int unsigned inputs;
      int          first = env.sb.words.size();
      env.read_counter(RegInputError, earlier);
      road_hits(road_a, AllLayers, valid, hits);
      crossing = env.crossing_ahead(6);
      at = env.schedule_event(crossing, valid, hits);
      arm(0, FtHeader, FmMatch, 0, 0, bit_a, -1, (longint'(road_a) << 12) | crossing);
      wait_applied(0, 400, "queue header");
      disarm(0);
      env.drain(3000);
      env.read_counter(RegInputError, inputs);
      lul_log::check(env.sb.words.size() == first + 1 && last_word().flags == '0, $sformatf(
                     "header bit %0d upset: no clean word for the road", bit_a));
      lul_log::check(inputs == earlier, $sformatf(
                     "INPUT_ERROR %0d after a single header upset, %0d before", inputs, earlier));
    endtask

    // drop the expected words of a crossing
    function void forget(int crossing);
      for (int i = env.sb.pending.size() - 1; i >= 0; i--)
        if (env.sb.pending[i].crossing == crossing) env.sb.pending.delete(i);
    endfunction

    // An entry of a full output queue, corrected when it leaves
    task automatic output_queue(int bit_a);
      longint at;
      int     first = env.sb.words.size();
      env.ready_percent = 0;
      for (int i = 0; i < 6; i++) begin
        send_road((i % 2) ? road_b : road_a, 10, 3, 0, at);
        env.wait_cycles(300);
      end
      env.wait_cycles(1500);
      env.allow_faults(1'b1, 1'b0, 1'b0);
      arm(0, FtOutQueue, FmMatch, 0, 1, bit_a);
      wait_applied(0, 10, "output queue");
      disarm(0);
      env.ready_percent = 100;
      env.drain(3000);
      env.allow_faults(1'b0, 1'b0, 1'b0);
      begin
        int corrected = 0;
        for (int i = first; i < env.sb.words.size(); i++)
          corrected += int'(env.sb.words[i].flags.corrected);
        lul_log::check(corrected == 1, $sformatf(
                       "%0d words with corrected after one output queue upset of bit %0d",
                       corrected, bit_a));
      end
    endtask
  endclass

  class test_upset_fifo_entry extends lul_buffer_test;
    function new(lul_env env);
      super.new(env);
    endfunction
    task automatic body();
      start_up(4);
      env.expect_count("FIFO_CORRECTED", 1, 1);
      fifo_entry();
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  class test_upset_fifo_head extends lul_buffer_test;
    function new(lul_env env);
      super.new(env);
    endfunction
    task automatic body();
      start_up(4);
      env.expect_count("FIFO_CORRECTED", 1, 1);
      fifo_head();
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  class test_upset_event extends lul_buffer_test;
    function new(lul_env env);
      super.new(env);
    endfunction
    task automatic body();
      start_up();
      env.expect_count("EVENT_PARITY", 1, 1);
      event_straw(1'b0);
      event_straw(1'b1);
      finish_checks();
    endtask
  endclass

  class test_upset_queue extends lul_buffer_test;
    function new(lul_env env);
      super.new(env);
    endfunction
    task automatic body();
      start_up();
      env.expect_count("INPUT_ERROR", 2, 2);
      queue_header_single(18 + 31);
      queue_header_single(3);
      queue_header_single($bits(lul_header_t) + 2);
      queue_entry(1'b0);
      queue_entry(1'b1);
      one_road(road_b);
      check_status_bit(StInputError, 1'b1, "INPUT_ERROR");
      finish_checks();
    endtask
  endclass

  // a score bit and the parity bit of a queued decision word
  class test_upset_output_queue extends lul_buffer_test;
    function new(lul_env env);
      super.new(env);
    endfunction
    task automatic body();
      start_up();
      output_queue(26);
      output_queue(40);
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  // DR-03: a FIFO crossing field, an event straw field and a queue record.
  // The event needs two flipped straw bits to be discarded, since the event
  // buffers have a SECDED code.
  class test_dr03_buffers extends lul_buffer_test;
    function new(lul_env env);
      super.new(env);
    endfunction
    task automatic body();
      start_up(4);
      env.expect_count("FIFO_CORRECTED", 1, 1);
      env.expect_count("EVENT_PARITY", 1, 1);
      env.expect_count("INPUT_ERROR", 1, 1);
      fifo_entry();
      event_straw(1'b1);
      queue_entry(1'b1);
      for (int i = 0; i < 4; i++) one_road((i % 2) ? road_b : road_a);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // config_parity_road, config_parity_register
  // ==========================================================================

  // One upset copy of a road-table entry or a configuration register is
  // outvoted: the words are the model's without a flag, and the refresh
  // rewrites the copy. The same bit upset in two copies fails the parity and
  // raises config_error in every word until the register is written again.
  class test_config_parity extends lul_fault_test;
    bit road_entry;

    function new(lul_env env, bit road_entry);
      super.new(env);
      this.road_entry = road_entry;
    endfunction

    task automatic body();
      int unsigned rises;
      int          first;
      start_up();
      env.write_road(FaultRoad, 120, 4, 2, 1'b1);
      one_road(FaultRoad);

      // one copy
      fast_refresh(1'b1);
      if (road_entry) upset_one_copy(FtRoadEntry, 3, "road entry upset of one copy");
      else upset_one_copy(FtConfig, 2, "configuration upset of one copy");
      one_road(FaultRoad);
      one_road(road_b);
      lul_log::check(env.vif.alarm === 1'b0, "alarm_o high after an upset of one copy");
      check_status_bit(StConfigError, 1'b0, "CONFIG_ERROR");
      env.read_counter(RegConfigParity, rises);
      lul_log::check(rises == 0, $sformatf("CONFIG_PARITY %0d after one copy, expected 0", rises));
      expect_refreshed("one copy");
      fast_refresh(1'b0);

      // two copies
      env.sb.config_state = 2;
      if (road_entry) upset_copies(FtRoadEntry, 3, 2, "road entry upset");
      else upset_copies(FtConfig, 2, 2, "configuration upset");
      env.wait_cycles(8);
      env.sb.config_state = 1;
      lul_log::check(env.vif.alarm === 1'b1, "alarm_o low after a configuration parity error");

      // words carry the flag, and a failing entry never matches
      first = env.sb.words.size();
      if (road_entry) begin
        longint at;
        env.sb.config_state = 1;
        send_road(FaultRoad, 32, 3, 0, at);
        env.wait_until(at + 2 * env.window + 8);
        forget_road(FaultRoad);
        env.drain(3000);
        lul_log::check(env.sb.words.size() == first, "a road with a parity error matched");
      end
      for (int i = 0; i < 3; i++) one_road((i % 2) ? road_b : road_a);
      check_status_bit(StConfigError, 1'b1, "CONFIG_ERROR");
      env.set_alarm_mask(8'h20);
      env.wait_cycles(4);
      lul_log::check(env.vif.alarm === 1'b0, "alarm_o high with STATUS.CONFIG_ERROR masked");
      env.set_alarm_mask(8'h00);

      // written again, the flag ends
      env.sb.config_state = 2;
      if (road_entry) env.write_road(FaultRoad, 120, 4, 2, 1'b1);
      else env.write_reg(RegScrub, 8'(ResetScrub));
      env.wait_cycles(40);
      env.sb.config_state = 0;
      one_road(FaultRoad);
      one_road();
      env.read_counter(RegConfigParity, rises);
      lul_log::check(rises == 1, $sformatf("CONFIG_PARITY %0d, expected 1", rises));
      env.expect_count("CONFIG_PARITY", 1, 1);
      finish_checks();
    endtask

    // the event's words without the failing road
    function void forget_road(int road);
      foreach (env.sb.pending[i])
      foreach (env.sb.pending[i].outcomes[o])
      for (int k = env.sb.pending[i].outcomes[o].slots.size() - 1; k >= 0; k--)
      if (env.sb.pending[i].outcomes[o].slots[k].road == road)
        env.sb.pending[i].outcomes[o].slots.delete(k);
      for (int i = env.sb.pending.size() - 1; i >= 0; i--)
      if (env.sb.pending[i].outcomes.size() == 1 && env.sb.pending[i].outcomes[0].slots.size() == 0)
        env.sb.pending.delete(i);
    endfunction
  endclass

  // ==========================================================================
  // lapped_crossings
  // ==========================================================================

  // The port stalls for more than one orbit under traffic and the pool
  // fills. Every event then matches 63 roads, whose write-out keeps the road
  // builder busy, and with ORBIT = 512 the closed pointer falls to the lap
  // distance. Such crossings are closed without an event, counted in LAPPED
  // and DISCARD, and reported by loss.
  class test_lapped_crossings extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      localparam int Orbit = 512;
      bit       [31:0] valid;
      lul_hit_t        hits         [Layers];
      longint          release_cycle;
      int unsigned     lapped;
      int unsigned     discard;
      int              first;
      int              crossing;
      bit              loss_seen = 1'b0;

      bring_up(8, 0, 1);
      env.set_orbit(Orbit);
      env.sync_counter();
      for (int r = 0; r < Roads; r++)
        if (r != road_b) env.write_road(r, 60, 20, 2, 1'b1);
      env.write_road(road_b, 200, -24, 3, 1'b1);
      env.set_enable(1'b1);
      env.overflow_allowed = 1'b1;
      env.align_exact      = 1'b0;
      env.expect_count("LAPPED", 1, 16'hFFFF);

      // a stalled port for four orbits, with an event in each of 12 crossings
      env.ready_percent = 0;
      crossing = env.crossing_ahead(4);
      for (int i = 0; i < 12; i++) begin
        road_hits(road_a, AllLayers, valid, hits);
        void'(env.schedule_event((crossing + i) % Orbit, valid, hits));
      end
      env.wait_cycles(4 * 2 * Orbit);
      release_cycle = env.cycle;
      env.sb.note_loss(release_cycle, 1'b1);
      env.ready_percent = 100;
      env.drain(3000);

      // alignment resumes: every later road gives its word
      first = env.sb.words.size();
      for (int i = 0; i < 6; i++) one_road(road_b, 20);
      lul_log::check(env.sb.words.size() - first == 6, $sformatf(
                     "%0d words for 6 roads after the stall", env.sb.words.size() - first));

      foreach (env.sb.words[i])
        if (env.sb.word_cycle[i] > release_cycle && env.sb.words[i].flags.loss) loss_seen = 1'b1;
      lul_log::check(loss_seen, "no loss flag after the lapped crossings");
      env.read_counter(RegLapped, lapped);
      env.read_counter(RegDiscard, discard);
      lul_log::note($sformatf("LAPPED %0d, DISCARD %0d", lapped, discard));
      lul_log::check(discard > 0, "DISCARD zero after lapped crossings with buffered hits");
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // gate_latch_upset
  // ==========================================================================

  // Each clock-gate latch is flipped while its clock is high, during a road
  // and between roads. The roots of the ingest are flipped as the hits
  // enter. Every word must be the model's, voted or aborted with
  // a flag.
  class test_gate_latch_upset extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      longint at;
      int     gates = 3 + 2 * env.copies;
      start_up();
      env.allow_faults(1'b1, 1'b1, 1'b0);
      env.expect_count("MISMATCH", 0, 16'hFFFF);
      env.expect_count("CORRECTED_FIRST", 0, 16'hFFFF);
      env.expect_count("CORRECTED_SECOND", 0, 16'hFFFF);
      env.expect_count("DOUBLE_FAULT", 0, 16'hFFFF);
      env.expect_count("PARAM_SINGLE", 0, 16'hFFFF);
      for (int g = 0; g < gates; g++) begin
        int index = (g < 3) ? g : 3 + (g - 3) / env.copies;
        int copy = (g < 3) ? 0 : (g - 3) % env.copies;
        for (int when = 0; when < 3; when++) begin
          send_road(road_a, 32, 3, 0, at);
          env.wait_until(at + 40 + 97 * when);
          arm(0, FtGateLatch, FmNow, copy, index, 0);
          wait_applied(0, 4, "gate latch");
          disarm(0);
          env.drain(3000);
        end
      end

      // the data root and one copy root of the ingest, as the hits enter and
      // after the event has left
      for (int g = 0; g < 2; g++) begin
        int offsets[3] = '{0, 2, 60};
        foreach (offsets[w]) begin
          send_road(road_a, 32, 3, 0, at);
          env.wait_until(at + offsets[w]);
          arm(0, FtGateLatch, FmNow, g, 5 + g, 0);
          wait_applied(0, 4, "ingest root latch");
          disarm(0);
          env.drain(3000);
        end
      end
      for (int i = 0; i < 4; i++) one_road((i % 2) ? road_b : road_a);
      finish_checks();
    endtask
  endclass

  // The data root and each copy root of the road builder and the candidate
  // pool are flipped while the clock is high, during a road and between
  // roads. A root that opens gives an extra edge that the hold multiplexers
  // absorb, one that closes shortens a pulse, so every word must be the
  // model's without a flag.
  class test_builder_root_upset extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      longint at;
      int     edges = env.vif.gate_edges;
      start_up();
      for (int g = 0; g < 8; g++) begin
        lul_fault_target_e target = (g < 2) ? FtGateLatch : FtTmrGate;
        int index = (g < 2) ? 12 + g : 4 + (g - 2) / 3;
        int copy = (g < 2) ? 0 : (g - 2) % 3;
        for (int when = 0; when < 3; when++) begin
          int first = env.sb.words.size();
          send_road(road_a, 32, 3, 0, at);
          env.wait_until(at + 40 + 97 * when);
          arm(0, target, FmNow, copy, index, 0);
          wait_applied(0, 4, "root gate latch");
          disarm(0);
          env.drain(3000);
          lul_log::check(env.sb.words.size() == first + 1, $sformatf(
                         "root gate %0d: %0d words for one road", g, env.sb.words.size() - first));
        end
      end
      lul_log::note($sformatf("%0d copy-root upsets found their root closed",
                              env.vif.gate_edges - edges));
      for (int i = 0; i < 4; i++) one_road((i % 2) ? road_b : road_a);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // threshold_head_sweep, threshold_third_pass
  // ==========================================================================

  // MISMATCH, CORRECTED_FIRST, CORRECTED_SECOND and DOUBLE_FAULT
  localparam bit [15:0] VoteCounters[4] = '{
      RegMismatch, RegCorrectedFirst, RegCorrectedSecond, RegDoubleFault
  };
  localparam string     VoteNames   [4] = '{
      "MISMATCH", "CORRECTED_FIRST", "CORRECTED_SECOND", "DOUBLE_FAULT"
  };

  // One road of 31 straws and random weights. Road A is scored by the model
  // first, so that THRESHOLD can be set one above its score and then written
  // to its score while its head runs.
  class lul_threshold_test extends lul_fault_test;
    localparam int Road           = 0;
    localparam int MinHits        = 32;
    localparam int HeadWeightByte = 448;
    localparam int HeadBiasByte   = 456;

    longint      hook_offset;  // hook cycle minus testbench cycle
    longint      write_lead;   // start of a one-byte write to its commit
    int unsigned votes[4];

    function new(lul_env env);
      super.new(env);
      env.max_cycles = 40_000_000;
    endfunction

    task automatic set_up();
      longint start;

      // Head weights and bias are kept small so that scores spread over the
      // range instead of saturating at 0 or 255.
      foreach (weights[a]) weights[a] = 8'($urandom());
      for (int j = 0; j < Units; j++) weights[HeadWeightByte+j] = 8'(int'($urandom_range(7)) - 4);
      weights[HeadBiasByte] = 8'(int'($urandom_range(15)) - 8);
      bring_up(MinHits, 0, 1);
      env.write_road(Road, 128, 0, 15, 1'b1);
      env.set_enable(1'b1);
      @(negedge env.vif.clk);
      hook_offset = env.vif.hook_cycle - env.cycle;

      start = env.cycle;
      set_threshold(threshold ^ 1);
      write_lead = env.vif.threshold_change - hook_offset - start;
      lul_log::check(write_lead > 0, "THRESHOLD write never reached the committed configuration");
      lul_log::note($sformatf("a one-byte THRESHOLD write commits %0d cycles after it starts",
                              write_lead));
      read_votes(votes);
    endtask

    // ------------------------------------------------------------------------
    // THRESHOLD
    // ------------------------------------------------------------------------

    function lul_view view_at(int value);
      lul_model road_table = env.table_copy();
      lul_view  next;
      road_table.set_config(value, MinHits, 0);
      next = new(road_table, env.view.enable);
      return next;
    endfunction

    // with no road in flight
    task automatic set_threshold(int value);
      env.write_reg(RegThreshold, 8'(value));
      env.view = view_at(value);
    endtask

    // Written so that it commits at cycle target. Roads in flight may follow
    // either value.
    task automatic timed_threshold(int value, longint target, output longint commit);
      if (target - write_lead <= env.cycle)
        lul_log::error($sformatf("testbench: THRESHOLD commit at %0d asked too late", target));
      env.begin_change(view_at(value));
      env.wait_until(target - write_lead);
      env.write_reg(RegThreshold, 8'(value));
      env.end_change();
      commit = env.vif.threshold_change - hook_offset;
    endtask

    // ------------------------------------------------------------------------
    // Roads, words and counters
    // ------------------------------------------------------------------------

    // all 32 layers, score below 255 so that THRESHOLD can sit above it
    function void draw_road(output bit [31:0] valid, output lul_hit_t hits[Layers],
                            output int score);
      int layers[$];
      int drift [$];
      int tot   [$];
      int ht    [$];
      bit decision;
      do begin
        road_hits(Road, AllLayers, valid, hits);
        layers.delete();
        drift.delete();
        tot.delete();
        ht.delete();
        foreach (hits[l]) begin
          layers.push_back(l);
          drift.push_back(int'(hits[l].drift));
          tot.push_back(int'(hits[l].tot));
          ht.push_back(int'(hits[l].ht));
        end
        env.params[env.active_bank].score(layers, drift, tot, ht, score, decision);
      end while (score > 254);
    endfunction

    function bit word_of(int crossing, int first, output lul_decision_t w);
      for (int i = first; i < env.sb.words.size(); i++) begin
        if (int'(env.sb.words[i].crossing) != crossing || int'(env.sb.words[i].road) != Road)
          continue;
        w = env.sb.words[i];
        return 1'b1;
      end
      w = '0;
      return 1'b0;
    endfunction

    // cycle the word of the road was taken
    function longint word_cycle_of(int crossing, int first);
      for (int i = first; i < env.sb.words.size(); i++)
        if (int'(env.sb.words[i].crossing) == crossing && int'(env.sb.words[i].road) == Road)
          return env.sb.word_cycle[i];
      return -1;
    endfunction

    // Both head-result loads of the road, in testbench cycles after the
    // edge that made them. Returns 0 when a load was not seen.
    function bit head_loads(int crossing, longint after, output longint first,
                            output longint second);
      logic [17:0] key = {RoadWidth'(Road), CrossingWidth'(crossing)};
      first  = -1;
      second = -1;
      for (int s = 0; s < 2; s++) begin
        longint load[2];
        bit     both = 1'b1;
        for (int b = 0; b < 2; b++) begin
          load[b] = env.vif.head_load[s][b] - hook_offset;
          both &= env.vif.head_load_road[s][b] === key && load[b] > after;
        end
        if (!both) continue;
        first  = (load[0] < load[1]) ? load[0] : load[1];
        second = (load[0] < load[1]) ? load[1] : load[0];
        return 1'b1;
      end
      return 1'b0;
    endfunction

    task automatic read_votes(output int unsigned value[4]);
      byte unsigned data[$];
      int           count = RegDoubleFault + 2 - RegMismatch;
      env.read_regs(RegMismatch, count, data);
      foreach (VoteCounters[k]) begin
        int index = VoteCounters[k] - RegMismatch;
        value[k] = {data[index+1], data[index]};
      end
    endtask

    // counts since the previous read
    task automatic vote_deltas(output int unsigned delta[4]);
      int unsigned now[4];
      read_votes(now);
      foreach (now[k]) begin
        delta[k] = now[k] - votes[k];
        votes[k] = now[k];
      end
    endtask

    function string deltas_text(int unsigned delta[4]);
      return $sformatf("MISMATCH +%0d, CORRECTED_FIRST +%0d, CORRECTED_SECOND +%0d, DOUBLE_FAULT +%0d",
                       delta[0], delta[1], delta[2], delta[3]);
    endfunction
  endclass

  // Road A on all layers and road B 20 to 300 cycles later, so that both
  // slots are busy during A's head. THRESHOLD goes from S + 1 to S, where S
  // is A's score, with the commit swept one cycle at a time across the
  // cycles in which A's head passes run, latest first. A's word must be
  // exact with either decision, and no vote counter may move. B keeps one
  // distance from A for the whole sweep, because A's head moves with it.
  class test_threshold_head_sweep extends lul_threshold_test;
    localparam int Margin = 24;

    function new(lul_env env);
      super.new(env);
    endfunction

    // one pair of roads, and the THRESHOLD commit at e + offset when write
    // is set, e being the cycle of A's hits
    task automatic pair(bit write, longint offset, int gap, output longint e,
                        output longint commit, output longint head_first,
                        output longint head_second, output bit seen, output bit decision,
                        output bit good);
      bit            [31:0] valid_a;
      bit            [31:0] valid_b;
      lul_hit_t             hits_a      [Layers];
      lul_hit_t             hits_b      [Layers];
      int                   score;
      int                   crossing_a;
      int                   crossing_b;
      int                   first;
      longint               at_b;
      longint               word_b;
      lul_decision_t        w;
      int unsigned          delta       [4];
      string                where;

      draw_road(valid_a, hits_a, score);
      road_hits(Road, AllLayers, valid_b, hits_b);
      set_threshold(score + 1);

      first      = env.sb.words.size();
      crossing_a = env.crossing_at(env.cycle + write_lead + 64);
      e          = env.schedule_event(crossing_a, valid_a, hits_a);
      crossing_b = env.crossing_at(e + gap);
      at_b       = env.schedule_event(crossing_b, valid_b, hits_b);
      commit     = -1;
      if (write) timed_threshold(score, e + offset, commit);
      env.drain(3000);
      seen = head_loads(crossing_a, e, head_first, head_second);
      word_b = word_cycle_of(crossing_b, first);
      vote_deltas(delta);

      where = write ? $sformatf("commit e+%0d, B at e+%0d", commit - e, at_b - e) :
          $sformatf("no write, B at e+%0d", at_b - e);
      good = 1'b1;
      foreach (delta[k])
        if (delta[k] != 0) begin
          lul_log::error($sformatf("%s: %s moved by %0d without an upset", where, VoteNames[k],
                                   delta[k]));
          good = 1'b0;
        end
      // B in flight over A's head
      if (seen && !(at_b < head_first && word_b > head_second)) begin
        lul_log::error($sformatf("%s: B (e+%0d to word e+%0d) not in flight over A's head", where,
                                 at_b - e, word_b - e));
        good = 1'b0;
      end

      decision = 1'b0;
      if (!word_of(crossing_a, first, w)) begin
        lul_log::error($sformatf("%s: no word for road A (crossing %0d)", where, crossing_a));
        good = 1'b0;
      end else begin
        decision = w.decision;
        if (w.flags.corrected || w.flags.uncorrectable || w.score != score || w.hit_count != 32) begin
          lul_log::error($sformatf("%s: A's word %s, expected score %0d without corrected or uncorrectable",
                                   where, word_text(w), score));
          good = 1'b0;
        end
        if (w.decision !== 1'b0 && !write)
          lul_log::error($sformatf("%s: decision set with THRESHOLD at score + 1", where));
      end
      lul_log::note($sformatf("%s: %s, S %0d, %s, %s", where,
                              seen ? $sformatf("heads at e+%0d and e+%0d", head_first - e,
                                               head_second - e) : "heads not seen",
                              score, word_text(w), deltas_text(delta)));
    endtask

    task automatic body();
      longint e;
      longint commit;
      longint head_first;
      longint head_second;
      longint earliest = -1;
      longint latest = -1;
      bit     seen;
      bit     decision;
      bit     good;
      longint offsets    [$];
      bit     decisions  [$];
      int     gap;
      int     between = 0;
      int     failed = 0;
      int     changes = 0;
      longint cut = -1;

      set_up();
      gap = int'($urandom_range(300, 20));

      // head cycles of A
      repeat (3) begin
        pair(1'b0, 0, gap, e, commit, head_first, head_second, seen, decision, good);
        if (!seen) continue;
        if (earliest < 0 || head_first - e < earliest) earliest = head_first - e;
        if (latest < 0 || head_second - e > latest) latest = head_second - e;
      end
      if (earliest < 0) begin
        lul_log::error("no head-result load of road A seen, sweep not run");
        finish_checks();
        return;
      end
      lul_log::note($sformatf("A's head results load from e+%0d to e+%0d, commits swept from e+%0d to e+%0d",
                              earliest, latest, latest + Margin, earliest - Margin));

      // a late commit leaves the old decision, an early one gives the new
      for (longint offset = latest + Margin; offset >= earliest - Margin; offset--) begin
        pair(1'b1, offset, gap, e, commit, head_first, head_second, seen, decision, good);
        if (commit - e != offset) begin
          lul_log::error($sformatf("THRESHOLD committed at e+%0d, asked for e+%0d", commit - e,
                                   offset));
          failed++;
        end
        if (seen && (head_first - e != earliest || head_second - e != latest))
          lul_log::error($sformatf("commit e+%0d: heads at e+%0d and e+%0d, calibrated e+%0d and e+%0d",
                                   commit - e, head_first - e, head_second - e, earliest, latest));
        if (decision && cut < 0) cut = commit - e;
        offsets.push_back(commit - e);
        decisions.push_back(decision);
        if (seen && commit > head_first && commit <= head_second) between++;
        if (!good) failed++;
        if (decisions.size() > 1 && decisions[$] != decisions[$-1]) begin
          changes++;
          lul_log::note($sformatf("decision %0b from the commit at e+%0d", decision, commit - e));
        end
      end

      lul_log::note($sformatf(
                    "%0d positions, %0d committed between the edges that showed A's two head results, %0d failed, decision changed %0d times",
                    offsets.size(), between, failed, changes));
      lul_log::check(decisions[0] == 1'b0, $sformatf(
                     "the latest commit (e+%0d) gave the new decision", offsets[0]));
      lul_log::check(decisions[$] == 1'b1, $sformatf(
                     "the earliest commit (e+%0d) gave the old decision", offsets[$]));

      // one THRESHOLD for the head, taken at its verdict
      lul_log::check(changes == 1, $sformatf("decision changed %0d times over the sweep", changes));
      lul_log::check(cut >= latest && cut <= latest + 1, $sformatf(
                     "latest commit giving the new decision e+%0d, last head result e+%0d",
                     cut, latest));
      finish_checks();
    endtask
  endclass

  // A head result upset in its first pass starts a third pass, and THRESHOLD
  // goes from S + 1 to S with the commit swept from just before the second
  // first-pass result to the word. The upset input must be outvoted.
  class test_threshold_third_pass extends lul_threshold_test;
    // a score bit in either layout of score and decision
    localparam int HeadBit = 4;

    int upsets;

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic one_head(bit upset, bit write, longint offset, output longint e,
                            output longint commit, output longint head_second,
                            output longint word_at, output bit good, output bit decision);
      bit            [31:0] valid;
      lul_hit_t             hits        [Layers];
      int                   score;
      int                   crossing;
      int                   first;
      longint               head_first;
      lul_decision_t        w;
      int unsigned          delta       [4];
      int unsigned          expected    [4];
      bit                   seen;
      string                heads;
      string                where;

      draw_road(valid, hits, score);
      set_threshold(score + 1);

      first    = env.sb.words.size();
      crossing = env.crossing_at(env.cycle + write_lead + 64);
      if (upset) begin
        arm(0, FtHeadResult, FmLoad, 0, 0, HeadBit);
        arm(1, FtHeadResult, FmLoad, 1, 0, HeadBit);
      end
      e      = env.schedule_event(crossing, valid, hits);
      commit = -1;
      if (write) timed_threshold(score, e + offset, commit);
      env.drain(3000);
      if (upset) begin
        disarm(0);
        disarm(1);
        upsets += applied(0) + applied(1);
        lul_log::check(applied(0) + applied(1) == 1, $sformatf(
                       "%0d head upsets applied, expected 1", applied(0) + applied(1)));
      end
      seen    = head_loads(crossing, e, head_first, head_second);
      word_at = word_cycle_of(crossing, first);
      vote_deltas(delta);

      heads = seen ? $sformatf("second head result e+%0d", head_second - e) :
          "head results not seen";
      where = write ? $sformatf("commit e+%0d (%s, word e+%0d)", commit - e, heads, word_at - e) :
          $sformatf("no write (%s, word e+%0d)", heads, word_at - e);
      if (!seen) head_second = -1;
      foreach (expected[k]) expected[k] = 0;
      if (upset) begin
        expected[0] = 1;
        expected[1] = 1;
      end
      good     = 1'b1;
      decision = 1'b0;
      foreach (delta[k])
        if (delta[k] != expected[k]) begin
          lul_log::error($sformatf("%s: %s +%0d, expected +%0d", where, VoteNames[k], delta[k],
                                   expected[k]));
          good = 1'b0;
        end
      if (!word_of(crossing, first, w)) begin
        lul_log::error($sformatf("%s: no word for the road (crossing %0d)", where, crossing));
        good = 1'b0;
      end else begin
        decision = w.decision;
        if (w.flags.corrected != upset || w.flags.uncorrectable || w.score != score ||
            w.hit_count != 32) begin
          lul_log::error($sformatf("%s: word %s, expected score %0d, corrected %0b, no uncorrectable",
                                   where, word_text(w), score, upset));
          good = 1'b0;
        end
      end
      lul_log::note($sformatf("%s: S %0d, %s, %s", where, score, word_text(w),
                              deltas_text(delta)));
    endtask

    task automatic body();
      longint e;
      longint commit;
      longint head_second;
      longint word_at;
      longint from;
      longint to;
      bit     good;
      bit     decision;
      bit     last;
      longint cut = -1;
      int     changes = 0;
      int     positions = 0;
      int     failed = 0;

      set_up();
      env.allow_faults(1'b1, 1'b0, 1'b0);

      // first-pass head results without an upset, and the word after a vote
      one_head(1'b0, 1'b0, 0, e, commit, head_second, word_at, good, decision);
      from = head_second - e - 2;
      one_head(1'b1, 1'b0, 0, e, commit, head_second, word_at, good, decision);
      to = word_at - e;
      if (from < 0 || to <= from) begin
        lul_log::error($sformatf("head results and word not seen (e+%0d, e+%0d), sweep not run",
                                 from, to));
        finish_checks();
        return;
      end
      lul_log::note($sformatf("THRESHOLD commits swept from e+%0d to e+%0d", from, to));

      for (longint offset = from; offset <= to; offset++) begin
        one_head(1'b1, 1'b1, offset, e, commit, head_second, word_at, good, decision);
        if (commit - e != offset)
          lul_log::error($sformatf("THRESHOLD committed at e+%0d, asked for e+%0d", commit - e,
                                   offset));
        if (positions == 0) lul_log::check(decision, $sformatf(
                               "the earliest commit (e+%0d) gave the old decision", offset));
        if (offset == to) lul_log::check(!decision, $sformatf(
                               "the commit with the word (e+%0d) gave the new decision", offset));
        if (positions > 0 && decision != last) changes++;
        if (decision) cut = offset;
        last = decision;
        positions++;
        failed += int'(!good);
      end

      // one THRESHOLD, that of the third pass
      lul_log::check(changes == 1, $sformatf("decision changed %0d times over the sweep", changes));
      lul_log::check(cut > from + 3 && cut < to, $sformatf(
                     "latest commit giving the new decision e+%0d, first results e+%0d, word e+%0d",
                     cut, from + 2, to));
      lul_log::note($sformatf("new decision up to the commit at e+%0d", cut));
      lul_log::note($sformatf("%0d positions, %0d failed", positions, failed));

      env.expect_count("MISMATCH", upsets, upsets);
      env.expect_count("CORRECTED_FIRST", upsets, upsets);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // Factory
  // ==========================================================================

  class lul_fault_test_factory;
    static function lul_test create(string name, lul_env env);
      case (name)
        "upset_mac": begin
          test_upset_mac test = new(env);
          return test;
        end
        "upset_activation": begin
          test_upset_activation test = new(env);
          return test;
        end
        "upset_result_buffer": begin
          test_upset_result_buffer test = new(env);
          return test;
        end
        "upset_third_pass": begin
          test_upset_third_pass test = new(env);
          return test;
        end
        "double_fault_step": begin
          test_double_fault test = new(env, 1'b0);
          return test;
        end
        "double_fault_head": begin
          test_double_fault test = new(env, 1'b1);
          return test;
        end
        "stuck_lane": begin
          test_stuck_lane test = new(env);
          return test;
        end
        "upset_tmr": begin
          test_upset_tmr test = new(env);
          return test;
        end
        "tmr_refresh": begin
          test_tmr_refresh test = new(env);
          return test;
        end
        "upset_param_scrub": begin
          test_upset_param_scrub test = new(env);
          return test;
        end
        "scrub_host_write": begin
          test_scrub_host_write test = new(env);
          return test;
        end
        "upset_fifo_entry": begin
          test_upset_fifo_entry test = new(env);
          return test;
        end
        "upset_fifo_head": begin
          test_upset_fifo_head test = new(env);
          return test;
        end
        "upset_event": begin
          test_upset_event test = new(env);
          return test;
        end
        "upset_queue": begin
          test_upset_queue test = new(env);
          return test;
        end
        "upset_output_queue": begin
          test_upset_output_queue test = new(env);
          return test;
        end
        "dr03_buffers": begin
          test_dr03_buffers test = new(env);
          return test;
        end
        "config_parity_road": begin
          test_config_parity test = new(env, 1'b1);
          return test;
        end
        "config_parity_register": begin
          test_config_parity test = new(env, 1'b0);
          return test;
        end
        "lapped_crossings": begin
          test_lapped_crossings test = new(env);
          return test;
        end
        "gate_latch_upset": begin
          test_gate_latch_upset test = new(env);
          return test;
        end
        "builder_root_upset": begin
          test_builder_root_upset test = new(env);
          return test;
        end
        "threshold_head_sweep": begin
          test_threshold_head_sweep test = new(env);
          return test;
        end
        "threshold_third_pass": begin
          test_threshold_third_pass test = new(env);
          return test;
        end
        default: return null;
      endcase
    endfunction
  endclass

endpackage
