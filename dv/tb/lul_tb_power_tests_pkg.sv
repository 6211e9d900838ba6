// ============================================================================
// lul_tb_power_tests_pkg.sv : tests of the clock hierarchy and idle
// ============================================================================

package lul_tb_power_tests_pkg;
  import lul_pkg::*;
  import lul_model_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;
  import lul_tb_fault_tests_pkg::*;

  // ==========================================================================
  // Root-gate hooks, served in tb_faults
  // ==========================================================================

  // fault_index: unit, fault_copy: -1 the data root or the TMR copy of a copy
  // root, fault_bit: RootExtraEdge or RootLostEdge
  localparam int FtRootGate    = 200;
  localparam int FmRootWatch   = 200;
  localparam int RootExtraEdge = 0;
  localparam int RootLostEdge  = 1;
  localparam int DataRoot      = -1;

  // verilog_format: off
  typedef enum int {
    RootIngest,
    RootRoadBuilder,
    RootCandidatePool,
    RootSequencer,
    RootFaultManager,
    RootMac0,
    RootActivation0,
    RootMac1,
    RootActivation1,
    RootParamStore,
    RootRegfile,
    RootOutput,
    RootUnits
  } lul_root_unit_e;
  // verilog_format: on

  // ==========================================================================
  // Base of the power tests
  // ==========================================================================

  class lul_power_test extends lul_fault_test;
    localparam int IdleCycles   = 10_000;
    localparam int TestScrub    = 16;
    localparam int RefreshTicks = 256;
    localparam int SweepWords   = 2 * BankWords;

    int road_full;

    function new(lul_env env);
      super.new(env);
      env.max_cycles = 6_000_000;
      road_full      = 17;
    endfunction

    // ------------------------------------------------------------------------
    // Idle
    // ------------------------------------------------------------------------

    // No hit, no bunch reset and no bus transfer for the given cycles. Hit
    // lines of idle layers are random unless +STEADY_LINES is given, and
    // lines = 0 or 1 holds them or drives them at random for this idle and
    // the stimulus after it.
    task automatic idle(int cycles, int lines = -1);
      lul_log::check(!env.stimulus_pending() && env.i2c.idle,
                     "testbench: idle asked for while stimulus is pending");
      env.junk = (lines < 0) ? !env.steady_lines : (lines != 0);
      env.wait_cycles(cycles);
    endtask

    task automatic set_scrub(int value);
      env.write_reg(RegScrub, 8'(value));
      env.scrub = value;
    endtask

    // ------------------------------------------------------------------------
    // Counters against the aligner model
    // ------------------------------------------------------------------------

    // DROP_L to FIFO_ECC in one transfer
    task automatic check_drops(string label);
      byte unsigned data   [$];
      int unsigned  value  [bit [15:0]];
      int unsigned  model  [bit [15:0]];
      bit [15:0]    address;
      env.read_regs(RegDropBase, int'(RegFifoEcc - RegDropBase) + 2, data);
      for (int i = 0; i + 1 < data.size(); i += 2) value[RegDropBase+16'(i)] = {data[i+1], data[i]};
      for (int l = 0; l < Layers; l++) model[RegDropBase+16'(2*l)] = env.align.layer_total[l];
      model[RegLate]     = env.align.late_total;
      model[RegOrder]    = env.align.order_total;
      model[RegOverflow] = env.align.overflow_total;
      model[RegDiscard]  = env.align.discard_total;
      model[RegFlush]    = env.align.flush_total;
      model[RegFifoEcc]  = 0;
      foreach (model[a]) begin
        address = a;
        lul_log::check(value[address] == model[address], $sformatf(
                       "%s: counter 0x%04x reads %0d, the model %0d", label, address,
                       value[address], model[address]));
      end
      lul_log::note($sformatf("%s: LATE %0d ORDER %0d FLUSH %0d DISCARD %0d DROP_L[0] %0d", label,
                              value[RegLate], value[RegOrder], value[RegFlush],
                              value[RegDiscard], value[RegDropBase]));
    endtask

    // ------------------------------------------------------------------------
    // Roads
    // ------------------------------------------------------------------------

    task automatic road_setup();
      env.write_road(road_full, 128, -8, 1, 1'b1);
      env.write_road(road_a, 60, 20, 2, 1'b1);
      env.write_road(road_b, 200, -24, 3, 1'b1);
    endtask

    // all 32 hits of the road in one cycle
    function void full_road(int road, output bit [31:0] valid, output lul_hit_t hits[Layers]);
      road_hits(road, AllLayers, valid, hits);
      if (valid != AllLayers) lul_log::error($sformatf("testbench: road %0d misses a layer", road));
    endfunction

    // words of the given count since first, the last one returned
    function bit words_since(int first, int count, string label, output lul_decision_t w);
      int seen = env.sb.words.size() - first;
      w = '0;
      lul_log::check(seen == count, $sformatf("%s: %0d words, expected %0d", label, seen, count));
      if (seen > 0) w = env.sb.words[$];
      return seen == count;
    endfunction
  endclass

  // ==========================================================================
  // idle_first_hit
  // ==========================================================================

  // A road's 32 hits in one cycle, the first after 10,000 idle cycles, in
  // either cycle of its crossing and with the hit lines held or toggling,
  // then in the cycle of an in-phase bunch reset. Each word must be the
  // model's with no drop counted. Hits in the first cycle after a reset are
  // taken too. ENABLE is 0 and no bank is valid then, so no word can come,
  // and the hits are shown by the counters: crossing 0 on every layer in the
  // first cycle and again in the second makes 32 hits out of order, and a
  // later crossing in the first cycle makes 32 late hits.
  class test_idle_first_hit extends lul_power_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    // Reset, then the given hits in the first and second cycle after it. The
    // hits are driven at the falling edges, so they override the drivers.
    task automatic reset_with_hits(lul_hit_t first[Layers], lul_hit_t second[Layers],
                                   bit use_second);
      fork
        env.apply_reset();
        begin
          wait (env.vif.rst_n === 1'b0);
          @(negedge env.vif.clk);
          while (env.in_reset) @(negedge env.vif.clk);
          lul_log::check(env.cycle == env.reset_end_cycle,
                         "testbench: first cycle after reset missed");
          env.vif.layer_valid = AllLayers;
          foreach (first[l]) env.vif.layer_hit[l] = first[l];
          @(negedge env.vif.clk);
          env.vif.layer_valid = use_second ? AllLayers : '0;
          foreach (second[l]) env.vif.layer_hit[l] = second[l];
        end
      join
      env.wait_cycles(8);
    endtask

    function void crossing_hits(int crossing, output lul_hit_t hits[Layers]);
      foreach (hits[l]) begin
        hits[l]          = random_hit(10 + 3 * l);
        hits[l].crossing = CrossingWidth'(crossing);
      end
    endfunction

    task automatic after_idle(int phase, bit lines);
      bit            [31:0] valid;
      lul_hit_t             hits     [Layers];
      lul_decision_t        w;
      int                   first = env.sb.words.size();
      string                label;
      longint               at;

      label = $sformatf("idle, cycle %0d of the crossing, lines %s", phase,
                        lines ? "toggling" : "held");
      idle(IdleCycles, lines);
      full_road(road_full, valid, hits);
      at = env.schedule_event(env.crossing_ahead(2), valid, hits, phase);
      env.drain(3000);
      env.junk = !env.steady_lines;
      if (words_since(first, 1, label, w)) begin
        lul_log::check(!w.flags.loss, $sformatf("%s: loss flag set", label));
        lul_log::check(w.hit_count == Layers, $sformatf("%s: %0d layers", label, w.hit_count));
      end
      lul_log::note($sformatf("%s: hits at cycle %0d, %s", label, at, word_text(w)));
    endtask

    task automatic in_bunch_reset(int phase);
      bit            [31:0] valid;
      lul_hit_t             hits     [Layers];
      lul_decision_t        w;
      int                   first = env.sb.words.size();
      int                   last = env.orbit - 1;
      string                label;
      longint               at;

      label = $sformatf("in-phase bunch reset in cycle %0d of crossing %0d", phase, last);
      idle(IdleCycles);
      full_road(road_full, valid, hits);
      at = env.cycle_of(last, phase, 12);
      void'(env.schedule_event_at(last, valid, hits, at));
      env.schedule_bunch_reset(at);
      env.drain(3000);
      if (words_since(first, 1, label, w))
        lul_log::check(!w.flags.loss && w.hit_count == Layers, $sformatf(
                       "%s: %s", label, word_text(w)));
      lul_log::note($sformatf("%s: hits and reset at cycle %0d, %s", label, at, word_text(w)));
    endtask

    task automatic body();
      lul_hit_t zero   [Layers];
      lul_hit_t first  [Layers];
      lul_hit_t second [Layers];

      foreach (zero[l]) zero[l] = '0;

      // first cycle after reset, crossing 0 twice
      crossing_hits(0, first);
      crossing_hits(0, second);
      reset_with_hits(first, second, 1'b1);
      lul_log::check(env.align.order_total == Layers, $sformatf(
                     "testbench: the model has %0d hits out of order", env.align.order_total));
      check_drops("after reset, crossing 0 in the first two cycles");

      // first cycle after reset, a crossing not yet open
      crossing_hits(5, first);
      reset_with_hits(first, zero, 1'b0);
      lul_log::check(env.align.late_total == Layers, $sformatf(
                     "testbench: the model has %0d late hits", env.align.late_total));
      check_drops("after reset, crossing 5 in the first cycle");

      bring_up(8, 0, 1);
      road_setup();
      env.set_enable(1'b1);
      one_road(road_full);

      after_idle(0, 1'b0);
      after_idle(1, 1'b0);
      after_idle(0, 1'b1);
      after_idle(1, 1'b1);
      in_bunch_reset(1);
      in_bunch_reset(0);
      check_drops("after the idle roads");
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // entry_timing
  // ==========================================================================

  // Hits judged against the counter and closed pointer of the cycle in which
  // they are presented, with WINDOW = 1:
  //   a road's hits in the second cycle of their crossing are stored,
  //   hits of the next crossing presented there are late,
  //   hits of a crossing presented in the second cycle of the next one are late,
  //   hits in the cycle of an out-of-phase bunch reset are flushed and set loss,
  //   hits in the cycle that commits ORBIT are removed without a count or loss.
  class test_entry_timing extends lul_power_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic own_crossing();
      bit            [31:0] valid;
      lul_hit_t             hits     [Layers];
      lul_decision_t        w;
      int                   first = env.sb.words.size();
      int                   crossing = env.crossing_ahead(6);
      int unsigned          late_before = env.align.late_total;

      full_road(road_full, valid, hits);
      void'(env.schedule_event(crossing, valid, hits, 1));
      env.drain(3000);
      if (words_since(first, 1, "hits in the second cycle of their crossing", w))
        lul_log::check(w.hit_count == Layers && !w.flags.loss, $sformatf(
                       "hits in the second cycle of their crossing: %s", word_text(w)));
      lul_log::check(env.align.late_total == late_before,
                     "testbench: the model drops hits of their own crossing");
      check_drops("hits in the second cycle of their crossing");
    endtask

    // hits of crossing + ahead presented in cycle phase of crossing
    task automatic other_crossing(int ahead, string label);
      bit            [31:0] valid;
      lul_hit_t             hits     [Layers];
      lul_decision_t        w;
      int                   first = env.sb.words.size();
      int                   crossing = env.crossing_ahead(6);
      int                   late_before = env.align.late_total;
      longint               at;

      full_road(road_full, valid, hits);
      if (ahead > 0) at = env.cycle_of(crossing, 1);
      else at = env.cycle_of((crossing + 1) % env.orbit, 1);
      void'(env.schedule_event_at((crossing + ahead) % env.orbit, valid, hits, at));
      env.drain(2000);
      void'(words_since(first, 0, label, w));
      lul_log::check(env.align.late_total == late_before + Layers, $sformatf(
                     "testbench: the model has %0d late hits, not %0d", env.align.late_total,
                     late_before + Layers));
      check_drops(label);
      loss_reported(label);
    endtask

    // the next road's word carries the loss flag
    task automatic loss_reported(string label);
      lul_decision_t w;
      int first = env.sb.words.size();
      one_road(road_a);
      if (env.sb.words.size() > first) begin
        w = env.sb.words[first];
        lul_log::check(w.flags.loss, $sformatf("%s: next word without loss: %s", label,
                                               word_text(w)));
      end
    endtask

    task automatic in_bunch_reset(int phase);
      bit     [31:0] valid;
      lul_hit_t      hits        [Layers];
      lul_decision_t w;
      int            first = env.sb.words.size();
      int            crossing = env.crossing_ahead((env.crossing_ahead(8) == env.orbit - 1) ? 10 : 8);
      int            flush_before = env.align.flush_total;
      int            late_before = env.align.late_total;
      string         label;
      longint        at;

      label = $sformatf("hits in cycle %0d of crossing %0d with an out-of-phase bunch reset",
                        phase, crossing);
      full_road(road_full, valid, hits);
      at = env.cycle_of(crossing, phase);
      void'(env.schedule_event_at(crossing, valid, hits, at));
      env.schedule_bunch_reset(at);
      env.drain(2000);
      void'(words_since(first, 0, label, w));
      lul_log::check(env.align.flush_total == flush_before + Layers &&
                         env.align.late_total == late_before, $sformatf(
                     "testbench: the model flushed %0d and dropped %0d late",
                     env.align.flush_total - flush_before, env.align.late_total - late_before));
      check_drops(label);
      loss_reported(label);
    endtask

    // ORBIT_HI written from a falling edge at cycle start, the model switched
    // to the new orbit right after cycle switch_at. Returns the cycle whose
    // edge loaded the committed configuration.
    task automatic timed_orbit(int value, longint start, longint switch_at,
                               output longint commit);
      logic [1023:0] previous;
      bit            done = 1'b0;
      commit = -1;
      while (env.cycle < start) @(negedge env.vif.clk);
      previous = env.vif.config_view;
      fork
        begin
          env.write_reg(RegOrbitHi, 8'(value >> 8));
          done = 1'b1;
        end
        while (!done) begin
          @(negedge env.vif.clk);
          if (commit < 0 && env.vif.config_view !== previous) commit = env.cycle - 1;
          if (env.cycle == switch_at) begin
            env.orbit = value;
            env.align.set_orbit(value);
          end
        end
      join
    endtask

    task automatic orbit_commit();
      localparam int Measure = 3000;
      bit            [31:0] valid;
      lul_hit_t             hits     [Layers];
      lul_decision_t        w;
      longint               start;
      longint               commit;
      longint               at;
      int                   offset;
      int                   crossing;
      int                   first;
      string                label = "hits in the cycle that commits ORBIT";

      env.set_enable(1'b0);

      // the commit cycle within a one-byte write of ORBIT_HI, without hits
      env.write_reg(RegOrbitLo, 8'(Measure));
      @(negedge env.vif.clk);
      start = env.cycle + 4;
      timed_orbit(Measure, start, -1, commit);
      offset = int'(commit - start);
      lul_log::check(commit > start, "testbench: no ORBIT commit seen");
      env.orbit = Measure;
      env.align.set_orbit(Measure);
      env.synced = 1'b0;
      env.sync_counter();
      lul_log::note($sformatf("ORBIT commits %0d cycles after its write starts", offset));

      // back to the default orbit with a road's hits in the commit cycle, of
      // the crossing the counter holds then
      env.write_reg(RegOrbitLo, 8'(DefaultOrbit));
      @(negedge env.vif.clk);
      start = env.cycle + 12;
      while (env.crossing_at(start + offset) == 0) start++;
      at       = start + offset;
      crossing = env.crossing_at(at);
      full_road(road_full, valid, hits);
      void'(env.schedule_event_at(crossing, valid, hits, at));
      timed_orbit(DefaultOrbit, start, at, commit);
      lul_log::check(commit == at, $sformatf(
                     "testbench: ORBIT committed at cycle %0d, the hits came at %0d", commit, at));
      lul_log::note($sformatf("%s: crossing %0d at cycle %0d, commit at cycle %0d", label,
                              crossing, at, commit));
      env.synced = 1'b0;
      env.sync_counter();
      check_drops(label);

      env.set_enable(1'b1);
      first = env.sb.words.size();
      one_road(road_a);
      if (env.sb.words.size() > first) begin
        w = env.sb.words[first];
        lul_log::check(!w.flags.loss, $sformatf("%s: loss flag in the next word: %s", label,
                                                word_text(w)));
      end
    endtask

    task automatic body();
      bring_up(8, 0, 1);
      road_setup();
      env.set_enable(1'b1);
      one_road(road_full);

      own_crossing();
      other_crossing(1, "hits of the next crossing in the second cycle of this one");
      other_crossing(0, "hits of a crossing in the second cycle of the next one");
      in_bunch_reset(0);
      in_bunch_reset(1);
      orbit_commit();
      own_crossing();
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // idle_i2c
  // ==========================================================================

  // A write and a read back of THRESHOLD after 10,000 idle cycles, in
  // standard and in fast mode, then MIN_HITS and SCRUB in one transfer
  class test_idle_i2c extends lul_power_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic exchange(int rate, byte unsigned value);
      byte unsigned data[$];
      string        label = $sformatf("%0d kHz after idle", rate);
      idle(IdleCycles);
      env.i2c.set_speed(rate);
      env.write_reg(RegThreshold, value);
      env.read_regs(RegThreshold, 1, data);
      lul_log::check(data[0] == value, $sformatf(
                     "%s: THRESHOLD reads 0x%02x, wrote 0x%02x", label, data[0], value));
      idle(IdleCycles);
      env.read_regs(RegId, 3, data);
      lul_log::check(data[0] == 8'h4C && data[2] == env.copies, $sformatf(
                     "%s: ID and BUILD read 0x%02x 0x%02x", label, data[0], data[2]));
      lul_log::note($sformatf("%s: THRESHOLD 0x%02x written and read back", label, value));
    endtask

    task automatic body();
      byte unsigned data [$];
      bit           acks [$];
      exchange(100, 8'h5A);
      exchange(400, 8'hA5);

      idle(IdleCycles);
      env.write_regs(RegMinHits, '{8'd12, 8'd3}, acks);
      foreach (acks[i]) lul_log::check(acks[i], $sformatf("MIN_HITS byte %0d refused", i));
      env.read_regs(RegMinHits, 2, data);
      lul_log::check(data[0] == 12 && data[1] == 3, $sformatf(
                     "MIN_HITS and MIN_HT read %0d %0d after idle", data[0], data[1]));
      env.i2c.set_speed(0);
      env.configure(threshold, 8, 0, 1);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // idle_scrub
  // ==========================================================================

  // A single-bit error in a word of the active bank, deposited after 10,000
  // idle cycles, is written back by the scrubber within one sweep of both
  // banks (116 words, one every SCRUB = 16 cycles) and counted once. Roads
  // afterwards read the word without an error.
  class test_idle_scrub extends lul_power_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic scrubbed(int word, int position);
      longint injected;
      longint written;
      longint limit = SweepWords * TestScrub + TestScrub;
      string  label = $sformatf("bit %0d of word %0d of bank %0d", position, word, env.active_bank);

      env.vif.watch_bank = int'(env.active_bank);
      env.vif.watch_word = word;
      idle(IdleCycles);
      env.inject(env.active_bank, word, 72'h1 << position);
      env.wait_cycles(2);
      injected = env.vif.watch_change;
      while (env.vif.watch_change == injected && env.vif.hook_cycle < injected + 2 * limit)
        env.wait_cycles(1);
      written = env.vif.watch_change;
      lul_log::check(written > injected, $sformatf("%s: not written back", label));
      lul_log::check(written - injected <= limit, $sformatf(
                     "%s: written back %0d cycles after the upset, one sweep is %0d", label,
                     written - injected, limit));
      lul_log::note($sformatf("%s: written back %0d cycles after the upset", label,
                              written - injected));
    endtask

    task automatic body();
      int unsigned scrubbed_count;
      start_up();
      env.write_road(road_full, 128, -8, 1, 1'b1);
      set_scrub(TestScrub);
      one_road(road_full);

      scrubbed(0, 5);
      env.read_counter(RegScrubCorrected, scrubbed_count);
      lul_log::check(scrubbed_count == 1, $sformatf("SCRUB_CORRECTED %0d, expected 1",
                                                    scrubbed_count));
      one_road(road_full);
      one_road(road_a);

      scrubbed(27, 66);
      one_road(road_b);
      env.expect_count("SCRUB_CORRECTED", 2, 2);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // idle_refresh
  // ==========================================================================

  // One copy of a TMR register that does not load in idle is upset after
  // 10,000 idle cycles. With SCRUB = 16 the refresh strobe comes every
  // 256 x 16 cycles, so the copies agree again within that time, and a copy
  // upset right after a refresh is restored one interval later.
  class test_idle_refresh extends lul_power_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    // cycle in which the copies agree again, -1 if not within limit
    task automatic restored(string label, lul_fault_target_e target, int copy, int index,
                            int position, int limit, output longint cycle);
      longint upset;
      arm(0, target, FmNow, copy, index, position);
      wait_applied(0, 4, label);
      upset = env.cycle;
      disarm(0);
      lul_log::check(env.vif.tmr_differ === 1'b1, {label, ": upset copy not seen"});
      cycle = -1;
      while (env.cycle < upset + limit && env.vif.tmr_differ !== 1'b0) env.wait_cycles(1);
      if (env.vif.tmr_differ === 1'b0) cycle = env.cycle;
      lul_log::check(cycle >= 0, $sformatf("%s: copies still differ %0d cycles after the upset",
                                           label, limit));
      lul_log::note($sformatf("%s: copies agree %0d cycles after the upset", label,
                              cycle - upset));
    endtask

    task automatic body();
      longint interval = RefreshTicks * TestScrub;
      longint first;
      longint second;
      longint third;

      start_up();
      env.write_road(road_full, 128, -8, 1, 1'b1);
      set_scrub(TestScrub);
      one_road(road_full);
      one_road(road_b);

      idle(IdleCycles);
      restored("pool busy bits copy 0", FtBusy, 0, 0, 3, interval + 64, first);
      restored("pool busy bits copy 1", FtBusy, 1, 0, 11, interval + 64, second);
      if (first >= 0 && second >= 0)
        lul_log::check(second - first >= interval - 2 && second - first <= interval + 2,
                       $sformatf("refresh interval %0d cycles at SCRUB = %0d, expected %0d",
                                 second - first, TestScrub, interval));
      lul_log::note($sformatf("refresh interval %0d cycles", second - first));

      idle(IdleCycles);
      restored("committed h of slot 0 copy 2", FtCommittedH, 2, 0, 40, interval + 64, third);
      one_road(road_full);
      one_road(road_a);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // root_gate_upset
  // ==========================================================================

  // The latch of each root gate of each unit is upset under traffic, three
  // roads in flight. An extra edge, and a lost edge of a copy root, must
  // leave every word the model's without a flag and count no fault. A lost
  // edge of a data root must end with the model's word or a flagged one.
  // Copy-root cases are a refresh interval apart, so one copy at most differs.
  class test_root_gate_upset extends lul_power_test;
    // verilog_format: off
    localparam bit [15:0] FaultCounters[16] = '{
        RegDiscard, RegFlush, RegFifoEcc, RegFifoCorrected, RegLapped, RegCandOverflow,
        RegEventParity, RegRoadsAborted, RegMismatch, RegParamDouble, RegParamSingle,
        RegInputError, RegCorrectedFirst, RegCorrectedSecond, RegDoubleFault, RegConfigParity};
    localparam string FaultNames[13] = '{
        "FIFO_ECC", "FIFO_CORRECTED", "LAPPED", "EVENT_PARITY", "MISMATCH", "CORRECTED_FIRST",
        "CORRECTED_SECOND", "DOUBLE_FAULT", "INPUT_ERROR", "PARAM_SINGLE", "PARAM_DOUBLE",
        "SCRUB_CORRECTED", "CONFIG_PARITY"};
    // verilog_format: on

    string unit_name [RootUnits];
    int    arm_offset[RootUnits];
    int    applied_total;
    bit    hooks_missing;

    function new(lul_env env);
      super.new(env);
      // verilog_format: off
      unit_name = '{"ingest", "road builder", "candidate pool", "sequencer", "fault manager",
                    "MAC array 0", "activation 0", "MAC array 1", "activation 1",
                    "parameter store", "regfile", "output"};
      arm_offset = '{-3, 1, 10, 16, 50, 30, 40, 30, 40, 20, 8, 100};
      // verilog_format: on
    endfunction

    function bit has_unit(int unit);
      if (unit inside {RootMac1, RootActivation1}) return env.copies == 2;
      return 1'b1;
    endfunction

    function bit has_copy_roots(int unit);
      return !(unit inside {RootMac0, RootActivation0, RootMac1, RootActivation1});
    endfunction

    task automatic arm_root(int unit, int root, int kind);
      env.vif.fault_target[0]  = FtRootGate;
      env.vif.fault_mode[0]    = FmRootWatch;
      env.vif.fault_copy[0]    = root;
      env.vif.fault_index[0]   = unit;
      env.vif.fault_bit[0]     = kind;
      env.vif.fault_bit2[0]    = -1;
      start_count[0]           = env.vif.fault_count[0];
      env.vif.fault_request[0] = 1'b1;
    endtask

    // three roads, the root upset armed at the first road's hits plus the
    // unit's offset
    task automatic traffic_case(int unit, int root, int kind, int limit, bit judged = 1'b0);
      bit     [31:0] valid   [3];
      lul_hit_t      hits    [3][Layers];
      int            road    [3];
      int            crossing[3];
      int            first = env.sb.words.size();
      longint        at;
      string         label;

      label = $sformatf("%s %s root%s, %s", unit_name[unit],
                        (root == DataRoot) ? "data" : "copy",
                        (root == DataRoot) ? "" : $sformatf(" %0d", root),
                        (kind == RootExtraEdge) ? "extra edge" : "lost edge");
      env.sb.expect_words = !judged;
      crossing[0] = env.crossing_ahead(4);
      for (int r = 0; r < 3; r++) begin
        road[r]     = (r == 1) ? road_b : road_full;
        crossing[r] = (crossing[0] + 60 * r) % env.orbit;
        road_hits(road[r], AllLayers, valid[r], hits[r]);
        at = env.schedule_event(crossing[r], valid[r], hits[r]);
        if (r == 0) begin
          env.wait_until(at + arm_offset[unit]);
          arm_root(unit, root, kind);
        end
      end
      for (int i = 0; i < limit && applied(0) == 0; i++) env.wait_cycles(1);
      if (applied(0) == 0) begin
        lul_log::error($sformatf("%s: upset not applied in %0d cycles", label, limit));
        hooks_missing = applied_total == 0;
      end else applied_total++;
      disarm(0);
      if (judged) begin
        for (int i = 0; i < 4000 && own_words(first, crossing, road) < 3; i++) env.wait_cycles(1);
        env.wait_cycles(600);
        env.sb.expect_words = 1'b1;
        foreach (road[r]) judge(label, first, crossing[r], road[r], valid[r], hits[r]);
        for (int i = first; i < env.sb.words.size(); i++) begin
          int owner = -1;
          foreach (road[r])
            if (int'(env.sb.words[i].crossing) == crossing[r] && int'(env.sb.words[i].road) == road[r])
              owner = r;
          if (owner < 0)
            lul_log::error($sformatf("%s: word of no road of this case: %s", label,
                                     word_text(env.sb.words[i])));
        end
      end else begin
        env.drain(3000);
        lul_log::check(env.sb.words.size() == first + 3, $sformatf(
                       "%s: %0d words for 3 roads", label, env.sb.words.size() - first));
      end
      lul_log::note($sformatf("%s: %s", label, word_text(last_word())));
    endtask

    // words since first that belong to the given roads
    function int own_words(int first, int crossing[3], int road[3]);
      int count = 0;
      for (int i = first; i < env.sb.words.size(); i++)
        foreach (road[r])
          count += int'(int'(env.sb.words[i].crossing) == crossing[r] &&
                        int'(env.sb.words[i].road) == road[r]);
      return count;
    endfunction

    // The word of a road after a lost edge of a data root: the model's, voted,
    // aborted with its flag, or carrying the loss flag. A missing word needs
    // another word of the case with the loss flag.
    task automatic judge(string label, int first, int crossing, int road, bit [31:0] valid,
                         lul_hit_t hits[Layers]);
      lul_decision_t list    [$];
      lul_decision_t expected;
      lul_decision_t voted;
      lul_event_exp  e = new();
      int            found = -1;
      bit            later_loss = 1'b0;
      string         outcome;

      env.view.road_table.event_words(crossing, valid, hits, list);
      foreach (list[i]) if (int'(list[i].road) == road) found = i;
      if (found < 0) begin
        lul_log::error($sformatf("testbench: road %0d has no candidate", road));
        return;
      end
      e.crossing = crossing;
      e.mask     = valid;
      e.hits     = hits;
      expected   = env.road_word(e, env.view, road, int'(list[found].hit_count), env.active_bank);
      voted      = expected;
      voted.flags.corrected = 1'b1;

      found = -1;
      for (int i = first; i < env.sb.words.size(); i++) begin
        if (int'(env.sb.words[i].crossing) == crossing && int'(env.sb.words[i].road) == road) begin
          if (found >= 0)
            lul_log::error($sformatf("%s: second word for %s", label, word_text(env.sb.words[i])));
          found = i;
        end else later_loss |= env.sb.words[i].flags.loss;
      end
      if (found < 0) begin
        outcome = later_loss ? "no word, loss reported" : "no word";
        lul_log::check(later_loss, $sformatf("%s: no word for %s", label, word_text(expected)));
      end else begin
        lul_decision_t w = env.sb.words[found];
        if (same_word(w, expected)) outcome = "correct";
        else if (same_word(w, voted)) outcome = "voted";
        else if (w.flags.uncorrectable || w.flags.input_error || w.flags.param_error)
          outcome = "aborted with its flag";
        else if (w.flags.loss) outcome = "changed, with the loss flag";
        else begin
          outcome = "silent wrong word";
          lul_log::error($sformatf("%s: silent wrong word %s, expected %s", label, word_text(w),
                                   word_text(expected)));
        end
      end
      lul_log::note($sformatf("%s: road %0d crossing %0d %s", label, road, crossing, outcome));
    endtask

    task automatic body();
      int unsigned prior[bit [15:0]];
      int unsigned later[bit [15:0]];
      bit [15:0]   address;

      start_up();
      env.write_road(road_full, 128, -8, 1, 1'b1);
      set_scrub(TestScrub);
      one_road(road_full);
      read_faults(prior);

      // extra edges of every root, lost edges of the copy roots
      for (int unit = 0; unit < RootUnits && !hooks_missing; unit++) begin
        if (!has_unit(unit)) continue;
        traffic_case(unit, DataRoot, RootExtraEdge, 3000);
        if (!has_copy_roots(unit)) continue;
        for (int copy = 0; copy < 3 && !hooks_missing; copy++) begin
          traffic_case(unit, copy, RootExtraEdge, 3000);
          traffic_case(unit, copy, RootLostEdge, RefreshTicks * TestScrub + 1000);
          env.wait_cycles(RefreshTicks * TestScrub + 64);
        end
      end
      read_faults(later);
      foreach (FaultCounters[i]) begin
        address = FaultCounters[i];
        lul_log::check(later[address] == prior[address], $sformatf(
                       "counter 0x%04x moved from %0d to %0d by extra edges and copy-root upsets",
                       address, prior[address], later[address]));
      end

      // Lost edges of the data roots, judged word by word. Hits may be lost
      // with their count, so the drop counters are no longer exact.
      env.align_exact = 1'b0;
      foreach (FaultNames[i]) env.expect_count(FaultNames[i], 0, 16'hFFFF);
      for (int unit = 0; unit < RootUnits && !hooks_missing; unit++) begin
        if (!has_unit(unit)) continue;
        traffic_case(unit, DataRoot, RootLostEdge, 3000, 1'b1);
      end
      if (hooks_missing)
        lul_log::error("root-gate hooks found no gate, the remaining cases were not run");
      lul_log::note($sformatf("%0d root-gate upsets applied", applied_total));
      for (int i = 0; i < 4; i++) one_road((i % 2) ? road_b : road_a);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // leaf_gate_upset
  // ==========================================================================

  // A lost edge of a leaf gate behind a data root, under the same traffic as
  // root_gate_upset: the pool's header gate at an acceptance, its records
  // gate at a word write, and the output entry gate at a push. Each road must
  // end with the model's word or a flagged one.
  class test_leaf_gate_upset extends test_root_gate_upset;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      start_up();
      env.write_road(road_full, 128, -8, 1, 1'b1);
      set_scrub(TestScrub);
      for (int i = 0; i < 4; i++) one_road((i % 2) ? road_b : road_full);

      env.align_exact = 1'b0;
      foreach (FaultNames[i]) env.expect_count(FaultNames[i], 0, 16'hFFFF);
      traffic_case(RootCandidatePool, 240, RootLostEdge, 3000, 1'b1);
      traffic_case(RootCandidatePool, 241, RootLostEdge, 3000, 1'b1);
      traffic_case(RootOutput, 240, RootLostEdge, 3000, 1'b1);
      if (hooks_missing) lul_log::error("leaf-gate hooks found no gate");
      lul_log::note($sformatf("%0d leaf-gate upsets applied", applied_total));
      for (int i = 0; i < 4; i++) one_road((i % 2) ? road_b : road_a);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // output_witness_upset
  // ==========================================================================

  // The output queue's witness flop is flipped while one word waits at the
  // port with decision_ready_i low. The word must stay valid and unchanged
  // until it is taken.
  class test_output_witness_upset extends test_root_gate_upset;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      int first;
      int crossing;
      start_up();
      env.write_road(road_full, 128, -8, 1, 1'b1);
      set_scrub(TestScrub);
      one_road(road_full);

      first = env.sb.words.size();
      env.ready_percent = 0;
      crossing = env.crossing_ahead(4);
      for (int r = 0; r < 2; r++) begin
        bit [31:0] valid;
        lul_hit_t  hits[Layers];
        road_hits(road_full, AllLayers, valid, hits);
        void'(env.schedule_event((crossing + 60 * r) % env.orbit, valid, hits));
      end
      for (int i = 0; i < 4000 && env.vif.decision_valid !== 1'b1; i++) env.wait_cycles(1);
      lul_log::check(env.vif.decision_valid === 1'b1, "testbench: no word waits at the port");
      env.wait_cycles(20);
      arm_root(RootOutput, 248, RootExtraEdge);
      for (int i = 0; i < 100 && applied(0) == 0; i++) env.wait_cycles(1);
      lul_log::check(applied(0) > 0, "output witness flip not applied");
      disarm(0);
      env.wait_cycles(20);
      env.ready_percent = 100;
      env.drain(3000);
      lul_log::check(env.sb.words.size() == first + 2, $sformatf(
                     "%0d words for 2 roads", env.sb.words.size() - first));
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // weight_min
  // ==========================================================================

  // Parameter sets with -128 on every lane of every unit row, loaded through
  // the window into one bank and then the other, with roads judged against
  // the model. The first set holds -128 in every weight, three gate biases
  // are -128 and the other biases near the top keep some gates out of their
  // clips. The second set has -128 on a rotating sixth of the lanes of each
  // row, so every lane meets -128 beside ordinary values.
  class test_weight_min extends lul_power_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    function void all_min(output byte unsigned image[ParamBytes]);
      foreach (image[a]) image[a] = 8'h80;
      for (int u = 0; u < Units; u++)
        for (int q = 0; q < Gates; q++) image[56*u+48+q] = 8'd127 - 8'(3 * u + q);
      image[56*2+48+1] = 8'h80;  // forget gate of unit 2
      image[56*5+48+0] = 8'h80;  // input gate of unit 5
      image[56*7+48+3] = 8'h80;  // output gate of unit 7
      image[456]       = 8'h00;
    endfunction

    function void rotating_min(output byte unsigned image[ParamBytes]);
      foreach (image[a]) image[a] = 8'($urandom_range(60)) - 8'd30;
      for (int u = 0; u < Units; u++)
        for (int lane = 0; lane < Lanes; lane++)
          if (lane % 8 == u) image[56*u+4*(lane/Gates)+lane%Gates] = 8'h80;
      for (int j = 0; j < Units; j += 3) image[448+j] = 8'h80;
      image[56*4+48+2] = 8'h80;
    endfunction

    // roads on every enabled road, half of them with small drift and
    // time over threshold so that the first set stays out of its clips
    task automatic roads(int count);
      bit       [31:0] valid;
      lul_hit_t        hits  [Layers];
      int              road;
      for (int i = 0; i < count; i++) begin
        road = (i % 3 == 0) ? road_full : ((i % 3 == 1) ? road_a : road_b);
        road_hits(road, (i % 4 == 3) ? first_layers(int'($urandom_range(31, 8))) : AllLayers,
                  valid, hits);
        if (i % 2 == 0)
          foreach (hits[l]) begin
            hits[l].drift = DriftWidth'($urandom_range(12));
            hits[l].tot   = TotWidth'($urandom_range(24));
          end
        env.wait_credit(10, env.candidates_of(valid, hits));
        void'(env.schedule_event(env.crossing_ahead(4), valid, hits));
        env.wait_cycles(120);
      end
      env.drain();
    endtask

    task automatic body();
      byte unsigned minimum [ParamBytes];
      byte unsigned rotating[ParamBytes];
      int           scores  [int];

      all_min(minimum);
      rotating_min(rotating);
      env.check_identity();
      env.configure(threshold, 8, 0, 1);
      env.sync_counter();
      env.install_params(minimum);
      road_setup();
      env.set_enable(1'b1);
      roads(12);

      // the same set in the other bank, then the rotating set
      env.install_params(minimum);
      roads(12);
      env.install_params(rotating);
      roads(12);

      foreach (env.sb.words[i]) scores[int'(env.sb.words[i].score)] = 1;
      lul_log::note($sformatf("%0d words with %0d different scores", env.sb.words.size(),
                              scores.num()));
      lul_log::check(scores.num() >= 4, "weight_min: the scores do not spread");
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // Factory
  // ==========================================================================

  class lul_power_test_factory;
    static function lul_test create(string name, lul_env env);
      case (name)
        "idle_first_hit": begin
          test_idle_first_hit test = new(env);
          return test;
        end
        "entry_timing": begin
          test_entry_timing test = new(env);
          return test;
        end
        "idle_i2c": begin
          test_idle_i2c test = new(env);
          return test;
        end
        "idle_scrub": begin
          test_idle_scrub test = new(env);
          return test;
        end
        "idle_refresh": begin
          test_idle_refresh test = new(env);
          return test;
        end
        "root_gate_upset": begin
          test_root_gate_upset test = new(env);
          return test;
        end
        "leaf_gate_upset": begin
          test_leaf_gate_upset test = new(env);
          return test;
        end
        "output_witness_upset": begin
          test_output_witness_upset test = new(env);
          return test;
        end
        "weight_min": begin
          test_weight_min test = new(env);
          return test;
        end
        default: return null;
      endcase
    endfunction
  endclass

endpackage
