// ============================================================================
// lul_tb_tests_pkg.sv : top-level tests of Lullaby-LSTM
// ============================================================================

package lul_tb_tests_pkg;

  import lul_pkg::*;
  import lul_model_pkg::*;
  import lul_tb_pkg::*;

  localparam bit [31:0] AllLayers = 32'hFFFF_FFFF;

  // ==========================================================================
  // Base test
  // ==========================================================================

  class lul_test;
    lul_env       env;
    byte unsigned weights           [ParamBytes];
    int           threshold;
    int           latency_limit;
    int           throughput_target;

    function new(lul_env env);
      this.env          = env;
      latency_limit     = (env.copies == 2) ? 416 : 672;
      throughput_target = (env.copies == 2) ? 300_000 : 150_000;
    endfunction

    virtual task body();
    endtask

    task automatic run();
      read_cases();
      env.start();
      env.apply_reset();
      body();
    endtask

    // ------------------------------------------------------------------------
    // Inputs from dv/tests/cases
    // ------------------------------------------------------------------------

    function void read_cases();
      string path;
      int    file;
      int    value;
      int    count = 0;

      if (!$value$plusargs("WEIGHTS=%s", path)) path = "dv/tests/cases/weights.hex";
      file = $fopen(path, "r");
      if (file == 0) lul_log::error($sformatf("cannot open %s", path));
      else begin
        while (count < ParamBytes && $fscanf(file, "%h", value) == 1) weights[count++] = 8'(value);
        $fclose(file);
        if (count != ParamBytes)
          lul_log::error($sformatf("%s holds %0d bytes, not %0d", path, count, ParamBytes));
      end

      threshold = ResetThreshold;
      if (!$value$plusargs("THRESHOLD_FILE=%s", path)) path = "dv/tests/cases/threshold.txt";
      file = $fopen(path, "r");
      if (file == 0) lul_log::error($sformatf("cannot open %s", path));
      else begin
        if ($fscanf(file, "%d", value) == 1) threshold = value;
        else lul_log::error($sformatf("no threshold in %s", path));
        $fclose(file);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Bring-up
    // ------------------------------------------------------------------------

    task automatic bring_up(int min_hits = 8, int min_ht = 0, int window = 1);
      env.check_identity();
      env.configure(threshold, min_hits, min_ht, window);
      env.sync_counter();
      env.install_params(weights);
    endtask

    // ------------------------------------------------------------------------
    // Stimulus
    // ------------------------------------------------------------------------

    // First and last straw of a road at a layer, empty when first > last
    function void road_straws(int road, int layer, output int first, output int last);
      lul_model road_table = env.view.road_table;
      int       center = road_table.road_base[road] * 16 + road_table.road_slope[road] * layer;
      int       width = road_table.road_half_width[road] * 16;
      first = -lul_track_gen::floor_div16(width - center);
      last  = lul_track_gen::floor_div16(center + width);
      if (first < 0) first = 0;
      if (last > 255) last = 255;
    endfunction

    function lul_hit_t random_hit(int straw, int ht_percent = 10);
      lul_hit_t hit = '0;
      hit.straw = StrawWidth'(straw);
      hit.drift = DriftWidth'($urandom_range(31));
      hit.tot   = TotWidth'($urandom_range(63));
      hit.ht    = $urandom_range(99) < ht_percent;
      return hit;
    endfunction

    // hits on the road at the given layers, where the road has a straw
    function void road_hits(int road, bit [31:0] layers, output bit [31:0] valid,
                            output lul_hit_t hits[Layers]);
      int first;
      int last;
      valid = '0;
      foreach (hits[l]) begin
        hits[l] = '0;
        if (!layers[l]) continue;
        road_straws(road, l, first, last);
        if (first > last) continue;
        hits[l]  = random_hit(int'($urandom_range(last, first)));
        valid[l] = 1'b1;
      end
    endfunction

    function bit [31:0] first_layers(int count);
      return (count >= 32) ? AllLayers : (32'h1 << count) - 1;
    endfunction

    // one crossing with a road's hits, some crossings ahead
    task automatic send_road(int road, int layers = 32, int ahead = 3, int phase = 0,
                             output longint at);
      bit [31:0] valid;
      lul_hit_t hits[Layers];
      road_hits(road, first_layers(layers), valid, hits);
      at = env.schedule_event(env.crossing_ahead(ahead), valid, hits, phase);
    endtask

    // ------------------------------------------------------------------------
    // Endings
    // ------------------------------------------------------------------------

    task automatic finish_checks();
      lul_counters_t c;
      env.drain();
      env.final_checks(c);
    endtask

    function real rate(longint words, longint cycles);
      if (cycles <= 0) return 0.0;
      return real'(words) * ClockHz / real'(cycles);
    endfunction

    // ------------------------------------------------------------------------
    // Traffic from the track generator
    // ------------------------------------------------------------------------

    task automatic random_roads(int count);
      for (int r = 0; r < count; r++) begin
        int base = int'($urandom_range(230, 20));
        int slope = int'($urandom_range(60)) - 30;
        int width = int'($urandom_range(3, 1));
        env.write_road(r, base, slope, width, 1'b1);
      end
    endtask

    // Events of random roads, each in a later crossing than the one before
    task automatic track_traffic(lul_track_gen tracks, int events, int roads, int credit,
                                 int max_gap = 40);
      // gaps of 4 crossings or more keep the layer buffers from filling while
      // the road builder works
      bit       [31:0] valid;
      lul_hit_t        hits       [Layers];
      lul_model        road_table;
      int              road;
      int              phase;
      longint          at = 0;
      for (int i = 0; i < events && !env.stop_traffic; i++) begin
        road_table = env.view.road_table;
        road       = int'($urandom_range(roads - 1));
        tracks.crossing(road_table.road_base[road], road_table.road_slope[road],
                        road_table.road_half_width[road], $urandom_range(1), 0, valid, hits);
        env.wait_credit(credit, env.candidates_of(valid, hits));
        if (env.stop_traffic) break;
        at    = 2 * int'($urandom_range(max_gap, 4)) + ((at > env.cycle + 8) ? at : env.cycle + 8);
        phase = int'($urandom_range(1));
        at    = env.schedule_event(env.crossing_at(at), valid, hits, phase);
        env.wait_cycles($urandom_range(2 * max_gap, 8));
      end
    endtask
  endclass

  // ==========================================================================
  // single_road
  // ==========================================================================

  // Register file and I2C checks at 100 kHz, the weights at 400 kHz, then
  // single roads on the fast path
  class test_single_road extends lul_test;
    function new(lul_env env);
      super.new(env);
      // the load over I2C is part of the test
      env.front_door = 1'b1;
    endfunction

    task automatic body();
      byte unsigned data    [$];
      byte unsigned value;
      bit           ack;
      bit           acks    [$];
      longint       at;
      int unsigned  refused;

      // identity and reset values, standard mode
      env.i2c.set_speed(100);
      env.check_identity();
      env.read_regs(RegId, 1, data);
      env.i2c.read_current(2, ack, data);
      lul_log::check(ack && data[0] == 8'h01 && data[1] == env.copies, $sformatf(
                     "read without pointer after ID gives 0x%02x 0x%02x", data[0], data[1]));
      env.read_regs(RegControl, 13, data);
      begin
        // verilog_format: off
        byte unsigned reset_values[13] = '{8'h00, 8'h00, 8'h00, 8'h00, 8'h80, 8'h08, 8'h00,
                                           8'h01, 8'hEC, 8'h0D, 8'h00, 8'h00, 8'hFF};
        // verilog_format: on
        foreach (reset_values[i])
        lul_log::check(data[i] == reset_values[i], $sformatf(
                       "register 0x%04x reads 0x%02x after reset, expected 0x%02x",
                       RegControl + i,
                       data[i],
                       reset_values[i]
                       ));
      end
      env.i2c.probe(7'h50 | 7'(I2cAddressSel ^ 1), ack);
      lul_log::check(!ack, "another target address was acknowledged");

      // refused writes
      env.write_reg(RegId, 8'h00, 1'b0);
      env.write_reg(RegDecisions, 8'h00, 1'b0);
      env.write_reg(RegOrbitLo, 8'd10);
      env.write_reg(RegOrbitHi, 8'd0, 1'b0);
      env.read_regs(RegOrbitLo, 2, data);
      lul_log::check(data[0] == 8'hEC && data[1] == 8'h0D, $sformatf(
                     "ORBIT reads 0x%02x%02x after a refused commit", data[1], data[0]));
      env.write_regs(RegControl, '{8'h01}, acks);
      begin
        byte unsigned control;
        env.read_reg(RegControl, control);
        lul_log::check(control == 8'h00, "ENABLE set while no bank was valid");
      end
      env.configure(threshold, 8, 0, 1);
      env.read_regs(RegThreshold, 4, data);
      lul_log::check(data[0] == 8'(threshold) && data[1] == 8 && data[2] == 0 && data[3] == 1,
                     "THRESHOLD..WINDOW do not read back");

      // unmapped addresses, and a refused byte that still moves the pointer
      env.i2c.set_speed(0);
      env.read_regs(16'h0003, 1, data);
      lul_log::check(data[0] == 8'h00, $sformatf("unmapped 0x0003 reads 0x%02x", data[0]));
      env.read_regs(16'h0011, 1, data);
      lul_log::check(data[0] == 8'h00, $sformatf("unmapped 0x0011 reads 0x%02x", data[0]));
      env.write_reg(16'h0011, 8'h55, 1'b0);
      env.write_regs(RegBank, '{8'hFF, 8'h5A}, acks);
      lul_log::check(acks[0] == 1'b0 && acks[1] == 1'b1,
                     "BANK write not refused or ALARM_MASK not taken");
      env.read_reg(RegAlarmMask, value);
      lul_log::check(value == 8'h5A, $sformatf(
                     "ALARM_MASK reads 0x%02x after the refused byte", value));
      env.set_alarm_mask(8'h00);

      // a road entry takes effect whole with its last byte
      env.write_regs(RegRoadBase + 16'(4 * 20), '{8'd33, 8'd7, 8'd2}, acks);
      env.read_regs(RegRoadBase + 16'(4 * 20), 4, data);
      lul_log::check(data[0] == 0 && data[1] == 0 && data[2] == 0 && data[3] == 0,
                     "ROAD_20 reads staged bytes before its commit");
      env.write_road(20, 33, 7, 2, 1'b1);
      env.read_regs(RegRoadBase + 16'(4 * 20), 4, data);
      lul_log::check(data[0] == 33 && data[1] == 7 && data[2] == 2 && data[3] == 1,
                     "ROAD_20 does not read back after its commit");
      env.write_road(20, 33, 7, 2, 1'b0);

      // a STOP or a START inside a byte abandons it
      cut_write(RegThreshold, 8'h11, 4, 1'b0);
      cut_write(RegThreshold, 8'h22, 5, 1'b1);
      env.read_reg(RegThreshold, value);
      lul_log::check(value == 8'(threshold), $sformatf(
                     "THRESHOLD reads 0x%02x after abandoned bytes", value));

      // weights in fast mode
      env.i2c.set_speed(400);
      env.load_params(weights, 464, 0, refused);
      lul_log::check(refused == 0, "PARAM writes refused at 400 kHz");
      env.i2c.set_speed(0);
      env.read_regs(RegParamBase, 8, data);
      foreach (data[i])
        lul_log::check(data[i] == weights[i], $sformatf(
                       "PARAM byte %0d reads 0x%02x, wrote 0x%02x", i, data[i], weights[i]));
      env.set_crc(env.image_crc(weights) ^ 16'h0001);
      env.reload(1'b0);
      env.set_crc(env.image_crc(weights));
      env.reload(1'b1);

      env.write_road(5, 60, 20, 2, 1'b1);
      env.write_road(9, 200, -24, 3, 1'b1);
      env.sync_counter();
      env.set_enable(1'b1);
      env.write_reg(RegWindow, 8'd2, 1'b0);
      env.write_reg(RegOrbitLo, 8'hEC);
      env.write_reg(RegOrbitHi, 8'h0D, 1'b0);

      // one full road, one short road, one below MIN_HITS
      send_road(5, 32, 3, 0, at);
      env.drain();
      send_road(9, 12, 5, 1, at);
      env.drain();
      send_road(9, 7, 5, 0, at);
      env.drain();
      lul_log::check(env.sb.words.size() == 2, $sformatf(
                     "%0d words, expected 2", env.sb.words.size()));
      finish_checks();

      // CLEAR zeroes every counter and reads back as zero
      begin
        lul_counters_t c;
        byte unsigned  control;
        env.write_reg(RegControl, 8'h05);
        env.read_reg(RegControl, control);
        lul_log::check(control == 8'h01, $sformatf("CONTROL reads 0x%02x after CLEAR", control));
        env.read_counters(c);
        lul_log::check(c.decisions == 0 && c.candidates == 0 && c.roads_done == 0,
                       "counters not zero after CLEAR");
      end
    endtask

    // A write whose data byte is cut after some bits by a STOP, or by a
    // repeated START that begins a write of MIN_HITS
    task automatic cut_write(bit [15:0] pointer, bit [7:0] value, int bits, bit restart);
      bit ack;
      env.i2c.lock.get();
      env.i2c.start();
      env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
      env.i2c.write_byte(pointer[15:8], ack);
      env.i2c.write_byte(pointer[7:0], ack);
      for (int i = 7; i > 7 - bits; i--) env.i2c.write_bit(value[i]);
      if (restart) begin
        env.i2c.start();
        env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
        lul_log::check(ack, "address after a START inside a byte not acknowledged");
        env.i2c.write_byte(RegMinHits[15:8], ack);
        env.i2c.write_byte(RegMinHits[7:0], ack);
        env.i2c.write_byte(8'd8, ack);
        lul_log::check(ack, "MIN_HITS write after a START inside a byte not acknowledged");
      end
      env.i2c.stop();
      env.i2c.lock.put();
    endtask
  endclass

  // ==========================================================================
  // i2c_min_timing
  // ==========================================================================

  // The shortest bus timing the target takes, and glitches it must ignore
  class test_i2c_min_timing extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic exchange(byte unsigned value);
      byte unsigned data [$];
      byte unsigned image[$];
      bit           acks [$];
      env.check_identity();
      env.write_reg(RegThreshold, value);
      env.read_regs(RegThreshold, 1, data);
      lul_log::check(data[0] == value, $sformatf(
                     "THRESHOLD reads 0x%02x, wrote 0x%02x", data[0], value));
      for (int a = 0; a < 16; a++) image.push_back(8'(weights[a] ^ value));
      env.write_regs(RegParamBase, image, acks);
      foreach (acks[i]) lul_log::check(acks[i], $sformatf("PARAM byte %0d refused", i));
      env.read_regs(RegParamBase, 16, data);
      foreach (image[i])
        lul_log::check(data[i] == image[i], $sformatf(
                       "PARAM byte %0d reads 0x%02x, wrote 0x%02x", i, data[i], image[i]));
    endtask

    task automatic body();
      // minimum phases with 16 cycles of data set-up, then with no data hold
      env.i2c.set_speed(0);
      env.i2c.data_delay = 16;
      exchange(8'h5A);
      env.i2c.data_delay = 0;
      exchange(8'hA5);

      // glitches: SCL in a low phase, SDA on the idle bus and in a high phase
      env.i2c.set_speed(0);
      env.i2c.high_cycles = 48;
      env.i2c.scl_glitch  = 3;
      exchange(8'h3C);
      env.i2c.idle_sda_pulse(3);
      env.i2c.idle_sda_pulse(12);
      exchange(8'hC3);
      env.i2c.sda_pulse = 12;
      exchange(8'h7E);
      env.i2c.set_speed(0);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // throughput
  // ==========================================================================

  class test_throughput extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      int                 period;
      int                 crossing;
      int                 first;
      longint             at;
      bit          [31:0] valid;
      lul_hit_t           hits     [Layers];
      int unsigned        overflow;
      real                offered;
      real                measured;
      int                 count;

      env.max_cycles = 1_500_000;
      bring_up(8, 0, 1);
      for (int r = 0; r < 4; r++) env.write_road(r, 40 + 50 * r, 4 * r - 6, 2, 1'b1);
      env.set_enable(1'b1);

      // fixed rate, one percent above the target
      period   = int'(ClockHz / 2.0 / (real'(throughput_target) * 1.01));
      offered  = ClockHz / 2.0 / real'(period);
      crossing = env.crossing_ahead(4);
      first    = env.sb.words.size();
      count    = 60;
      for (int i = 0; i < count; i++) begin
        road_hits(i % 4, AllLayers, valid, hits);
        at = env.schedule_event(crossing, valid, hits);
        env.wait_until(at);
        crossing = (crossing + period) % env.orbit;
      end
      env.drain();
      env.read_counter(RegCandOverflow, overflow);
      lul_log::check(overflow == 0, $sformatf(
                     "CAND_OVERFLOW %0d at %0.0f roads/s", overflow, offered));
      lul_log::check(env.sb.words.size() - first == count, $sformatf(
                     "%0d words at the fixed rate, expected %0d", env.sb.words.size() - first, count
                     ));
      measured = rate(count - 1, env.sb.word_cycle[first+count-1] - env.sb.word_cycle[first]);
      lul_log::note($sformatf(
                    "offered %0.0f roads/s, words left at %0.0f roads/s", offered, measured));

      // as fast as the pool takes them
      first = env.sb.words.size();
      count = 100;
      for (int i = 0; i < count; i++) begin
        env.wait_credit(14);
        road_hits(i % 4, AllLayers, valid, hits);
        at = env.schedule_event(env.crossing_ahead(2), valid, hits);
        env.wait_until(at + 40);
      end
      env.drain();
      if (env.sb.words.size() - first >= count) begin
        measured =
            rate(count - 41, env.sb.word_cycle[first+count-21] - env.sb.word_cycle[first+20]);
        $display("THROUGHPUT %0d", longint'(measured));
        lul_log::check(measured >= real'(throughput_target), $sformatf(
                       "%0.0f roads/s, below the target of %0d", measured, throughput_target));
      end else lul_log::error("throughput not measured, words missing");
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // latency
  // ==========================================================================

  class test_latency extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      longint at;
      int     worst = 0;
      int     index;
      int     latency;

      bring_up(8, 0, 1);
      env.write_road(17, 128, -8, 1, 1'b1);
      env.set_enable(1'b1);

      // hits in the first and in the second cycle of their crossing
      for (int phase = 0; phase < 2; phase++) begin
        index = env.sb.words.size();
        send_road(17, 32, 6, phase, at);
        env.drain();
        if (env.sb.words.size() != index + 1) begin
          lul_log::error("latency: no single word for the road");
          continue;
        end
        latency = int'(env.word_first_valid[index] - at);
        lul_log::note(
            $sformatf(
            "latency %0d cycles with the hits in cycle %0d of the crossing", latency, phase));
        if (latency > worst) worst = latency;
      end
      $display("LATENCY %0d", worst);
      lul_log::check(worst <= latency_limit, $sformatf(
                     "latency %0d cycles above the limit of %0d", worst, latency_limit));
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // random_traffic, random_init
  // ==========================================================================

  class test_random_traffic extends lul_test;
    int events;

    function new(lul_env env);
      super.new(env);
      events = 150;
    endfunction

    task automatic body();
      lul_track_gen tracks;
      int           min_hits = int'($urandom_range(10, 5));
      int           min_ht = int'($urandom_range(1));
      int           window = int'($urandom_range(4, 1));

      tracks = new($urandom());
      env.max_cycles = 3_000_000;
      env.ready_percent = 60;
      lul_log::note($sformatf("MIN_HITS %0d MIN_HT %0d WINDOW %0d", min_hits, min_ht, window));
      bring_up(min_hits, min_ht, window);
      random_roads(12);
      env.set_enable(1'b1);
      track_traffic(tracks, events, 12, 12);
      env.ready_percent = 20;
      track_traffic(tracks, events / 3, 12, 14, 8);
      env.ready_percent = 90;
      finish_checks();
    endtask
  endclass

  class test_random_init extends test_random_traffic;
    function new(lul_env env);
      super.new(env);
      events = 60;
    endfunction
  endclass

  // ==========================================================================
  // shared_hit
  // ==========================================================================

  class test_shared_hit extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      bit       [31:0] valid;
      lul_hit_t        hits  [Layers];
      int              first;
      int              last;
      int              straw;

      bring_up(8, 0, 1);
      env.write_road(0, 100, 0, 2, 1'b1);
      env.write_road(1, 100, 16, 2, 1'b1);
      env.write_road(2, 100, -16, 2, 1'b1);
      env.write_road(40, 100, 0, 2, 1'b1);
      env.set_enable(1'b1);

      for (int i = 0; i < 12; i++) begin
        valid = AllLayers;
        // layers 0..4 lie on all three roads, the rest alternate
        foreach (hits[l]) begin
          case ((l < 5) ? 0 : (l % 3))
            0:       straw = 100;
            1:       straw = 100 + l;
            default: straw = 100 - l;
          endcase
          if (straw < 0 || straw > 255) begin
            valid[l] = 1'b0;
            continue;
          end
          hits[l] = random_hit(straw);
        end
        if (i % 4 == 3) valid &= 32'h0000_FFFF;
        void'(env.schedule_event(env.crossing_ahead(int'($urandom_range(20, 4))), valid, hits));
        env.drain(2000);
      end
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // queue_overflow
  // ==========================================================================

  class test_queue_overflow extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      bit            [31:0] valid;
      lul_hit_t             hits     [Layers];
      int                   crossing;
      longint               at;
      byte unsigned         status;
      lul_counters_t        c;

      bring_up(8, 0, 1);
      for (int r = 0; r < 12; r++) env.write_road(r * 5, 80, 6, 2, 1'b1);
      env.set_enable(1'b1);
      env.overflow_allowed = 1'b1;
      env.ready_percent    = 70;

      // three events of twelve candidates each, two crossings apart
      crossing = env.crossing_ahead(4);
      for (int i = 0; i < 3; i++) begin
        road_hits(0, AllLayers, valid, hits);
        at = env.schedule_event(crossing, valid, hits);
        crossing = (crossing + 2) % env.orbit;
      end
      env.drain();

      env.read_reg(RegStatus, status);
      lul_log::check(status[StCandOverflow], "STATUS.CAND_OVERFLOW not set after the burst");
      lul_log::check(vif_alarm(), "alarm_o low with STATUS.CAND_OVERFLOW unmasked");
      env.set_alarm_mask(8'h40);
      env.wait_cycles(4);
      lul_log::check(!vif_alarm(), "alarm_o high with STATUS.CAND_OVERFLOW masked");
      env.set_alarm_mask(8'h00);

      // write one to clear
      env.write_reg(RegStatus, 8'h40);
      env.read_reg(RegStatus, status);
      lul_log::check(!status[StCandOverflow],
                     "STATUS.CAND_OVERFLOW still set after a write of one");
      lul_log::check(!vif_alarm(), "alarm_o high with STATUS clear");
      env.status_cleared[StCandOverflow] = 1'b1;

      // normal traffic afterwards
      for (int i = 0; i < 3; i++) begin
        send_road(0, 24, 5, 0, at);
        env.drain();
      end
      env.drain();
      env.read_counter(RegCandOverflow, c.cand_overflow);
      lul_log::check(c.cand_overflow > 0, "no candidate dropped by the burst");
      finish_checks();
    endtask

    function bit vif_alarm();
      return env.vif.alarm === 1'b1;
    endfunction
  endclass

  // ==========================================================================
  // saturation
  // ==========================================================================

  class test_saturation extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    // Units 0..3 drive c to the top, units 4..7 to the bottom
    function void extreme_image(output byte unsigned image[ParamBytes], input bit random);
      foreach (image[a]) image[a] = random ? ($urandom_range(1) ? 8'h7F : 8'h80) : 8'h00;
      if (random) return;
      for (int u = 0; u < Units; u++) begin
        for (int q = 0; q < Gates; q++) begin
          for (int k = 0; k < Inputs; k++) image[56*u+4*k+q] = (q == 2 && u >= 4) ? 8'h80 : 8'h7F;
          image[56*u+48+q] = (q == 2 && u >= 4) ? 8'h80 : 8'h7F;
        end
      end
      for (int j = 0; j < Units; j++) image[448+j] = (j % 2) ? 8'h80 : 8'h7F;
      image[456] = 8'h10;
    endfunction

    task automatic extreme_roads(int count);
      bit [31:0] valid;
      lul_hit_t hits[Layers];
      for (int i = 0; i < count; i++) begin
        road_hits(3, (i % 3 == 2) ? first_layers(20) : AllLayers, valid, hits);
        foreach (hits[l]) begin
          hits[l].drift = (i % 2) ? 5'd31 : 5'd0;
          hits[l].tot   = (i % 2) ? 6'd63 : 6'd0;
          hits[l].ht    = (i % 2) ? 1'b1 : (l % 2 == 1);
          if (i % 4 == 1) hits[l].tot = 6'(63 * (l % 2));
        end
        env.wait_credit(8);
        void'(env.schedule_event(env.crossing_ahead(4), valid, hits));
        env.wait_cycles(40);
      end
    endtask

    task automatic body();
      byte unsigned image[ParamBytes];

      env.check_identity();
      env.configure(threshold, 8, 0, 1);
      env.sync_counter();
      extreme_image(image, 1'b0);
      env.install_params(image);
      env.write_road(3, 128, 0, 3, 1'b1);
      env.set_enable(1'b1);
      extreme_roads(8);
      env.drain();

      // any extreme byte in any place
      extreme_image(image, 1'b1);
      env.install_params(image);
      extreme_roads(8);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // reload_mid_road
  // ==========================================================================

  class test_reload_mid_road extends lul_test;
    function new(lul_env env);
      super.new(env);
      // loads and reloads over I2C
      env.front_door = 1'b1;
    endfunction

    task automatic body();
      byte unsigned other                    [ParamBytes];
      lul_track_gen tracks = new($urandom());
      int           banks                    [         2];

      bring_up(8, 0, 1);
      random_roads(6);
      env.set_enable(1'b1);
      foreach (other[a]) other[a] = 8'($urandom_range(40)) - 8'd20;

      // load the second set while roads run, then switch under traffic
      fork
        track_traffic(tracks, 70, 6, 14, 12);
        begin
          int unsigned refused;
          env.wait_cycles(2000);
          env.load_params(other, 116, 20, refused);
          env.set_crc(env.image_crc(other));
          env.reload(1'b1);
        end
      join
      env.drain();

      // and back, with the former active bank possibly held
      fork
        track_traffic(tracks, 50, 6, 14, 12);
        begin
          int unsigned refused;
          env.wait_cycles(1500);
          env.load_params(weights, 116, 40, refused);
          env.set_crc(env.image_crc(weights));
          env.reload(1'b1);
        end
      join

      foreach (env.sb.words[i]) banks[env.sb.words[i].bank]++;
      lul_log::note($sformatf("words on bank 0: %0d, on bank 1: %0d", banks[0], banks[1]));
      lul_log::check(banks[0] > 0 && banks[1] > 0, "not both banks were used");
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // reset_mid_traffic
  // ==========================================================================

  class test_reset_mid_traffic extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      lul_track_gen tracks = new($urandom());
      byte unsigned data                     [$];
      bit           ack;
      lul_hit_t     late_hit;
      int unsigned  late;

      bring_up(8, 0, 1);
      random_roads(6);
      env.set_enable(1'b1);

      // cut traffic and a road write with a reset
      fork
        track_traffic(tracks, 1000, 6, 12, 10);
        begin
          env.wait_cycles(5000);
          env.write_road(7, 10, 20, 1, 1'b1);
        end
        begin
          env.wait_cycles(5000 + 2400);
          env.stop_traffic = 1'b1;
          env.i2c.abort    = 1'b1;
          env.apply_reset_with_first_cycle(3, late_hit_of(100));
        end
      join
      env.stop_traffic = 1'b0;
      env.i2c.abort    = 1'b0;
      env.i2c.idle     = 1'b0;

      // the START of the first cycle goes on as a read of THRESHOLD
      env.i2c.finish_start();
      env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
      lul_log::check(ack, "START in the first cycle after reset not taken");
      env.i2c.write_byte(8'h00, ack);
      env.i2c.write_byte(8'h08, ack);
      env.i2c.start();
      env.i2c.write_byte({env.i2c.address, 1'b1}, ack);
      begin
        bit [7:0] value;
        env.i2c.read_byte(1'b0, value);
        lul_log::check(value == 8'h80, $sformatf("THRESHOLD reads 0x%02x after reset", value));
      end
      env.i2c.stop();

      // nothing of the cut transfer or the old settings is left
      env.read_regs(RegRoadBase + 16'(4 * 7), 4, data);
      foreach (data[i])
        lul_log::check(data[i] == 0, $sformatf(
                       "ROAD_7 byte %0d reads 0x%02x after reset", i, data[i]));
      env.read_regs(RegControl, 13, data);
      lul_log::check(data[0] == 0 && data[2] == 0 && data[5] == 8 && data[7] == 1,
                     "CONTROL, BANK, MIN_HITS or WINDOW not at reset values");
      env.read_regs(RegParamBase, 8, data);
      foreach (data[i]) lul_log::check(data[i] == 0, "PARAM not zero after reset");
      env.read_counter(RegLate, late);
      lul_log::check(late == 1, $sformatf("LATE %0d, the hit of the first cycle was not taken", late
                     ));

      // and it runs again
      bring_up(8, 0, 1);
      random_roads(6);
      env.set_enable(1'b1);
      track_traffic(tracks, 25, 6, 12, 10);
      finish_checks();
    endtask

    function lul_hit_t late_hit_of(int crossing);
      lul_hit_t hit = random_hit(77);
      hit.crossing = CrossingWidth'(crossing);
      return hit;
    endfunction
  endclass

  // ==========================================================================
  // dr01_orbit_wrap
  // ==========================================================================

  class test_orbit_wrap extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    // roads at the given crossings in consecutive orbits
    task automatic around_wrap(int orbits, int crossings[$]);
      bit       [31:0] valid;
      lul_hit_t        hits           [Layers];
      longint          at;
      int              previous;
      int              phase;
      int              previous_phase;

      for (int k = 0; k < orbits; k++) begin
        foreach (crossings[i]) begin
          road_hits(int'($urandom_range(3)), first_layers(int'($urandom_range(32, 10))), valid,
                    hits);
          phase = int'($urandom_range(1));
          if (k == 0 && i == 0) at = env.cycle_of(crossings[i], phase);
          else at += 2 * env.align.distance(previous, crossings[i]) - previous_phase + phase;
          void'(env.schedule_event_at(crossings[i], valid, hits, at));
          previous       = crossings[i];
          previous_phase = phase;
        end
      end
      env.drain();
    endtask

    task automatic body();
      bit       [31:0] valid;
      lul_hit_t        hits             [Layers];
      longint          at;
      int              o = DefaultOrbit;
      int              crossings        [     $];

      env.max_cycles = 2_000_000;
      bring_up(8, 0, 3);
      for (int r = 0; r < 4; r++) env.write_road(r, 30 + 60 * r, 8 * r - 12, 2, 1'b1);
      env.set_enable(1'b1);
      crossings = '{o - 3, o - 1, 0, 1, 5, o / 2};
      around_wrap(2, crossings);

      // a short orbit
      o = 64;
      env.set_enable(1'b0);
      env.configure(threshold, 8, 0, 4);
      env.set_orbit(o);
      env.sync_counter();
      env.set_enable(1'b1);
      crossings = '{o - 1, 0};
      around_wrap(4, crossings);
      crossings = '{o - 3, 1, 5};
      around_wrap(4, crossings);

      // an in-phase bunch reset while a road of the last crossings is buffered
      road_hits(1, AllLayers, valid, hits);
      at = env.schedule_event(o - 2, valid, hits);
      env.schedule_bunch_reset(at + 3);
      env.drain();
      crossings = '{o - 1, 0};
      around_wrap(2, crossings);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // dr02_closing_hit
  // ==========================================================================

  class test_closing_hit extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    // a road of 20 layers and one more hit at the close of its crossing or
    // just before it
    task automatic closing(int window, bit at_close);
      bit       [31:0] valid;
      lul_hit_t        hits                              [Layers];
      int              crossing = env.crossing_ahead(10);
      longint          at;
      road_hits(2, first_layers(20), valid, hits);
      void'(env.schedule_event(crossing, valid, hits));
      road_hits(2, AllLayers, valid, hits);
      hits[25].crossing = CrossingWidth'(crossing);
      if (at_close) at = env.cycle_of((crossing + window) % env.orbit, 0);
      else at = env.cycle_of((crossing + window - 1) % env.orbit, 1);
      env.schedule_hit(25, at, hits[25]);
      env.drain(2000);

      // the layer goes on after it
      road_hits(2, AllLayers, valid, hits);
      void'(env.schedule_event(env.crossing_ahead(3), valid, hits));
      env.drain(2000);
    endtask

    task automatic body();
      int unsigned late;
      bring_up(8, 0, 1);
      env.write_road(2, 90, 10, 2, 1'b1);
      for (int w = 0; w < 2; w++) begin
        int window = (w == 0) ? 1 : 7;
        env.set_enable(1'b0);
        env.configure(threshold, 8, 0, window);
        env.set_enable(1'b1);
        closing(window, 1'b1);
        closing(window, 1'b0);
        closing(window, 1'b1);
      end
      env.read_counter(RegLate, late);
      lul_log::check(late == 4, $sformatf("LATE %0d, expected 4", late));
      finish_checks();
    endtask

  endclass

  // ==========================================================================
  // dr04_param_double
  // ==========================================================================

  class test_param_double extends lul_test;
    function new(lul_env env);
      super.new(env);
      // reloads over I2C after the double error
      env.front_door = 1'b1;
    endfunction

    task automatic body();
      lul_track_gen tracks = new($urandom());
      int           first;

      bring_up(8, 0, 1);
      random_roads(4);
      env.set_enable(1'b1);
      track_traffic(tracks, 6, 4, 12, 20);
      env.drain();

      // two bits of word 0 of the active bank
      env.param_error_mode = 1'b1;
      env.inject(env.active_bank, 0, (72'h1 << 3) | (72'h1 << 40));
      env.expect_count("SCRUB_DOUBLE", 1, 16'hFFFF);
      first = env.sb.words.size();
      track_traffic(tracks, 30, 4, 10, 20);
      env.drain();
      lul_log::check(env.sb.words.size() - first >= 17, $sformatf(
                     "only %0d roads ran on the broken word", env.sb.words.size() - first));
      env.param_double_min = 17;

      // a clean bank, normal scores again
      env.param_error_mode = 1'b0;
      env.install_params(weights);
      track_traffic(tracks, 10, 4, 12, 20);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // dr05_mixed_lengths
  // ==========================================================================

  class test_mixed_lengths extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    // Events eight crossings apart, each with four candidates of 32 or 20
    // layers. Six events at most, so the layer buffers cannot fill even if
    // the road builder takes none of them in time.
    task automatic burst(int events);
      bit       [31:0] valid;
      lul_hit_t        hits                             [Layers];
      int              crossing = env.crossing_ahead(4);
      longint          at;
      for (int i = 0; i < events; i++) begin
        if (i % 2 == 0) road_hits(0, AllLayers, valid, hits);
        else road_hits(2, first_layers(20), valid, hits);
        at = env.schedule_event(crossing, valid, hits);
        crossing = (crossing + 8) % env.orbit;
      end
      env.wait_until(at);
    endtask

    task automatic body();
      lul_counters_t c;
      bring_up(8, 0, 1);
      for (int r = 0; r < 8; r += 4) begin
        env.write_road(r, 50, 12, 2, 1'b1);
        env.write_road(r + 1, 50, 12, 2, 1'b1);
        env.write_road(r + 2, 180, -10, 1, 1'b1);
        env.write_road(r + 3, 180, -10, 1, 1'b1);
      end
      env.set_enable(1'b1);
      env.ready_percent = 50;

      // the pool filled exactly, three times
      for (int k = 0; k < 3; k++) begin
        burst(4);
        env.drain();
      end
      env.read_counter(RegCandOverflow, c.cand_overflow);
      lul_log::check(c.cand_overflow == 0, $sformatf(
                     "CAND_OVERFLOW %0d with 16 candidates", c.cand_overflow));
      lul_log::check(env.sb.words.size() == 48, $sformatf(
                     "%0d words for 48 candidates", env.sb.words.size()));

      // and over its size
      env.overflow_allowed = 1'b1;
      burst(6);
      env.drain();
      burst(4);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // dr06_port_max
  // ==========================================================================

  class test_port_max extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      bit            [31:0] valid;
      lul_hit_t             hits                   [Layers];
      lul_hit_t             fixed                  [Layers];
      bit            [31:0] layers = 32'h000F_0F0F;
      int                   crossings = 300;
      int                   crossing;
      longint               at;
      lul_counters_t        c;
      int                   used;
      int                   words;
      int                   lost;

      bring_up(12, 0, 7);
      env.write_road(6, 120, 3, 2, 1'b1);
      env.set_enable(1'b1);
      env.overflow_allowed = 1'b1;
      env.align_exact      = 1'b0;
      env.ready_percent    = 80;

      // the same hits on 12 layers in every crossing
      road_hits(6, layers, valid, fixed);
      lul_log::check($countones(valid) == 12, "port_max: the road misses a layer");
      send_every_crossing(fixed, valid, crossings);
      env.drain();
      env.final_checks(c);

      // each word or dropped candidate took one hit of every layer, each
      // dropped hit spoiled at most one event
      words = env.sb.words.size();
      used  = words + int'(c.cand_overflow);
      lost  = env.sb.missing(1'b0);
      foreach (c.drop[l]) begin
        if (!valid[l])
          lul_log::check(c.drop[l] == 0, $sformatf("DROP_L[%0d] %0d on a quiet layer", l, c.drop[l]
                         ));
        else
          lul_log::check(
              crossings - int'(c.drop[l]) >= used, $sformatf(
              "layer %0d: %0d hits, %0d dropped, %0d events used", l, crossings, c.drop[l], used));
      end
      lul_log::check(
          lost >= int'(c.cand_overflow) &&
                     lost <= int'(c.cand_overflow) + int'(c.late + c.order + c.overflow +
                                                          c.discard + c.flush),
          $sformatf(
          "%0d events without a word, CAND_OVERFLOW %0d, hits dropped %0d",
          lost,
          c.cand_overflow,
          c.late + c.order + c.overflow + c.discard
          ));
      lul_log::note($sformatf(
                    "%0d crossings: %0d words, %0d candidates dropped, %0d hits dropped",
                    crossings,
                    words,
                    c.cand_overflow,
                    c.late + c.order + c.overflow + c.discard
                    ));

      // Below MIN_HITS no event reaches the road builder, so the aligner
      // must close every crossing in time and drop nothing
      env.set_enable(1'b0);
      env.configure(threshold, 13, 0, 7);
      env.set_enable(1'b1);
      send_every_crossing(fixed, valid, crossings);
      env.drain();
      begin
        lul_counters_t after;
        env.read_counters(after);
        foreach (after.drop[l])
        lul_log::check(
            after.drop[l] == c.drop[l], $sformatf(
            "DROP_L[%0d] went from %0d to %0d below MIN_HITS", l, c.drop[l], after.drop[l]));
        lul_log::check(env.sb.words.size() == words, "words below MIN_HITS");
      end
    endtask

    task automatic send_every_crossing(lul_hit_t fixed[Layers], bit [31:0] valid, int crossings);
      lul_hit_t hit;
      int       crossing = env.crossing_ahead(4);
      longint   at = env.cycle_of(crossing);
      for (int i = 0; i < crossings; i++) begin
        foreach (fixed[l]) begin
          if (!valid[l]) continue;
          hit          = fixed[l];
          hit.crossing = CrossingWidth'((crossing + i) % env.orbit);
          env.schedule_hit(l, at + 2 * i, hit);
        end
      end
    endtask
  endclass

  // ==========================================================================
  // dr07_retune
  // ==========================================================================

  class test_retune extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      lul_track_gen tracks = new($urandom());

      bring_up(8, 0, 2);
      random_roads(6);
      env.set_enable(1'b1);
      env.ready_percent = 70;
      fork
        track_traffic(tracks, 120, 6, 12, 16);
        begin
          for (int k = 0; k < 6; k++) begin
            env.wait_cycles(2500);
            case (k % 3)
              0:
              env.write_road(2, int'($urandom_range(230, 20)), int'($urandom_range(60)) - 30,
                             int'($urandom_range(3, 1)), 1'b1, 1'b1);
              1:
              env.write_road(4, env.view.road_table.road_base[4], env.view.road_table.road_slope[4],
                             env.view.road_table.road_half_width[4],
                             !env.view.road_table.road_enable[4], 1'b1);
              default: begin
                env.set_enable(1'b0, 1'b1);
                env.wait_cycles(1500);
                env.set_enable(1'b1, 1'b1);
              end
            endcase
          end
        end
      join
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // bunch_reset_out_of_phase
  // ==========================================================================

  class test_bunch_reset extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      bit       [31:0] valid;
      lul_hit_t        hits     [Layers];
      int              crossing;
      longint          at;
      longint          reset_at;
      int              index;
      int              latency;

      bring_up(8, 0, 1);
      env.write_road(11, 70, 5, 2, 1'b1);
      env.set_enable(1'b1);
      send_road(11, 32, 5, 0, at);
      env.drain();

      for (int w = 0; w < 2; w++) begin
        int window = (w == 0) ? 1 : 4;
        env.set_enable(1'b0);
        env.configure(threshold, 8, 0, window);
        env.set_enable(1'b1);

        // hits of one or three crossings buffered, then the reset
        crossing = env.crossing_ahead(20);
        for (int k = 0; k < ((window == 1) ? 1 : 3); k++) begin
          road_hits(11, AllLayers, valid, hits);
          at = env.schedule_event((crossing + k) % env.orbit, valid, hits);
        end
        reset_at = env.cycle_of((crossing + ((window == 1) ? 0 : 2)) % env.orbit, 1);
        env.schedule_bunch_reset(reset_at);

        // a road at crossing 0, right after it
        road_hits(11, AllLayers, valid, hits);
        foreach (hits[l]) begin
          hits[l].crossing = '0;
          env.schedule_hit(l, reset_at + 1, hits[l]);
        end
        index = env.sb.words.size();
        env.drain();
        if (env.sb.words.size() != index + 1) lul_log::error("no single word after the reset");
        else if (window == 1) begin
          latency = int'(env.word_first_valid[index] - (reset_at + 1));
          lul_log::note($sformatf("latency %0d cycles after the bunch reset", latency));
          lul_log::check(latency <= latency_limit, $sformatf(
                         "latency %0d after the bunch reset, limit %0d", latency, latency_limit));
        end
      end
      lul_log::check(env.align.flush_total == 32 + 96, $sformatf(
                     "testbench: %0d hits flushed in the model", env.align.flush_total));
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // bank_overwrite_after_check
  // ==========================================================================

  class test_bank_overwrite extends lul_test;
    function new(lul_env env);
      super.new(env);
      // loads, checks and bank switches over I2C
      env.front_door = 1'b1;
    endfunction

    task automatic body();
      byte unsigned garbage [ParamBytes];
      byte unsigned other   [ParamBytes];
      byte unsigned bank;
      byte unsigned status;
      byte unsigned data    [         $];
      bit           acks    [         $];
      int unsigned  refused;
      longint       at;
      int           held;

      foreach (garbage[a]) garbage[a] = 8'($urandom());
      foreach (other[a]) other[a] = 8'($urandom_range(30)) - 8'd15;
      bring_up(8, 0, 1);
      random_roads(4);
      env.set_enable(1'b1);

      // straight after the check, before any road
      env.load_params(garbage, 116, 0, refused);
      lul_log::note($sformatf("%0d writes refused after the check", refused));
      for (int i = 0; i < 4; i++) begin
        send_road(i, 32, 3, 0, at);
        env.drain(2000);
      end

      // Roads on bank 1 finish but cannot leave while the port is stalled,
      // so they keep holding bank 1 across the switch to bank 0
      env.load_params(other, 116, 0, refused);
      lul_log::check(refused == 0, "writes to an idle shadow bank refused");
      env.set_crc(env.image_crc(other));
      env.ready_percent = 0;
      for (int i = 0; i < 8; i++) begin
        send_road(i % 4, 32, 3, 0, at);
        env.wait_cycles(60);
      end
      env.wait_cycles(4000);
      env.reload(1'b1);
      env.read_reg(RegBank, bank);
      lul_log::check(bank == 8'h0A, $sformatf("BANK 0x%02x after the switch, expected 0x0a", bank));

      // the held bank refuses writes and a reload
      for (int a = 0; a < 16; a++) data.push_back(garbage[a]);
      env.write_regs(RegParamBase, data, acks);
      held = 0;
      foreach (acks[i]) held += int'(!acks[i]);
      lul_log::check(held == 16, $sformatf("%0d of 16 writes to the held bank refused", held));
      env.write_refused_seen = env.write_refused_seen || held > 0;
      env.read_reg(RegStatus, status);
      lul_log::check(status[StWriteRefused], "STATUS.WRITE_REFUSED not set");
      env.reload(1'b0);

      // released, the roads score with the first set and the bank takes writes
      env.ready_percent = 100;
      env.drain();
      env.read_reg(RegBank, bank);
      lul_log::check(bank == 8'h02, $sformatf("BANK 0x%02x once the roads left, expected 0x02", bank
                     ));
      env.load_params(garbage, 116, 0, refused);
      lul_log::check(refused == 0, $sformatf("%0d writes refused to a free shadow bank", refused));
      for (int i = 0; i < 4; i++) begin
        send_road(i, 32, 3, 0, at);
        env.drain(2000);
      end
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // reset_sync_upset
  // ==========================================================================

  class test_reset_sync_upset extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      lul_track_gen tracks = new($urandom());
      byte unsigned data[$];

      bring_up(8, 0, 1);
      random_roads(6);
      env.configure(8'h90, 8, 0, 1);
      env.set_enable(1'b1);
      fork
        track_traffic(tracks, 60, 6, 12, 10);
        begin
          for (int k = 0; k < 6; k++) begin
            env.wait_cycles(1500);
            env.upset(k / 2, k % 2);
          end
        end
      join
      env.read_regs(RegControl, 13, data);
      lul_log::check(data[0] == 8'h01 && data[4] == 8'h90 && data[7] == 8'h01,
                     "settings lost after the synchronizer upsets");
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // accuracy
  // ==========================================================================

  class test_accuracy extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      string           roads_path;
      string           scores_path;
      int              file;
      int              token;
      int              index = 0;
      int              crossing;
      int              present;
      bit       [31:0] valid;
      lul_hit_t        hits            [Layers];
      int              road_of_crossing[int]    [$];
      longint          at;

      if (!$value$plusargs("ROADS=%s", roads_path)) begin
        lul_log::error("accuracy: +ROADS=<file> missing");
        return;
      end
      if (!$value$plusargs("SCORES=%s", scores_path)) scores_path = "scores.txt";
      env.max_cycles = 64'h7FFF_FFFF_FFFF;

      bring_up(1, 0, 1);
      env.write_road(0, 100, 0, 0, 1'b1);
      env.set_enable(1'b1);

      file = $fopen(roads_path, "r");
      if (file == 0) begin
        lul_log::error($sformatf("cannot open %s", roads_path));
        return;
      end
      crossing = env.crossing_ahead(4);
      while (!$feof(
          file
      )) begin
        present = 0;
        valid   = '0;
        for (int l = 0; l < Layers; l++) begin
          if ($fscanf(file, "%h", token) != 1) break;
          present++;
          hits[l]       = '0;
          hits[l].straw = 8'd100;
          hits[l].drift = DriftWidth'(token);
          hits[l].tot   = TotWidth'(token >> 5);
          hits[l].ht    = token[11];
          valid[l]      = token[15];
        end
        if (present == 0) break;
        if (present != Layers) begin
          lul_log::error($sformatf("accuracy: road %0d has %0d tokens", index, present));
          break;
        end
        if (valid == '0) lul_log::error($sformatf("accuracy: road %0d has no layer", index));
        env.wait_credit(12);
        crossing = env.crossing_ahead(3);
        road_of_crossing[crossing].push_back(index);
        at = env.schedule_event(crossing, valid, hits);
        env.wait_cycles(4);
        index++;
      end
      $fclose(file);
      env.drain();

      // scores by the index of the road
      file = $fopen(scores_path, "w");
      foreach (env.sb.words[i]) begin
        int c = int'(env.sb.words[i].crossing);
        if (!road_of_crossing.exists(c) || road_of_crossing[c].size() == 0) continue;
        $fdisplay(file, "%0d %0d %0d", road_of_crossing[c].pop_front(), env.sb.words[i].score,
                  env.sb.words[i].decision);
      end
      $fclose(file);
      lul_log::note($sformatf(
                    "%0d roads, %0d scores written to %s", index, env.sb.words.size(), scores_path
                    ));
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // Test names
  // ==========================================================================

  class lul_test_factory;
    static function lul_test create(string name, lul_env env);
      test_single_road       single_road;
      test_i2c_min_timing    i2c_min_timing;
      test_throughput        throughput;
      test_latency           latency;
      test_random_traffic    random_traffic;
      test_random_init       random_init;
      test_shared_hit        shared_hit;
      test_queue_overflow    queue_overflow;
      test_saturation        saturation;
      test_reload_mid_road   reload_mid_road;
      test_reset_mid_traffic reset_mid_traffic;
      test_orbit_wrap        orbit_wrap;
      test_closing_hit       closing_hit;
      test_param_double      param_double;
      test_mixed_lengths     mixed_lengths;
      test_port_max          port_max;
      test_retune            retune;
      test_bunch_reset       bunch_reset;
      test_bank_overwrite    bank_overwrite;
      test_reset_sync_upset  reset_sync_upset;
      test_accuracy          accuracy;

      case (name)
        "single_road": begin
          single_road = new(env);
          return single_road;
        end
        "i2c_min_timing": begin
          i2c_min_timing = new(env);
          return i2c_min_timing;
        end
        "throughput": begin
          throughput = new(env);
          return throughput;
        end
        "latency": begin
          latency = new(env);
          return latency;
        end
        "random_traffic": begin
          random_traffic = new(env);
          return random_traffic;
        end
        "random_init": begin
          random_init = new(env);
          return random_init;
        end
        "shared_hit": begin
          shared_hit = new(env);
          return shared_hit;
        end
        "queue_overflow": begin
          queue_overflow = new(env);
          return queue_overflow;
        end
        "saturation": begin
          saturation = new(env);
          return saturation;
        end
        "reload_mid_road": begin
          reload_mid_road = new(env);
          return reload_mid_road;
        end
        "reset_mid_traffic": begin
          reset_mid_traffic = new(env);
          return reset_mid_traffic;
        end
        "dr01_orbit_wrap": begin
          orbit_wrap = new(env);
          return orbit_wrap;
        end
        "dr02_closing_hit": begin
          closing_hit = new(env);
          return closing_hit;
        end
        "dr04_param_double": begin
          param_double = new(env);
          return param_double;
        end
        "dr05_mixed_lengths": begin
          mixed_lengths = new(env);
          return mixed_lengths;
        end
        "dr06_port_max": begin
          port_max = new(env);
          return port_max;
        end
        "dr07_retune": begin
          retune = new(env);
          return retune;
        end
        "bunch_reset_out_of_phase": begin
          bunch_reset = new(env);
          return bunch_reset;
        end
        "bank_overwrite_after_check": begin
          bank_overwrite = new(env);
          return bank_overwrite;
        end
        "reset_sync_upset": begin
          reset_sync_upset = new(env);
          return reset_sync_upset;
        end
        "accuracy": begin
          accuracy = new(env);
          return accuracy;
        end
        default: return null;
      endcase
    endfunction
  endclass

endpackage
