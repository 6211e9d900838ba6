// ============================================================================
// lul_tb_review_tests_pkg.sv : tests of the third design review
// ============================================================================

package lul_tb_review_tests_pkg;
  import lul_pkg::*;
  import lul_model_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;
  import lul_tb_fault_tests_pkg::*;

  // ==========================================================================
  // Hooks of single-flop gate enables
  // ==========================================================================

  // Served at the end of tb_faults, apart from the targets of lul_tb_pkg
  typedef enum int {
    FtResultGate = 100,  // index: result buffer, its gate loses one edge
    FtFlagsGate,         // index: result buffer watched, the slot's flag gate loses one edge
    FtLateHidden         // copy: datapath, bit 0 drops a late h7 load, bit 1 adds one
  } lul_gate_target_e;

  localparam int FmGateWatch = 100;

  // ==========================================================================
  // Base of the review tests
  // ==========================================================================

  class lul_review_test extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
      env.max_cycles = 40_000_000;
    endfunction

    // ------------------------------------------------------------------------
    // Configuration bits
    // ------------------------------------------------------------------------

    // Positions of a field's bits in the guarded configuration register, in
    // ascending order. The two values must differ in an even number of bits,
    // so the parity bit stays, and in every bit of the field.
    task automatic field_bits(bit [15:0] address, byte unsigned from, byte unsigned to,
                              int width, output int positions[$]);
      logic [1023:0] previous;
      logic [1023:0] changed;
      env.write_reg(address, from);
      env.wait_cycles(4);
      previous = env.vif.config_view;
      env.write_reg(address, to);
      env.wait_cycles(4);
      changed = previous ^ env.vif.config_view;
      positions.delete();
      for (int b = 0; b < 1024; b++) if (changed[b] === 1'b1) positions.push_back(b);
      lul_log::check(positions.size() == width, $sformatf(
                     "testbench: 0x%04x moved %0d configuration bits from 0x%02x to 0x%02x, not %0d",
                     address, positions.size(), from, to, width));
    endtask

    task automatic flip_config(int position, int copies = 2);
      upset_copies(FtConfig, position, copies, "configuration upset");
    endtask

    // ------------------------------------------------------------------------
    // Stimulus
    // ------------------------------------------------------------------------

    // one random hit per layer, all on one straw
    function void same_hits(int straw, output lul_hit_t hits[Layers]);
      foreach (hits[l]) hits[l] = random_hit(straw, 50);
    endfunction

    // every road identical, so each hit of the straw passes all of them
    task automatic all_roads(int base);
      for (int r = 0; r < Roads; r++) env.write_road(r, base, 0, 1, 1'b1);
    endtask

    // All 32 layers hit at each of count crossings from the given one, each
    // in the first cycle of its crossing. The hits are scheduled at most 16
    // cycles ahead.
    task automatic full_traffic(int first, int count, lul_hit_t hits[Layers]);
      longint at = env.cycle_of(first);
      for (int i = 0; i < count; i++) begin
        while (at + 2 * i > env.cycle + 16) @(posedge env.vif.clk);
        foreach (hits[l]) begin
          lul_hit_t hit = hits[l];
          hit.crossing = CrossingWidth'((first + i) % env.orbit);
          env.schedule_hit(l, at + 2 * i, hit);
        end
      end
    endtask

    // cycle in which the model closes a crossing
    function longint close_of(int crossing);
      return env.cycle_of((crossing + env.window) % env.orbit);
    endfunction

    task automatic clear_status();
      env.write_reg(RegStatus, 8'hFF);
      env.status_cleared = 8'hFF;
    endtask
  endclass

  // ==========================================================================
  // lap_threshold (TR-2)
  // ==========================================================================

  // Every layer is hit at every crossing and all 64 roads pass, so the road
  // builder writes out 64 candidates for every event it takes and the closed
  // pointer falls behind by the age of a full FIFO, eight pops of 256
  // crossings, so the threshold is an orbit of 2,056. LAPPED must stay zero at
  // ORBIT = 2,100 and count at ORBIT = 2,000. The words are not scored, because
  // the model closes every crossing at once.
  class test_lap_threshold extends lul_review_test;
    localparam int Orbits = 4;

    function new(lul_env env);
      super.new(env);
    endfunction

    // every counter in one transfer, by register address
    task automatic read_block(output int unsigned value[bit [15:0]]);
      byte unsigned data[$];
      env.read_regs(RegDropBase, 16'h0170 - RegDropBase, data);
      value.delete();
      for (int i = 0; i + 1 < data.size(); i += 2) value[RegDropBase+16'(i)] = {data[i+1], data[i]};
    endtask

    // outcome: 0 LAPPED zero, 1 LAPPED counts, 2 only reported
    task automatic phase(int orbit, int outcome);
      lul_hit_t    hits[Layers];
      int unsigned c   [bit [15:0]];
      longint      drop_sum;
      longint      layer_sum = 0;

      env.set_enable(1'b0);
      env.set_orbit(orbit);
      env.sync_counter();
      env.write_reg(RegControl, 8'(1 << CtrlClear));
      env.set_enable(1'b1);

      same_hits(100, hits);
      full_traffic(env.crossing_ahead(4), Orbits * orbit, hits);
      while (env.stimulus_pending()) env.wait_cycles(16);
      env.wait_cycles(6000);

      read_block(c);
      drop_sum = longint'(c[RegLate]) + c[RegOrder] + c[RegOverflow] + c[RegDiscard] + c[RegFlush]
          + c[RegFifoEcc];
      for (int l = 0; l < Layers; l++) layer_sum += c[RegDropBase+16'(2*l)];
      lul_log::note($sformatf(
                    "ORBIT %0d: LAPPED %0d, DISCARD %0d, OVERFLOW %0d, CANDIDATES %0d, CAND_OVERFLOW %0d",
                    orbit, c[RegLapped], c[RegDiscard], c[RegOverflow], c[RegCandidates],
                    c[RegCandOverflow]));
      if (outcome == 1)
        lul_log::check(c[RegLapped] > 0, $sformatf("ORBIT %0d: LAPPED 0 under full traffic", orbit));
      else if (outcome == 0)
        lul_log::check(c[RegLapped] == 0, $sformatf(
                       "ORBIT %0d: LAPPED %0d under full traffic, above the lap threshold", orbit,
                       c[RegLapped]));
      // OVERFLOW saturates under this traffic, and its sum is then a bound
      if (c[RegOverflow] == 16'hFFFF)
        lul_log::check(layer_sum >= drop_sum, $sformatf(
                       "ORBIT %0d: DROP_L add up to %0d, below the saturated reasons %0d", orbit,
                       layer_sum, drop_sum));
      else
        lul_log::check(layer_sum == drop_sum, $sformatf(
                       "ORBIT %0d: DROP_L add up to %0d, the reasons to %0d", orbit, layer_sum,
                       drop_sum));
      lul_log::check(c[RegLate] == 0 && c[RegOrder] == 0, $sformatf(
                     "ORBIT %0d: LATE %0d, ORDER %0d", orbit, c[RegLate], c[RegOrder]));
      lul_log::check(c[RegOverflow] > 0, $sformatf("ORBIT %0d: OVERFLOW 0 under full traffic",
                                                   orbit));
      lul_log::check(c[RegMismatch] == 0 && c[RegInputError] == 0 && c[RegEventParity] == 0,
                     $sformatf("ORBIT %0d: fault counters moved", orbit));
    endtask

    task automatic body();
      int probe;
      bring_up(8, 0, 1);
      all_roads(100);
      env.sb.expect_words = 1'b0;

      // +LAP_PROBE=ORBIT runs that orbit alone, to measure the threshold
      if ($value$plusargs("LAP_PROBE=%d", probe)) phase(probe, 2);
      else begin
        phase(2100, 0);
        phase(2000, 1);
      end
      foreach (env.sb.words[i])
        lul_log::check(env.sb.words[i].hit_count == 32 && env.sb.words[i].flags.uncorrectable == 0,
                       $sformatf("word with a partial event or a fault: %s", word_text(
                                 env.sb.words[i])));
      env.set_enable(1'b0);
      env.wait_cycles(2000);
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // bunch_reset_while_lapping (TR-3)
  // ==========================================================================

  // An out-of-phase bunch reset in the cycle of a close wins and closes
  // nothing. Every hit it removes, a head with a double-bit error included,
  // is counted in FLUSH and DROP_L alone, and LAPPED does not move in its
  // cycle. The lapped close is set up by two events of 63 candidates each,
  // which keep both event buffers busy for about 520 cycles, while crossing N
  // waits until it reaches the lap distance of ORBIT = 160.
  class test_bunch_reset_lapping extends lul_review_test;
    localparam int Orbit = 160;
    localparam int Lap   = 8;

    function new(lul_env env);
      super.new(env);
    endfunction

    // A reset in the cycle in which crossing N closes normally
    task automatic normal_close(int window);
      bit       [31:0] valid;
      lul_hit_t        hits  [Layers];
      int              crossing;
      longint          reset_at;
      int              first = env.sb.words.size();
      int unsigned     flushed = env.align.flush_total;

      env.set_enable(1'b0);
      env.configure(threshold, 8, 0, window);
      env.set_enable(1'b1);
      crossing = env.crossing_ahead(10);
      for (int k = 0; k < window; k++) begin
        road_hits(road_a, AllLayers, valid, hits);
        void'(env.schedule_event((crossing + k) % env.orbit, valid, hits));
      end
      reset_at = close_of(crossing);
      env.schedule_bunch_reset(reset_at);
      env.wait_until(reset_at + 2);
      env.wait_cycles(1000);
      lul_log::check(env.align.flush_total - flushed == 32 * window, $sformatf(
                     "testbench: %0d hits flushed in the model, expected %0d",
                     env.align.flush_total - flushed, 32 * window));
      one_road(road_b);
      lul_log::check(env.sb.words.size() == first + 1, $sformatf(
                     "WINDOW %0d: %0d words after a reset at a close, expected 1", window,
                     env.sb.words.size() - first));
    endtask

    // A reset in the cycle of the lapped close of N (phase 0) or one cycle
    // after it (phase 1)
    task automatic lapped_close(int phase, bit head_error);
      bit       [31:0] valid;
      lul_hit_t        hits     [Layers];
      int              crossing;
      longint          reset_at;
      int unsigned     lapped = env.align.lapped_total;

      crossing = env.crossing_ahead(12);
      same_hits(60, hits);
      void'(env.schedule_event((crossing + Orbit - 2) % Orbit, AllLayers, hits));
      void'(env.schedule_event((crossing + Orbit - 1) % Orbit, AllLayers, hits));
      road_hits(road_b, AllLayers, valid, hits);
      void'(env.schedule_event(crossing, valid, hits));
      road_hits(road_b, 32'h0000_FF00, valid, hits);
      void'(env.schedule_event((crossing + 1) % Orbit, valid, hits));

      // both buffers busy from the close of N - 1
      env.hold_from  = close_of((crossing + Orbit - 1) % Orbit) + 1;
      reset_at       = env.cycle_of((crossing + Orbit - Lap) % Orbit, phase, 40);
      env.hold_until = reset_at + 1;
      env.schedule_bunch_reset(reset_at);
      if (head_error) begin
        env.wait_until(reset_at - 100);
        arm(0, FtFifoHead, FmNow, 0, 0, 20 + 1, 20 + 4);
        wait_applied(0, 4, "FIFO head");
        disarm(0);
      end
      env.wait_until(reset_at + 2);
      lul_log::check(env.align.lapped_total - lapped == phase, $sformatf(
                     "testbench: %0d lapped closes in the model for phase %0d",
                     env.align.lapped_total - lapped, phase));
      // the road builder finishes the write-out before the next hits
      env.wait_cycles(1500);
      env.drain(3000);
      one_road(road_b);
    endtask

    task automatic body();
      start_up();
      env.overflow_allowed = 1'b1;

      normal_close(1);
      normal_close(4);

      env.set_enable(1'b0);
      env.configure(threshold, 8, 0, 1);
      env.set_orbit(Orbit);
      env.sync_counter();
      for (int r = 0; r < Roads; r++) if (r != road_b) env.write_road(r, 60, 0, 1, 1'b1);
      env.set_enable(1'b1);
      lapped_close(0, 1'b1);
      lapped_close(1, 1'b0);
      lul_log::note($sformatf("model: FLUSH %0d, DISCARD %0d, LAPPED %0d", env.align.flush_total,
                              env.align.discard_total, env.align.lapped_total));
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // upset_head_match (TR-4)
  // ==========================================================================

  // One copy of the match or the uncorrectable flag of layer 5's head is
  // flipped while the head holds a hit of N + k, k = 1 to 6, with WINDOW = 7.
  // The flags are voted, so every word must be the model's without a flag.
  class test_upset_head_match extends lul_review_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      bit       [31:0] valid;
      lul_hit_t        hits  [Layers];
      int              crossing;
      longint          at;

      start_up(7);
      for (int flag = 0; flag < 2; flag++)
        for (int k = 1; k <= 6; k++) begin
          road_hits(road_a, AllLayers, valid, hits);
          crossing = env.crossing_ahead(6);
          at = env.schedule_event(crossing, valid, hits);
          // N = crossing - 6 while the counter holds the crossing, and one
          // more for each step
          env.wait_until(at + 2 * (6 - k) + 1);
          arm(0, FtHeadFlags, FmNow, (flag + k) % 3, 0, flag);
          wait_applied(0, 4, "head flag");
          disarm(0);
          env.drain(3000);
        end
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // config_upset_alarm (TR-5)
  // ==========================================================================

  // Each bit of ALARM_MASK = 0x00 is flipped in one copy, which is outvoted
  // and leaves alarm_o low, and then in two copies. The mask then fails its
  // parity, a mask of zero is used, and alarm_o rises with
  // STATUS.CONFIG_ERROR even when the upset bit is bit 5.
  class test_config_upset_alarm extends lul_review_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      int          position[$];
      int unsigned rises;
      start_up();
      field_bits(RegAlarmMask, 8'h00, 8'hFF, 8, position);
      env.set_alarm_mask(8'h00);
      clear_status();
      expect_alarm_now(1'b0, "before the upsets");

      fast_refresh(1'b1);
      foreach (position[b]) begin
        string what = $sformatf("ALARM_MASK bit %0d in one copy", b);
        upset_one_copy(FtConfig, position[b], what);
        expect_alarm_now(1'b0, what);
        one_road();
        check_status_bit(StConfigError, 1'b0, "CONFIG_ERROR");
        expect_refreshed(what);
      end
      fast_refresh(1'b0);
      env.read_counter(RegConfigParity, rises);
      lul_log::check(rises == 0, $sformatf("CONFIG_PARITY %0d after the copy upsets, expected 0",
                                           rises));

      foreach (position[b]) begin
        env.sb.config_state = 2;
        flip_config(position[b]);
        env.alarm_mask_failing = 1'b1;
        env.wait_cycles(8);
        lul_log::check(env.vif.alarm === 1'b1, $sformatf(
                       "alarm_o low after an upset of ALARM_MASK bit %0d", b));
        env.sb.config_state = 1;
        one_road();
        check_status_bit(StConfigError, 1'b1, "CONFIG_ERROR");
        env.sb.config_state = 2;
        env.set_alarm_mask(8'h00);
        env.wait_cycles(40);
        env.sb.config_state = 0;
        clear_status();
        expect_alarm_now(1'b0, $sformatf("ALARM_MASK bit %0d written again", b));
      end

      // the same with the error masked by a good mask
      env.set_alarm_mask(8'h20);
      env.sb.config_state = 2;
      flip_config(position[0]);
      env.alarm_mask_failing = 1'b1;
      env.wait_cycles(8);
      lul_log::check(env.vif.alarm === 1'b1, "alarm_o low after an upset of ALARM_MASK = 0x20");
      env.set_alarm_mask(8'h00);
      env.wait_cycles(40);
      env.sb.config_state = 0;
      clear_status();
      env.expect_count("CONFIG_PARITY", 9, 9);
      one_road(road_b);
      finish_checks();
    endtask

    task automatic expect_alarm_now(bit expected, string what);
      env.wait_cycles(8);
      lul_log::check(env.vif.alarm === expected, $sformatf(
                     "%s: alarm_o %b, expected %b", what, env.vif.alarm, expected));
    endtask
  endclass

  // ==========================================================================
  // road_write_during_writeout (TR-6)
  // ==========================================================================

  // Road 7 passes an event behind roads 0 to 6 and is rewritten so that its
  // new window holds 3 layers of the event, below MIN_HITS = 4. The commit
  // is swept from 8 cycles before the close to 120 cycles after it, across
  // the scan and the write-out. The word of road 7 must come from the entry
  // the scan used. A commit more than 16 cycles after the close must leave
  // the event on the old entry, and an earlier one may give either.
  class test_road_write_writeout extends lul_review_test;
    localparam int Road   = FaultRoad;
    localparam int Other  = 200;
    localparam int Margin = 16;

    int straw[2] = '{60, 120};

    function new(lul_env env);
      super.new(env);
      // the road writes over I2C are what the test times
      env.front_door = 1'b1;
    endfunction

    // 24 layers on the current window of the road, 3 on the other one and 5
    // on the roads before it
    function void event_hits(int now, output lul_hit_t hits[Layers]);
      foreach (hits[l]) begin
        int s = (l < 24) ? straw[now] : (l < 27) ? straw[!now] : Other;
        hits[l] = random_hit(s);
      end
    endfunction

    task automatic body();
      lul_hit_t hits[Layers];
      longint   start;
      int       delay;
      int       now = 0;

      bring_up(4, 0, 1);
      for (int r = 0; r < Road; r++) env.write_road(r, Other, 0, 1, 1'b1);
      start = env.cycle;
      env.write_road(Road, straw[now], 0, 1, 1'b1);
      delay = int'(env.vif.road_entry_change - start);
      lul_log::note($sformatf("road entry taken %0d cycles after the write started", delay));
      lul_log::check(delay > 0 && delay < 6000, "testbench: road entry change not seen");
      env.set_enable(1'b1);

      for (int offset = -8; offset <= 120; offset += 8) begin
        int     crossing;
        longint commit;
        env.wait_cycles(200);
        start    = env.cycle + 600;
        commit   = start + delay;
        crossing = env.crossing_at(commit - offset - 2 * env.window);
        event_hits(now, hits);
        void'(env.schedule_event(crossing, AllLayers, hits));
        env.wait_until(start);
        env.write_road(Road, straw[!now], 0, 1, 1'b1, offset < Margin);
        now = !now;
        env.drain(3000);
        lul_log::note($sformatf("commit %0d cycles after the close, entry taken %0d cycles later than when idle",
                                offset, env.vif.road_entry_change - commit));
      end
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // refresh_collision (TR-7)
  // ==========================================================================

  // THRESHOLD, CONTROL and ROAD_r are written so that the commit falls in
  // each of the 64 cycles around the refresh strobe, and read back. SCRUB is
  // set to 1, so the strobe comes every 256 cycles. Bytes of one transfer are
  // 576 cycles apart, and CONTROL and THRESHOLD, four bytes apart, commit in
  // the same cycle of the refresh period. The delay from the start of a
  // transfer to the commit of its first data byte is measured on a write of
  // ALARM_MASK.
  class test_refresh_collision extends lul_review_test;
    localparam int Period = RefreshTicks;
    localparam int ByteCycles = 576;
    localparam int Phases = 64;

    int commit_delay;

    function new(lul_env env);
      super.new(env);
      // the road writes over I2C are what the test times
      env.front_door = 1'b1;
    endfunction

    task automatic measure_commit();
      bit     acks[$];
      int     started;
      int     committed = -1;
      longint limit;
      logic [1023:0] previous = env.vif.config_view;
      started = env.vif.refresh_phase;
      limit   = env.cycle + 20 * ByteCycles;
      fork
        env.write_regs(RegAlarmMask, '{8'h01}, acks);
        while (env.vif.config_view === previous && env.cycle < limit) @(posedge env.vif.clk);
      join
      lul_log::check(env.vif.config_view !== previous, "ALARM_MASK write never committed");
      committed = env.vif.refresh_phase;
      commit_delay = (committed - started + Period) % Period;
      lul_log::note($sformatf("first data byte commits %0d cycles into the refresh period after the start",
                              commit_delay));
      env.set_alarm_mask(8'h00);
    endtask

    // first data byte plus bytes_after commits offset cycles after the strobe
    task automatic start_for_commit(int offset, int bytes_after);
      int start = ((Period - 1 + offset - commit_delay - bytes_after * ByteCycles) % Period + Period)
                  % Period;
      while (env.vif.refresh_phase != start) @(posedge env.vif.clk);
    endtask

    task automatic body();
      byte unsigned data[$];
      bit           acks[$];
      int           road;
      start_up();
      env.set_enable(1'b0);
      env.write_reg(RegScrub, 8'd1);
      measure_commit();

      for (int phase = 0; phase < Phases; phase++) begin
        int       offset = phase - Phases / 2;
        bit       enable = phase % 2;
        int       value = (37 * phase + 11) % 256;
        bit [7:0] base = 8'(phase + 20);
        road = 16 + phase % 48;

        start_for_commit(offset, 0);
        env.write_regs(RegControl, '{8'(enable), 8'h00, 8'h00, 8'h00, 8'(value)}, acks);
        lul_log::check(acks.size() == 5 && acks[0] && acks[4], $sformatf(
                       "phase %0d: CONTROL or THRESHOLD write refused", phase));
        env.read_regs(RegControl, 5, data);
        lul_log::check(data[0] == 8'(enable), $sformatf(
                       "phase %0d: CONTROL reads 0x%02x after writing 0x%02x", phase, data[0],
                       enable));
        lul_log::check(data[4] == 8'(value), $sformatf(
                       "phase %0d: THRESHOLD reads 0x%02x after writing 0x%02x", phase, data[4],
                       value));

        start_for_commit(offset, 3);
        env.write_road(road, base, phase % 16, 1 + phase % 15, 1'b1);
        env.wait_cycles(20);
        env.read_regs(RegRoadBase + 16'(4 * road), 4, data);
        lul_log::check(data[0] == base && data[1] == 8'(phase % 16) &&
                       data[2] == 8'(1 + phase % 15) && data[3] == 8'h01, $sformatf(
                       "phase %0d: ROAD_%0d reads %02x %02x %02x %02x", phase, road, data[0],
                       data[1], data[2], data[3]));
      end

      // The last phase left ENABLE set, which refuses WINDOW. Roads 16 to 63
      // now cover the straws of road_a, so the last roads run on road_b.
      env.set_enable(1'b0);
      env.configure(threshold, 8, 0, 1);
      env.set_enable(1'b1);
      one_road(road_b);
      one_road(road_b, 20);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // gate_enable_upset (TR-9)
  // ==========================================================================

  // One copy of the road builder's voted busy state, and then the builder's
  // gate latch, is flipped in one cycle of the scan and write-out of an
  // event with 5 candidates, for every cycle from the close to 80 cycles
  // after it. Every word must be the model's or carry a fault flag.
  class test_gate_enable_upset extends lul_review_test;
    localparam int Cycles = 80;

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      bit       [31:0] valid;
      lul_hit_t        hits  [Layers];
      longint          close;
      int              crossing;

      start_up();
      for (int r = 10; r < 14; r++) env.write_road(r, 60, 20, 2, 1'b1);
      env.allow_faults(1'b1, 1'b1, 1'b1);
      env.expect_count("MISMATCH", 0, 16'hFFFF);
      env.expect_count("CORRECTED_FIRST", 0, 16'hFFFF);
      env.expect_count("CORRECTED_SECOND", 0, 16'hFFFF);
      env.expect_count("DOUBLE_FAULT", 0, 16'hFFFF);
      env.expect_count("INPUT_ERROR", 0, 16'hFFFF);

      for (int target = 0; target < 2; target++)
        for (int offset = 0; offset < Cycles; offset++) begin
          road_hits(road_a, first_layers(8), valid, hits);
          crossing = env.crossing_ahead(6);
          void'(env.schedule_event(crossing, valid, hits));
          close = close_of(crossing);
          env.wait_until(close + offset - 1);
          if (target == 0) arm(0, FtBuilderBusy, FmNow, offset % 3, 0, (offset / 3) % 2);
          else arm(0, FtGateLatch, FmNow, 0, 0, 0);
          wait_applied(0, 4, target == 0 ? "busy state" : "gate latch");
          disarm(0);
          env.drain(3000);
        end
      env.allow_faults(1'b0, 1'b0, 1'b0);
      for (int i = 0; i < 2; i++) one_road(road_b);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // upset_lane_register (TR-10)
  // ==========================================================================

  // A bit of one of the 12 lane registers is flipped d cycles after the
  // register loads, d = 0 to 18, the length of an end-cap step. The 2,280
  // pairs of bit and cycle are sampled: each (register, cycle) pair once,
  // with the bit drawn from the ten, two upsets per road. Every road must
  // end correct or flagged.
  class test_upset_lane_register extends lul_review_test;
    localparam int Lanes     = 12;
    localparam int StepCycle = 19;

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      int pairs[$];
      int corrected = 0;
      int applied_total = 0;
      start_up();
      allow_votes();
      env.allow_faults(1'b1, 1'b1, 1'b0);
      env.expect_count("DOUBLE_FAULT", 0, 16'hFFFF);
      for (int lane = 0; lane < Lanes; lane++)
        for (int delay = 0; delay < StepCycle; delay++) pairs.push_back(lane * StepCycle + delay);
      pairs.shuffle();

      while (pairs.size() > 0) begin
        int used = 0;
        for (int ch = 0; ch < 2 && pairs.size() > 0; ch++) begin
          int pair = pairs.pop_front();
          arm(ch, FtLaneInput, FmLoad, 0, pair / StepCycle, $urandom_range(9), -1, 0, -1, -1, -1,
              pair % StepCycle);
          used++;
        end
        one_road(road_a, 12);
        for (int ch = 0; ch < used; ch++) begin
          applied_total += applied(ch);
          disarm(ch);
        end
        corrected += int'(last_word().flags.corrected);
      end
      lul_log::note($sformatf("%0d upsets applied, %0d roads voted", applied_total, corrected));
      lul_log::check(applied_total > Lanes * StepCycle / 2, $sformatf(
                     "%0d of %0d upsets applied", applied_total, Lanes * StepCycle));
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // config_upset_in_flight (TR-11)
  // ==========================================================================

  // With the port stalled, an event is scanned while one copy of MIN_HITS
  // holds an upset value, which is outvoted, so its words carry no flag. Then
  // an event is scanned while MIN_HITS or MIN_HT holds an upset value in two
  // copies, and the register is written again before the words of that event
  // are queued. Those words must carry config_error. Events scanned before
  // the upset and after the rewrite give the words of the written value.
  class test_config_upset_in_flight extends lul_review_test;
    localparam int QueueFill = 6;

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic one_event(int road, int layers);
      longint at;
      send_road(road, layers, 3, 0, at);
      env.wait_cycles(400);
    endtask

    // road_a with 20 layers and two high-threshold hits, road_b with 4
    // layers and none
    task automatic event_pair();
      bit       [31:0] valid;
      lul_hit_t        hits  [Layers];
      bit       [31:0] valid_b;
      lul_hit_t        hits_b[Layers];
      road_hits(road_a, first_layers(20), valid, hits);
      foreach (hits[l]) hits[l].ht = l < 2;
      road_hits(road_b, first_layers(32) & ~first_layers(28), valid_b, hits_b);
      foreach (hits_b[l]) if (valid_b[l]) begin
        hits[l]    = hits_b[l];
        hits[l].ht = 1'b0;
        valid[l]   = 1'b1;
      end
      void'(env.schedule_event(env.crossing_ahead(6), valid, hits));
      env.wait_cycles(400);
    endtask

    task automatic upset_case(string label, int position, int min_hits, int min_ht,
                              bit [15:0] address, byte unsigned written);
      lul_model road_table;
      lul_view  upset_view;
      lul_view  written_view;
      longint   rise;
      longint   fall;

      // words enough to fill the output queue and hold both slots
      env.ready_percent = 0;
      for (int i = 0; i < QueueFill; i++) one_event(road_a, 32);
      event_pair();
      env.wait_cycles(300);

      road_table = env.table_copy();
      road_table.set_config(threshold, min_hits, min_ht);
      upset_view = new(road_table, env.view.enable);
      written_view = env.view;
      env.begin_change(upset_view);
      rise = env.cycle;
      flip_config(position);
      env.sb.set_config_rise(rise, env.cycle + 4);
      env.end_change();
      env.wait_cycles(300);

      event_pair();
      env.wait_cycles(300);

      env.begin_change(written_view);
      fall = env.cycle;
      env.write_reg(address, written);
      env.sb.set_config_fall(fall, env.cycle + 8);
      env.end_change();
      env.wait_cycles(300);

      event_pair();
      env.ready_percent = 100;
      env.drain(3000);
      lul_log::note($sformatf("%s: %0d words so far", label, env.sb.words.size()));
    endtask

    task automatic body();
      int          min_hits_bits[$];
      int          min_ht_bits  [$];
      int unsigned rises;
      start_up();
      field_bits(RegMinHits, 8'd31, 8'd32, CountWidth, min_hits_bits);
      field_bits(RegMinHt, 8'd31, 8'd32, CountWidth, min_ht_bits);
      env.write_reg(RegMinHits, 8'd8);
      env.write_reg(RegMinHt, 8'd0);
      env.wait_cycles(40);
      env.sb.config_state = 0;

      // one upset copy is outvoted, the words in flight keep no flag
      fast_refresh(1'b1);
      env.ready_percent = 0;
      for (int i = 0; i < QueueFill; i++) one_event(road_a, 32);
      upset_one_copy(FtConfig, min_hits_bits[3], "MIN_HITS 8 to 0 in one copy");
      event_pair();
      env.ready_percent = 100;
      env.drain(3000);
      expect_refreshed("MIN_HITS in one copy");
      fast_refresh(1'b0);
      env.read_counter(RegConfigParity, rises);
      lul_log::check(rises == 0, $sformatf("CONFIG_PARITY %0d after one copy, expected 0", rises));

      upset_case("MIN_HITS 8 to 0", min_hits_bits[3], 0, 0, RegMinHits, 8'd8);
      upset_case("MIN_HT 0 to 2", min_ht_bits[1], 8, 2, RegMinHt, 8'd0);
      upset_case("MIN_HITS 8 to 12", min_hits_bits[2], 12, 0, RegMinHits, 8'd8);
      env.expect_count("CONFIG_PARITY", 3, 3);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // tmr_gate_upset
  // ==========================================================================

  // The gate latch of one copy of the crossing counter, the pool busy bits
  // and each slot's control state is flipped during a road, in two
  // neighbouring cycles so that one of them finds the counter's gate closed.
  // An extra edge reloads that copy with its own value, so every word must
  // be the model's without a flag and no fault counter moves.
  class test_tmr_gate_upset extends lul_review_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      longint at;
      start_up();
      for (int register = 0; register < 4; register++) begin
        int edges = env.vif.gate_edges;
        for (int copy = 0; copy < 3; copy++)
          for (int when = 0; when < 4; when++) begin
            int first = env.sb.words.size();
            send_road((when / 2) ? road_b : road_a, 32, 3, 0, at);
            env.wait_until(at + 20 + 113 * (when / 2) + when % 2);
            arm(0, FtTmrGate, FmNow, copy, register, 0);
            wait_applied(0, 4, "TMR gate latch");
            disarm(0);
            env.drain(3000);
            lul_log::check(env.sb.words.size() == first + 1, $sformatf(
                           "TMR gate %0d copy %0d: %0d words for one road", register, copy,
                           env.sb.words.size() - first));
          end
        lul_log::check(env.vif.gate_edges > edges, $sformatf(
                       "TMR gate %0d: no upset found its gate closed", register));
      end
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // orbit_change_flush
  // ==========================================================================

  // Every layer is hit at every crossing with WINDOW = 7 while the block is
  // disabled, and ORBIT is committed in the middle of that stream, so every
  // layer holds hits when the commit flushes the buffers. The flush counts
  // nothing and raises no loss, so FLUSH and DROP_L keep their values, and
  // the next word carries no loss flag.
  class test_orbit_change_flush extends lul_review_test;
    localparam int Window       = 7;
    localparam int OrbitFirst   = 3100;
    localparam int OrbitLength  = 3000;
    localparam int DataBitRises = 35;

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic read_drops(output int unsigned flush, output longint layer_sum);
      byte unsigned data[$];
      env.read_regs(RegDropBase, int'(RegFlush - RegDropBase) + 2, data);
      layer_sum = 0;
      for (int l = 0; l < Layers; l++) layer_sum += {data[2*l+1], data[2*l]};
      flush = {data[RegFlush-RegDropBase+1], data[RegFlush-RegDropBase]};
    endtask

    function int held_hits();
      int count = 0;
      foreach (env.align.buffer[l]) count += env.align.buffer[l].size();
      return count;
    endfunction

    // ORBIT_HI written while hits of every crossing arrive. The commit
    // follows the last data bit by a fixed number of cycles, which a first
    // write without hits measures from the committed configuration. The
    // second write stops the hits a few cycles before its commit, so every
    // layer holds the hits of the last crossings when they are flushed.
    task automatic commit_in_stream(int value, int delay, output int held, output int measured);
      lul_hit_t      hits[Layers];
      logic [1023:0] previous = env.vif.config_view;
      int            crossing = env.crossing_ahead(3);
      longint        at = env.cycle_of(crossing);
      longint        limit = (delay > 0) ? 64'h7FFF_FFFF_FFFF_FFFF : -1;
      longint        rise = -1;
      longint        commit = -1;
      int            rises = 0;
      bit            scl_before = 1'b1;
      int            bit_cycles = int'(env.i2c.low_cycles + env.i2c.high_cycles);

      same_hits(80, hits);
      held = -1;
      fork
        env.write_reg(RegOrbitHi, 8'(value >> 8));
        while (commit < 0 && (rise < 0 || env.cycle < rise + 200)) begin
          @(posedge env.vif.clk);
          if (env.vif.scl === 1'b1 && !scl_before) begin
            rises++;
            if (rises == DataBitRises - 1 && delay > 0) limit = env.cycle + bit_cycles + delay - 4;
            if (rises == DataBitRises) rise = env.cycle;
          end
          scl_before = env.vif.scl === 1'b1;
          if (env.vif.config_view !== previous) begin
            commit = env.cycle;
            held   = held_hits();
          end
          while (at <= env.cycle + 4 && at <= limit) begin
            foreach (hits[l]) begin
              lul_hit_t hit = hits[l];
              hit.crossing = CrossingWidth'(crossing);
              env.schedule_hit(l, at, hit);
            end
            crossing = (crossing + 1) % env.orbit;
            at += 2;
          end
        end
      join
      measured = int'(commit - rise);
      lul_log::check(rise >= 0 && commit >= 0, $sformatf(
                     "testbench: ORBIT_HI rose at cycle %0d and committed at cycle %0d", rise,
                     commit));
      if (delay > 0)
        lul_log::check(measured == delay, $sformatf(
                       "testbench: ORBIT committed %0d cycles after the last data bit, not %0d",
                       measured, delay));

      // the counter restarts as after a reset
      env.orbit = value;
      env.align.set_orbit(value);
      env.synced = 1'b0;
    endtask

    task automatic body();
      int unsigned   flush_before;
      int unsigned   flush_after;
      longint        layers_before;
      longint        layers_after;
      int            held;
      int            delay;
      int            measured;
      int            first;
      lul_decision_t w;

      start_up(Window);
      one_road();
      env.set_enable(1'b0);

      // the delay of the commit, from a write without hits
      env.write_reg(RegOrbitLo, 8'(OrbitFirst));
      commit_in_stream(OrbitFirst, 0, held, delay);
      lul_log::note($sformatf("ORBIT commits %0d cycles after SCL rises for its last bit", delay));
      env.sync_counter();
      read_drops(flush_before, layers_before);

      env.write_reg(RegOrbitLo, 8'(OrbitLength));
      commit_in_stream(OrbitLength, delay, held, measured);
      lul_log::note($sformatf("ORBIT %0d committed with %0d hits held in the buffers",
                              OrbitLength, held));
      lul_log::check(held >= Layers, $sformatf(
                     "testbench: %0d hits held at the commit, expected a full crossing or more",
                     held));
      env.wait_cycles(100);
      read_drops(flush_after, layers_after);
      lul_log::check(flush_after == flush_before, $sformatf(
                     "FLUSH went from %0d to %0d on a committed ORBIT", flush_before, flush_after));
      lul_log::check(layers_after == layers_before, $sformatf(
                     "DROP_L add up to %0d after a committed ORBIT, %0d before", layers_after,
                     layers_before));

      env.sync_counter();
      env.set_enable(1'b1);
      first = env.sb.words.size();
      one_road(road_b);
      if (env.sb.words.size() > first) begin
        w = env.sb.words[first];
        lul_log::check(!w.flags.loss, $sformatf(
                       "loss flag in the first word after a committed ORBIT: %s", word_text(w)));
      end
      one_road();
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // single_flop_gates
  // ==========================================================================

  // One edge of a result-buffer gate or of a slot's flag gate is lost, or one
  // late h7 load of a MAC array is lost or added, during a road. The outcome
  // of each case follows from the fault rules of the interface. A stale
  // first-pass entry differs from the other first result and is outvoted. A
  // stale third-pass entry in the barrel build leaves the other third result,
  // which repeats the good first one, so the step is voted. In the end-cap
  // build the stale R equals neither first result, so the road is aborted as
  // a double fault. The flags are held in three copies, each behind a gate
  // of its own, so a lost edge of copy 0's flag gate is outvoted and the road
  // ends correct. The late h7 load is voted in the MAC array, so a lost or
  // added load in one copy of its register is masked and gives no mismatch.
  // No case may give a wrong word without a flag.
  class test_single_flop_gates extends lul_review_test;
    int reached[string];

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic arm_gate(int ch, lul_gate_target_e target, int index, int unit, int delay,
                            int copy = 0, int mode = 0);
      env.vif.fault_target[ch]  = int'(target);
      env.vif.fault_mode[ch]    = FmGateWatch;
      env.vif.fault_copy[ch]    = copy;
      env.vif.fault_index[ch]   = index;
      env.vif.fault_bit[ch]     = mode;
      env.vif.fault_bit2[ch]    = -1;
      env.vif.fault_unit[ch]    = unit;
      env.vif.fault_delay[ch]   = delay;
      start_count[ch]           = env.vif.fault_count[ch];
      env.vif.fault_request[ch] = 1'b1;
    endtask

    // outcome: 0 voted or masked, 1 voted, 2 aborted as a double fault, 3 any
    // flagged outcome, 4 masked
    task automatic gate_road(string label, string group, lul_gate_target_e target, int index,
                             int unit, int delay, int copy, int mode, bit third, int outcome);
      int unsigned   prior[bit [15:0]];
      int unsigned   later [bit [15:0]];
      int unsigned   mismatch;
      int unsigned   first;
      int unsigned   second;
      int unsigned   double_faults;
      int            words = env.sb.words.size();
      lul_decision_t w;

      read_faults(prior);
      // The third pass follows an upset of the stored first result of unit 3
      // (A1 or P1) in slot 0, not of a product, because the activation masks
      // a product upset for some hit data and the full compare never misses a
      // stored one.
      if (third) arm(0, FtResult, FmLoad, 0, 0, 22 * 3 + 9, -1, 0, -1, -1, 3);
      arm_gate(1, target, index, unit, delay, copy, mode);
      one_road();
      if (third) disarm(0);
      disarm(1);
      read_faults(later);

      if (applied(1) != 1 || (third && applied(0) != 1)) begin
        lul_log::error($sformatf("%s: upsets applied: gate %0d, first pass %0d", label,
                                 applied(1), third ? applied(0) : -1));
        return;
      end
      if (env.sb.words.size() != words + 1) return;
      w        = last_word();
      mismatch = delta(prior, later, RegMismatch);
      first    = delta(prior, later, RegCorrectedFirst);
      second   = delta(prior, later, RegCorrectedSecond);
      double_faults = delta(prior, later, RegDoubleFault);
      lul_log::note($sformatf(
                    "%s: MISMATCH +%0d, CORRECTED_FIRST +%0d, CORRECTED_SECOND +%0d, DOUBLE_FAULT +%0d, %s",
                    label, mismatch, first, second, double_faults, word_text(w)));
      if (!reached.exists(group)) reached[group] = 0;
      reached[group] += int'(mismatch > 0);

      lul_log::check(first + second + double_faults == mismatch, $sformatf(
                     "%s: %0d votes and %0d double faults for %0d mismatches", label,
                     first + second, double_faults, mismatch));
      lul_log::check(w.flags.uncorrectable == (double_faults > 0), $sformatf(
                     "%s: uncorrectable %0b after %0d double faults", label,
                     w.flags.uncorrectable, double_faults));
      case (outcome)
        0: begin
          lul_log::check(double_faults == 0 && w.flags.corrected == (mismatch > 0), $sformatf(
                         "%s: expected a vote or no mismatch", label));
          if (target == FtResultGate && mismatch > 0)
            lul_log::check((index == 0 ? first : second) == mismatch, $sformatf(
                           "%s: the stale result of buffer %0d not outvoted", label, index));
        end
        1: begin
          lul_log::check(mismatch == 1 && double_faults == 0 && w.flags.corrected, $sformatf(
                         "%s: expected one mismatch, voted", label));
        end
        2: begin
          lul_log::check(mismatch == 1 && double_faults == 1 && w.flags.uncorrectable &&
                         w.score == 0 && !w.decision, $sformatf(
                         "%s: expected one mismatch aborted as a double fault", label));
        end
        4: begin
          lul_log::check(mismatch == 0 && !w.flags.corrected && !w.flags.uncorrectable,
                         $sformatf("%s: expected no mismatch", label));
        end
        default: ;
      endcase
    endtask

    task automatic body();
      int third_buffers = (env.copies == 2) ? 2 : 1;
      start_up();
      env.allow_faults(1'b1, 1'b1, 1'b0);
      env.expect_count("MISMATCH", 0, 16'hFFFF);
      env.expect_count("CORRECTED_FIRST", 0, 16'hFFFF);
      env.expect_count("CORRECTED_SECOND", 0, 16'hFFFF);
      env.expect_count("DOUBLE_FAULT", 0, 16'hFFFF);

      // first-pass buffers: the edge after unit 1, after unit 7, and later
      for (int buffer = 0; buffer < 2; buffer++) begin
        string group = $sformatf("first-pass buffer %0d", buffer);
        gate_road({group, ", after unit 1"}, group, FtResultGate, buffer, 1, 0, 0, 0, 1'b0, 0);
        gate_road({group, ", after unit 7"}, group, FtResultGate, buffer, 7, 0, 0, 0, 1'b0, 0);
        gate_road({group, ", 40 cycles on"}, group, FtResultGate, buffer, 3, 40, 0, 0, 1'b0, 0);
      end

      // third-pass buffers, after an upset of the stored first result of unit 3
      for (int buffer = 2; buffer < 2 + third_buffers; buffer++) begin
        string group = $sformatf("third-pass buffer %0d", buffer);
        int    outcome = (env.copies == 2) ? 1 : 2;
        gate_road({group, ", after unit 0"}, group, FtResultGate, buffer, 0, 0, 0, 0, 1'b1,
                  outcome);
        gate_road({group, ", after unit 2"}, group, FtResultGate, buffer, 2, 0, 0, 0, 1'b1,
                  outcome);
      end

      // flag gate of copy 0 at a first result, around the commit and in a
      // third pass
      gate_road("flags, first pass", "flags", FtFlagsGate, 0, 1, 0, 0, 0, 1'b0, 0);
      for (int delay = 0; delay < 4; delay++)
        gate_road($sformatf("flags, %0d cycles after unit 7 of the second result", delay),
                  "flags", FtFlagsGate, 1, 7, delay, 0, 0, 1'b0, 0);
      gate_road("flags, third pass", "flags", FtFlagsGate, 2, 0, 0, 0, 0, 1'b1, 1);

      // late h7 load of each datapath
      for (int copy = 0; copy < env.copies; copy++) begin
        string group = $sformatf("late h7 of copy %0d", copy);
        gate_road({group, ", first load dropped"}, group, FtLateHidden, 0, 0, 0, copy, 0, 1'b0, 4);
        gate_road({group, ", sixth load dropped"}, group, FtLateHidden, 0, 0, 5, copy, 0, 1'b0, 4);
        gate_road({group, ", load added 2 cycles on"}, group, FtLateHidden, 0, 0, 2, copy, 1,
                  1'b0, 4);
        gate_road({group, ", load added 5 cycles on"}, group, FtLateHidden, 0, 0, 5, copy, 1,
                  1'b0, 4);
      end

      foreach (reached[group])
        lul_log::note($sformatf("%s: %0d roads with a mismatch", group, reached[group]));
      for (int buffer = 0; buffer < 2 + third_buffers; buffer++) begin
        string group = $sformatf("%s-pass buffer %0d", buffer < 2 ? "first" : "third", buffer);
        lul_log::check(reached.exists(group) && reached[group] > 0, $sformatf(
                       "%s: no lost edge reached a compare", group));
      end

      env.allow_faults(1'b0, 1'b0, 1'b0);
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // road_write_under_traffic
  // ==========================================================================

  // Roads 0 to 7 pass every event, road 7 last, and events of 32 hits come
  // at the throughput target of the build, so the engine is saturated. Road
  // 7 is rewritten between a window that holds all 32 layers of an event and
  // one that holds 20 of them. SCL rises for the last bit of each write
  // from 80 cycles before the close of an event to 100 cycles after it, so
  // the commit meets the scan and the write-out of that event. Every commit
  // must be acknowledged. An event that closes before the commit takes the
  // old entry, one that closes after it the new one, and no hit, candidate
  // or crossing may be lost at this rate. Then the same writes run under
  // full traffic at the default orbit, where only the counters are read.
  class test_road_write_traffic extends lul_review_test;
    localparam int Road       = FaultRoad;
    localparam int Passes     = 8;
    localparam int Events     = 30;
    localparam int CommitRise = 62;

    longint        closes[$];
    longint        offset;

    function new(lul_env env);
      super.new(env);
    endfunction

    // straw 102 lies in both windows of road 7, straw 99 in the wide one
    function void event_hits(output lul_hit_t hits[Layers]);
      foreach (hits[l]) hits[l] = random_hit(l < 20 ? 102 : 99);
    endfunction

    // Events at a fixed period, all scheduled now
    task automatic traffic(int period);
      lul_hit_t hits[Layers];
      longint   first = env.cycle_of(env.crossing_ahead(8));
      closes.delete();
      for (int i = 0; i < Events; i++) begin
        longint at = first + 2 * longint'(period) * i;
        event_hits(hits);
        void'(env.schedule_event_at(env.crossing_at(at), AllLayers, hits, at));
        closes.push_back(at + 2 * env.window);
      end
    endtask

    // ROAD_7 written in one transfer. SCL rises for the last bit of the
    // enable byte in cycle rise, and the entry commits within 48 cycles of
    // it, before the acknowledge is driven. Events that close from 4 cycles
    // after that rise to 50 after it may take either entry.
    task automatic timed_write(int base, int half_width, output longint rise);
      lul_model road_table = env.table_copy();
      lul_view  next;
      bit       acks[$];
      int       rises = 0;
      bit       scl_before = 1'b1;
      bit       switched = 1'b0;

      road_table.set_road(Road, base, 0, half_width, 1'b1);
      next = new(road_table, env.view.enable);
      rise = -1;
      fork
        env.write_regs(RegRoadBase + 16'(4 * Road), '{8'(base), 8'h00, 8'(half_width), 8'h01},
                       acks);
        while (!switched) begin
          @(posedge env.vif.clk);
          if (env.vif.scl === 1'b1 && !scl_before) begin
            rises++;
            if (rises == CommitRise) rise = env.cycle;
          end
          scl_before = env.vif.scl === 1'b1;
          if (rise >= 0 && env.cycle == rise + 4) begin
            env.view_prev       = env.view;
            env.view            = next;
            env.ambiguous_until = rise + 50;
            switched            = 1'b1;
          end
        end
      join
      foreach (acks[i])
        lul_log::check(acks[i], $sformatf("ROAD_%0d byte %0d refused under traffic", Road, i));
    endtask

    task automatic saturated_phase();
      int     period;
      int     lead[$] = '{-80, -60, -40, -16, 0, 8, 16, 24, 32, 40, 56, 72, 100};
      int     wide = 1;
      longint start;
      longint rise;

      // one write to learn where the commit falls in a transfer
      start = env.cycle + 1;
      timed_write(100, 2, rise);
      offset = rise - start;
      lul_log::note($sformatf("the last data bit of a road write rises %0d cycles after its start",
                              offset));

      // the throughput target, in crossings per event of Passes roads
      period = int'($ceil(real'(Passes) * ClockHz / real'(throughput_target) / 2.0));
      lul_log::note($sformatf("one event of %0d roads every %0d crossings, %0.0f roads/s", Passes,
                              period, real'(Passes) * ClockHz / 2.0 / real'(period)));
      traffic(period);

      foreach (lead[k]) begin
        int index = 0;
        while (index < closes.size() && closes[index] + lead[k] - offset < env.cycle + 4) index++;
        if (index == closes.size()) begin
          lul_log::error($sformatf("testbench: no event left for a write %0d cycles after a close",
                                   lead[k]));
          break;
        end
        start = closes[index] + lead[k] - offset;
        env.wait_until(start - 1);
        wide = !wide;
        timed_write(wide ? 100 : 102, wide ? 2 : 1, rise);
        lul_log::check(rise == start + offset, $sformatf(
                       "testbench: last data bit rose at cycle %0d, predicted %0d", rise,
                       start + offset));
        lul_log::note($sformatf(
                      "last data bit %0d cycles after the close at cycle %0d, entry taken at cycle %0d",
                      rise - closes[index], closes[index], env.vif.road_entry_change));
      end
      env.drain();
    endtask

    // roads from first on, like roads 0 to 6, in one transfer
    task automatic write_roads(int first, int count);
      lul_model     road_table = env.table_copy();
      byte unsigned data[$];
      bit           acks[$];
      for (int r = first; r < first + count; r++) begin
        road_table.set_road(r, 100, 0, 2, 1'b1);
        data.push_back(8'd100);
        data.push_back(8'h00);
        data.push_back(8'h02);
        data.push_back(8'h01);
      end
      env.write_regs(RegRoadBase + 16'(4 * first), data, acks);
      foreach (acks[i]) lul_log::check(acks[i], $sformatf("road byte %0d refused", i));
      env.view = new(road_table, env.view.enable);
    endtask

    // all 64 roads pass, every layer is hit at every crossing
    task automatic full_phase();
      lul_hit_t    hits   [Layers];
      int unsigned c      [bit [15:0]];
      byte unsigned data  [$];
      int          writes = 0;
      int          wide   = 0;
      bit          done   = 1'b0;
      longint      drop_sum;
      longint      layer_sum = 0;

      env.set_enable(1'b0);
      write_roads(Road + 1, Roads - Road - 1);
      env.write_reg(RegControl, 8'(1 << CtrlClear));
      env.align.clear_counts();
      env.set_enable(1'b1);
      env.sb.expect_words = 1'b0;

      same_hits(100, hits);
      fork
        begin
          full_traffic(env.crossing_ahead(4), 2 * env.orbit, hits);
          while (env.stimulus_pending()) env.wait_cycles(16);
          done = 1'b1;
        end
        while (!done) begin
          bit acks[$];
          wide = !wide;
          env.write_regs(RegRoadBase + 16'(4 * Road), '{8'd100, 8'h00, 8'(wide ? 2 : 1), 8'h01},
                         acks);
          writes++;
          foreach (acks[i])
            lul_log::check(acks[i], $sformatf("ROAD_%0d byte %0d refused under full traffic",
                                              Road, i));
        end
      join
      env.wait_cycles(6000);

      env.read_regs(RegRoadBase + 16'(4 * Road), 4, data);
      lul_log::check(data[0] == 8'd100 && data[2] == 8'(wide ? 2 : 1) && data[3] == 8'h01,
                     $sformatf("ROAD_%0d reads %02x %02x %02x %02x after the last write", Road,
                               data[0], data[1], data[2], data[3]));
      env.read_regs(RegDropBase, 16'h0170 - RegDropBase, data);
      for (int i = 0; i + 1 < data.size(); i += 2) c[RegDropBase+16'(i)] = {data[i+1], data[i]};
      drop_sum = longint'(c[RegLate]) + c[RegOrder] + c[RegOverflow] + c[RegDiscard] + c[RegFlush]
          + c[RegFifoEcc];
      for (int l = 0; l < Layers; l++) layer_sum += c[RegDropBase+16'(2*l)];
      lul_log::note($sformatf(
                    "full traffic, %0d road writes: LAPPED %0d, OVERFLOW %0d, DISCARD %0d, CANDIDATES %0d, CAND_OVERFLOW %0d",
                    writes, c[RegLapped], c[RegOverflow], c[RegDiscard], c[RegCandidates],
                    c[RegCandOverflow]));
      lul_log::check(c[RegLate] == 0 && c[RegOrder] == 0, $sformatf(
                     "full traffic: LATE %0d, ORDER %0d", c[RegLate], c[RegOrder]));
      if (c[RegOverflow] != 16'hFFFF)
        lul_log::check(layer_sum == drop_sum, $sformatf(
                       "full traffic: DROP_L add up to %0d, the reasons to %0d", layer_sum,
                       drop_sum));
      env.set_enable(1'b0);
      env.wait_cycles(2000);
    endtask

    task automatic body();
      lul_counters_t c;
      bring_up(8, 0, 1);
      for (int r = 0; r < Road; r++) env.write_road(r, 100, 0, 2, 1'b1);
      env.write_road(Road, 102, 0, 1, 1'b1);
      env.set_enable(1'b1);

      saturated_phase();
      env.final_checks(c);
      lul_log::check(c.lapped == 0 && c.cand_overflow == 0 && c.overflow == 0, $sformatf(
                     "at the throughput target: LAPPED %0d, CAND_OVERFLOW %0d, OVERFLOW %0d",
                     c.lapped, c.cand_overflow, c.overflow));
      full_phase();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // head_double_upset
  // ==========================================================================

  // The waiting head of layer 5 takes a single-bit error when its hit
  // arrives, which is corrected and written back in the next cycle. A second
  // bit of the same word is upset from 4 cycles before the close of its
  // crossing to 4 cycles after it. An upset while the hit still waits finds
  // a word with a single-bit error again, which is corrected in turn, so the
  // hit is never discarded and FIFO_ECC stays at zero. It is counted a
  // second time in FIFO_CORRECTED when it meets the hit, and the hit leaves
  // at the end of the cycle after the close of the ports, behind the entry
  // stage. Up to two cycles after the close either may happen. The sweep
  // runs on a road of 32 layers and on one of exactly MIN_HITS layers.
  class test_head_double_upset extends lul_review_test;
    localparam int Window    = 4;
    localparam int FirstBit  = 14;
    localparam int SecondBit = 9;

    int discarded = 0;
    int fewest    = 0;
    int most      = 0;

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic one_case(int layers, int offset);
      bit       [31:0] valid;
      lul_hit_t        hits  [Layers];
      int              crossing = env.crossing_ahead(6);
      int              first = env.sb.words.size();
      longint          at;
      longint          close;
      int              words;
      bit              lost;

      road_hits(road_a, first_layers(layers), valid, hits);
      at    = env.schedule_event(crossing, valid, hits);
      close = close_of(crossing);
      env.wait_until(at + 2);
      arm(0, FtFifoHead, FmNow, 0, 0, FirstBit);
      wait_applied(0, 4, "first head upset");
      disarm(0);
      env.wait_until(close + offset - 1);
      arm(0, FtFifoHead, FmNow, 0, 0, SecondBit);
      wait_applied(0, 4, "second head upset");
      disarm(0);
      env.drain(3000);

      words = 0;
      lost  = 1'b0;
      for (int i = first; i < env.sb.words.size(); i++)
        if (env.sb.words[i].crossing == CrossingWidth'(crossing)) begin
          words++;
          lost = env.sb.words[i].hit_count != CountWidth'(layers);
        end
      if (words == 0) lost = 1'b1;
      lul_log::check(!lost, $sformatf(
                     "%0d layers, second upset %0d cycles from the close: hit discarded",
                     layers, offset));
      lul_log::note($sformatf("%0d layers, second upset %0d cycles from the close: hit %s, %0d words",
                              layers, offset, lost ? "discarded" : "kept", words));

      // each upset that meets the waiting hit is corrected once
      fewest += (offset <= 1) ? 2 : 1;
      most   += (offset <= 3) ? 2 : 1;
      if (lost) begin
        discarded++;
        env.align.layer_total[FaultLayer]++;
        env.sb.note_loss(close, 1'b1);
      end
    endtask

    task automatic body();
      int unsigned ecc;
      int unsigned fixed;
      start_up(Window);
      for (int offset = -4; offset <= 4; offset++) one_case(32, offset);
      for (int offset = -4; offset <= 4; offset++) one_case(8, offset);
      one_road(road_b);
      env.read_counter(RegFifoEcc, ecc);
      env.read_counter(RegFifoCorrected, fixed);
      lul_log::note($sformatf("%0d hits discarded; FIFO_ECC %0d, FIFO_CORRECTED %0d of %0d to %0d",
                              discarded, ecc, fixed, fewest, most));
      env.expect_count("FIFO_ECC", discarded, discarded);
      env.expect_count("FIFO_CORRECTED", fewest, most);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // bunch_reset_mid_traffic
  // ==========================================================================

  // Bunch resets, out of phase and in phase by turns, each alone in random
  // traffic while the hits of a road wait under WINDOW = 4 and earlier
  // roads run in the engine. In the first cycle after each reset every layer
  // of another road presents a hit of crossing 0, and SDA falls for the
  // START of a read of FLUSH. Words, counters and loss flags are checked
  // against the model.
  class test_bunch_reset_traffic extends lul_review_test;
    localparam int Rounds = 6;

    function new(lul_env env);
      super.new(env);
    endfunction

    // the rest of a read of FLUSH whose START fell in the first cycle
    task automatic read_flush(output int unsigned value);
      bit       ack;
      bit [7:0] low;
      bit [7:0] high;
      env.i2c.lock.get();
      env.i2c.idle = 1'b0;
      env.i2c.finish_start();
      env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
      lul_log::check(ack, "START in the first cycle after a bunch reset not taken");
      env.i2c.write_byte(RegFlush[15:8], ack);
      env.i2c.write_byte(RegFlush[7:0], ack);
      env.i2c.start();
      env.i2c.write_byte({env.i2c.address, 1'b1}, ack);
      env.i2c.read_byte(1'b1, low);
      env.i2c.read_byte(1'b0, high);
      env.i2c.stop();
      env.i2c.lock.put();
      value = {high, low};
    endtask

    task automatic reset_round(int round, lul_track_gen tracks);
      bit          [31:0] valid;
      lul_hit_t           hits   [Layers];
      int                 road = round % 6;
      int                 crossing;
      longint             at;
      int unsigned        flush;
      bit                 in_phase = round % 2;

      // traffic in flight, its hits closed
      track_traffic(tracks, 4, 6, 12, 10);
      while (env.stimulus_pending()) env.wait_cycles(1);

      // a road buffered and the reset a crossing later
      if (in_phase) begin
        crossing = (env.orbit - 2) % env.orbit;
        at = env.cycle_of(env.orbit - 1, 1, 12);
      end else begin
        crossing = env.crossing_ahead(6);
        at = env.cycle_of(crossing) + 3;
      end
      road_hits(road, AllLayers, valid, hits);
      void'(env.schedule_event_at(crossing, valid, hits, at - 3));
      env.schedule_bunch_reset(at);

      // the first cycle after it, on both ports
      road_hits((road + 3) % 6, AllLayers, valid, hits);
      void'(env.schedule_event_at(0, valid, hits, at + 1));
      env.reset_end_cycle   = at;
      env.first_cycle_start = 1'b1;
      env.wait_until(at + 2);
      lul_log::check(!env.first_cycle_start, "testbench: START not driven after the bunch reset");
      read_flush(flush);
      lul_log::check(flush == env.sat(env.align.flush_total), $sformatf(
                     "round %0d (%s): FLUSH reads %0d, expected %0d", round,
                     in_phase ? "in phase" : "out of phase", flush, env.align.flush_total));
      lul_log::note($sformatf("round %0d: bunch reset %s at cycle %0d, FLUSH %0d", round,
                              in_phase ? "in phase" : "out of phase", at, flush));
    endtask

    task automatic body();
      lul_track_gen tracks = new($urandom());
      bring_up(8, 0, 4);
      random_roads(6);
      env.set_enable(1'b1);
      for (int round = 0; round < Rounds; round++) reset_round(round, tracks);
      track_traffic(tracks, 20, 6, 12, 10);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // Factory
  // ==========================================================================

  class lul_review_test_factory;
    static function lul_test create(string name, lul_env env);
      case (name)
        "lap_threshold": begin
          test_lap_threshold test = new(env);
          return test;
        end
        "bunch_reset_while_lapping": begin
          test_bunch_reset_lapping test = new(env);
          return test;
        end
        "upset_head_match": begin
          test_upset_head_match test = new(env);
          return test;
        end
        "config_upset_alarm": begin
          test_config_upset_alarm test = new(env);
          return test;
        end
        "road_write_during_writeout": begin
          test_road_write_writeout test = new(env);
          return test;
        end
        "refresh_collision": begin
          test_refresh_collision test = new(env);
          return test;
        end
        "gate_enable_upset": begin
          test_gate_enable_upset test = new(env);
          return test;
        end
        "upset_lane_register": begin
          test_upset_lane_register test = new(env);
          return test;
        end
        "config_upset_in_flight": begin
          test_config_upset_in_flight test = new(env);
          return test;
        end
        "tmr_gate_upset": begin
          test_tmr_gate_upset test = new(env);
          return test;
        end
        "orbit_change_flush": begin
          test_orbit_change_flush test = new(env);
          return test;
        end
        "single_flop_gates": begin
          test_single_flop_gates test = new(env);
          return test;
        end
        "road_write_under_traffic": begin
          test_road_write_traffic test = new(env);
          return test;
        end
        "head_double_upset": begin
          test_head_double_upset test = new(env);
          return test;
        end
        "bunch_reset_mid_traffic": begin
          test_bunch_reset_traffic test = new(env);
          return test;
        end
        default: return null;
      endcase
    endfunction
  endclass

endpackage
