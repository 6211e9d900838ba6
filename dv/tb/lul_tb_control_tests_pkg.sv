// ============================================================================
// lul_tb_control_tests_pkg.sv : slow-control and register tests
// ============================================================================

package lul_tb_control_tests_pkg;
  import lul_pkg::*;
  import lul_model_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;

  // ==========================================================================
  // Register map as the interface specification gives it
  // ==========================================================================

  typedef enum int {
    AccessRo,
    AccessRw,
    AccessW1c,
    AccessCounter,
    AccessNone
  } lul_access_e;

  typedef struct {
    string       name;
    lul_access_e access;
    bit   [7:0]  reset;
    bit   [7:0]  used;   // bits that can read as one
    int          low;    // values a write may carry
    int          high;
  } lul_reg_entry_t;

  // verilog_format: off
  localparam bit [15:0] RegCounterBase  = 16'h0100;
  localparam int        NamedCounters   = 24;
  localparam int        AllCounters     = Layers + NamedCounters;
  localparam bit [15:0] RegCounterEnd   = RegCounterBase + 16'(2 * AllCounters);
  localparam bit [15:0] RegRoadEnd      = 16'h0500;
  localparam bit [15:0] RegParamEnd     = 16'h0800 + 16'(ParamBytes);
  localparam bit [6:0]  I2cAddressBase  = 7'h50;
  // verilog_format: on

  // values of the software header, from the DPI-C file beside this one
  import "DPI-C" function int lul_regs_found();
  import "DPI-C" function int lul_regs_value(input string name, output longint value);
  import "DPI-C" function longint lul_regs_drop_l(input int layer);
  import "DPI-C" function longint lul_regs_road(input int road, input int index);
  import "DPI-C" function longint lul_regs_param(input int address);

  function automatic void counter_names(output string names[$]);
    names = '{
        "LATE",
        "ORDER",
        "OVERFLOW",
        "DISCARD",
        "FLUSH",
        "FIFO_ECC",
        "FIFO_CORRECTED",
        "LAPPED",
        "CANDIDATES",
        "CAND_OVERFLOW",
        "EVENT_PARITY",
        "ROADS_DONE",
        "ROADS_ABORTED",
        "MISMATCH",
        "PARAM_DOUBLE",
        "PARAM_SINGLE",
        "INPUT_ERROR",
        "DECISIONS",
        "CORRECTED_FIRST",
        "CORRECTED_SECOND",
        "DOUBLE_FAULT",
        "SCRUB_CORRECTED",
        "SCRUB_DOUBLE",
        "CONFIG_PARITY"
    };
  endfunction

  // address of a named counter's low byte, or of DROP_L when layer >= 0
  function automatic bit [15:0] counter_address(string name, int layer = -1);
    string names[$];
    if (layer >= 0) return RegCounterBase + 16'(2 * layer);
    counter_names(names);
    foreach (names[i]) if (names[i] == name) return RegCounterBase + 16'(2 * (Layers + i));
    lul_log::error($sformatf("testbench: no counter %s", name));
    return 16'hFFFF;
  endfunction

  function automatic lul_reg_entry_t reg_entry(bit [15:0] address, int copies);
    lul_reg_entry_t e;
    string          names[$];
    e = '{name: "", access: AccessNone, reset: 8'h00, used: 8'h00, low: 0, high: -1};
    case (address)
      16'h0000: e = '{"ID", AccessRo, 8'h4C, 8'hFF, 0, -1};
      16'h0001: e = '{"VERSION", AccessRo, 8'h01, 8'hFF, 0, -1};
      16'h0002: e = '{"BUILD", AccessRo, 8'(copies), 8'hFF, 0, -1};
      16'h0004: e = '{"CONTROL", AccessRw, 8'h00, 8'h01, 0, 255};
      16'h0005: e = '{"STATUS", AccessW1c, 8'h00, 8'hFF, 0, 255};
      16'h0006: e = '{"BANK", AccessRo, 8'h00, 8'h0F, 0, -1};
      16'h0007: e = '{"ALARM_MASK", AccessRw, 8'h00, 8'hFF, 0, 255};
      16'h0008: e = '{"THRESHOLD", AccessRw, 8'h80, 8'hFF, 0, 255};
      16'h0009: e = '{"MIN_HITS", AccessRw, 8'd8, 8'h3F, 1, 32};
      16'h000A: e = '{"MIN_HT", AccessRw, 8'd0, 8'h3F, 0, 32};
      16'h000B: e = '{"WINDOW", AccessRw, 8'd1, 8'h07, 1, 7};
      16'h000C: e = '{"ORBIT_LO", AccessRw, 8'hEC, 8'hFF, 0, 255};
      16'h000D: e = '{"ORBIT_HI", AccessRw, 8'h0D, 8'h0F, 0, 15};
      16'h000E: e = '{"CRC_LO", AccessRw, 8'h00, 8'hFF, 0, 255};
      16'h000F: e = '{"CRC_HI", AccessRw, 8'h00, 8'hFF, 0, 255};
      16'h0010: e = '{"SCRUB", AccessRw, 8'd255, 8'hFF, 0, 255};
      default: begin
        if (address >= RegCounterBase && address < RegCounterEnd) begin
          int index = int'(address - RegCounterBase) / 2;
          counter_names(names);
          e = '{"", AccessCounter, 8'h00, 8'hFF, 0, -1};
          e.name = (index < Layers) ? $sformatf("DROP_L%0d", index) : names[index-Layers];
          if (address[0]) e.name = {e.name, " high byte"};
        end else if (address >= RegRoadBase && address < RegRoadEnd) begin
          bit [7:0] used[4] = '{8'hFF, 8'hFF, 8'h0F, 8'h01};
          e = '{"", AccessRw, 8'h00, used[address[1:0]], 0, 255};
          e.name = $sformatf("ROAD_%0d byte %0d", (address - RegRoadBase) / 4, address[1:0]);
        end else if (address >= RegParamBase && address < RegParamEnd) begin
          e = '{"", AccessRw, 8'h00, 8'hFF, 0, 255};
          e.name = $sformatf("PARAM byte %0d", address - RegParamBase);
        end else e.name = $sformatf("unmapped 0x%04x", address);
      end
    endcase
    return e;
  endfunction

  // ==========================================================================
  // Base of the slow-control tests
  // ==========================================================================

  class lul_control_test extends lul_test;
    function new(lul_env env);
      super.new(env);
      env.max_cycles = 40_000_000;
      // slow-control tests load over I2C
      env.front_door = 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Register access with expected answers
    // ------------------------------------------------------------------------

    task automatic write_expect(bit [15:0] address, byte unsigned data[$], bit expected[$],
                                string what);
      bit acks[$];
      env.write_regs(address, data, acks);
      foreach (expected[i])
        lul_log::check(
            i < acks.size() && acks[i] == expected[i], $sformatf(
            "%s: byte %0d to 0x%04x (%s) answered %s, expected %s",
            what,
            i,
            address + 16'(i),
            reg_entry(
                address + 16'(i), env.copies
            ).name,
            (i < acks.size() && acks[i]) ? "ACK" : "NACK",
            expected[i] ? "ACK" : "NACK"
            ));
    endtask

    task automatic write_one(bit [15:0] address, byte unsigned value, bit expected, string what);
      write_expect(address, '{value}, '{expected}, what);
    endtask

    task automatic read_expect(bit [15:0] address, byte unsigned expected[$], string what);
      byte unsigned data[$];
      env.read_regs(address, expected.size(), data);
      foreach (expected[i])
        lul_log::check(data[i] == expected[i], $sformatf(
                       "%s: 0x%04x (%s) reads 0x%02x, expected 0x%02x",
                       what,
                       address + 16'(i),
                       reg_entry(
                           address + 16'(i), env.copies
                       ).name,
                       data[i],
                       expected[i]
                       ));
    endtask

    task automatic read_one(bit [15:0] address, byte unsigned expected, string what);
      read_expect(address, '{expected}, what);
    endtask

    // every counter in one read, low byte before high byte
    task automatic read_all_counters(output int unsigned values[AllCounters]);
      byte unsigned data[$];
      env.read_regs(RegCounterBase, 2 * AllCounters, data);
      foreach (values[i]) values[i] = {data[2*i+1], data[2*i]};
    endtask

    // A counter read by hand, with the cycle at which its low byte starts
    // to be clocked out
    task automatic timed_counter(bit [15:0] address, output int unsigned value, output longint at);
      bit       ack;
      bit [7:0] low;
      bit [7:0] high;
      env.i2c.lock.get();
      env.i2c.start();
      env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
      env.i2c.write_byte(address[15:8], ack);
      env.i2c.write_byte(address[7:0], ack);
      env.i2c.start();
      env.i2c.write_byte({env.i2c.address, 1'b1}, ack);
      at = env.cycle;
      env.i2c.read_byte(1'b1, low);
      env.i2c.read_byte(1'b0, high);
      env.i2c.stop();
      env.i2c.lock.put();
      value = {high, low};
    endtask

    task automatic counter(string name, output int unsigned value);
      env.read_counter(counter_address(name), value);
    endtask

    // the committed orbit changed, so the aligner model restarts too
    function void orbit_changed(int value);
      env.orbit = value;
      env.align.set_orbit(value);
      env.synced = 1'b0;
    endfunction

    // ------------------------------------------------------------------------
    // STATUS and alarm
    // ------------------------------------------------------------------------

    task automatic expect_status(byte unsigned expected, string what);
      byte unsigned status;
      env.read_reg(RegStatus, status);
      lul_log::check(status == expected, $sformatf(
                     "%s: STATUS 0x%02x, expected 0x%02x", what, status, expected));
    endtask

    task automatic expect_alarm(bit expected, string what);
      env.wait_cycles(8);
      lul_log::check(env.vif.alarm === expected, $sformatf(
                     "%s: alarm_o %b, expected %b", what, env.vif.alarm, expected));
    endtask

    // Drain, then zero STATUS, the counters and the testbench's totals, so
    // the end-of-test checks cover only what follows. A drop not yet
    // reported may still set the loss flag of the next word.
    task automatic checkpoint();
      env.drain();
      env.write_reg(RegStatus, 8'hFF);
      env.write_reg(RegControl, 8'((int'(env.view.enable) << CtrlEnable) | (1 << CtrlClear)));
      env.sb.clear();
      env.sb.note_loss(env.cycle, 1'b0);
      env.align.clear_counts();
      env.reload_failed_seen = 1'b0;
      env.write_refused_seen = 1'b0;
      env.status_cleared     = '0;
      env.param_double_min   = 0;
    endtask

    // ------------------------------------------------------------------------
    // Hits
    // ------------------------------------------------------------------------

    // a hit half an orbit away from the counter, late in any cycle
    function lul_hit_t late_hit();
      lul_hit_t hit = random_hit(int'($urandom_range(255)));
      hit.crossing = CrossingWidth'((env.align.counter + env.orbit / 2) % env.orbit);
      return hit;
    endfunction

    // One late hit on every given layer in each of count cycles, scheduled a
    // few cycles ahead. A cycle that already carries a hit of one of the
    // layers is skipped, so other traffic may run. Returns the cycle of the
    // last hits.
    task automatic late_hits(bit [31:0] layers, longint count, output longint last);
      longint at = env.cycle + 4;
      for (longint i = 0; i < count; i++) begin
        bit taken = 1'b0;
        while (at > env.cycle + 8) @(posedge env.vif.clk);
        for (int l = 0; l < Layers; l++)
          if (layers[l])
            for (int k = 0; k < env.hit_cycle[l].size(); k++) taken |= env.hit_cycle[l][k] == at;
        if (taken) i--;
        else for (int l = 0; l < Layers; l++) if (layers[l]) env.schedule_hit(l, at, late_hit());
        at++;
      end
      last = at - 1;
      env.wait_until(last + 2);
    endtask

    // hits of one road in every crossing from the given one, each presented
    // in the first cycle of its crossing, scheduled a few crossings ahead
    task automatic every_crossing(lul_hit_t fixed[Layers], bit [31:0] valid, int crossings);
      lul_hit_t hit;
      int       crossing = env.crossing_ahead(4);
      longint   at = env.cycle_of(crossing);
      for (int i = 0; i < crossings; i++) begin
        while (at + 2 * i > env.cycle + 16) @(posedge env.vif.clk);
        foreach (fixed[l]) begin
          if (!valid[l]) continue;
          hit          = fixed[l];
          hit.crossing = CrossingWidth'((crossing + i) % env.orbit);
          env.schedule_hit(l, at + 2 * i, hit);
        end
      end
    endtask

    // a parameter image of small random bytes
    function void small_image(output byte unsigned image[ParamBytes]);
      foreach (image[a]) image[a] = 8'($urandom_range(40)) - 8'd20;
    endfunction
  endclass

  // ==========================================================================
  // reg_sweep
  // ==========================================================================

  // Reset values, access types, reserved bits, refused writes, staged fields
  // and auto-increment, from the register table of the specification
  class test_reg_sweep extends lul_control_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    // reset value of every byte of a range, read in one transfer
    task automatic reset_range(bit [15:0] first, int count);
      byte unsigned expected[$];
      for (int i = 0; i < count; i++) expected.push_back(reg_entry(first + 16'(i), env.copies).reset);
      read_expect(first, expected, "reset value");
    endtask

    task automatic refused_range(bit [15:0] first, int count, string what);
      byte unsigned data    [$];
      bit           expected[$];
      for (int i = 0; i < count; i++) begin
        data.push_back(8'($urandom()) | 8'h01);
        expected.push_back(1'b0);
      end
      write_expect(first, data, expected, what);
    endtask

    task automatic body();
      bit    [15:0] samples[$];
      byte unsigned data   [$];
      bit           acks   [$];
      bit    [15:0] crc;

      env.i2c.set_speed(0);
      env.check_identity();

      // reset values, unmapped addresses and their aliases read zero
      reset_range(16'h0000, 18);
      reset_range(RegCounterBase, 2 * AllCounters + 2);
      reset_range(16'h0011, int'(RegCounterBase) - 16'h0011);
      reset_range(RegCounterEnd, int'(RegRoadBase - RegCounterEnd));
      reset_range(RegRoadBase, 256);
      reset_range(RegRoadEnd, int'(RegParamBase - RegRoadEnd));
      reset_range(RegParamBase, ParamBytes + 48);
      samples = '{16'h0C00, 16'h1000, 16'h1100, 16'h1400, 16'h1800, 16'h2000, 16'h4000,
                  16'h4400, 16'h8000, 16'h8100, 16'h8400, 16'h8800, 16'hC000, 16'hFF00,
                  16'hFFF0};
      foreach (samples[i]) reset_range(samples[i], 16);

      // writes to read-only and unmapped addresses are refused, and the
      // pointer moves on over every refused byte
      refused_range(16'h0000, 4, "identity");
      write_expect(RegStatus, '{8'h00, 8'h0F, 8'h5A}, '{1'b1, 1'b0, 1'b1}, "STATUS to ALARM_MASK");
      read_one(RegAlarmMask, 8'h5A, "ALARM_MASK after a refused BANK byte");
      env.set_alarm_mask(8'h00);
      refused_range(RegCounterBase, 2 * AllCounters, "counters");
      refused_range(16'h0011, 16, "unmapped");
      refused_range(16'h00F0, 16, "unmapped");
      refused_range(RegCounterEnd, 16, "unmapped");
      refused_range(RegRoadBase - 16, 16, "unmapped");
      refused_range(RegRoadEnd, 16, "unmapped");
      refused_range(RegParamBase - 16, 16, "unmapped");
      refused_range(RegParamEnd, 16, "unmapped");
      foreach (samples[i]) refused_range(samples[i], 16, "unmapped");
      reset_range(16'h0000, 18);
      reset_range(RegCounterBase, 2 * AllCounters);
      foreach (samples[i]) reset_range(samples[i], 16);

      // ranges of the table
      write_expect(RegMinHits, '{8'd0}, '{1'b0}, "MIN_HITS 0");
      write_expect(RegMinHits, '{8'd33}, '{1'b0}, "MIN_HITS 33");
      write_expect(RegMinHits, '{8'hFF}, '{1'b0}, "MIN_HITS 255");
      read_one(RegMinHits, 8'd8, "MIN_HITS after refused writes");
      write_expect(RegMinHits, '{8'd1}, '{1'b1}, "MIN_HITS 1");
      read_one(RegMinHits, 8'd1, "MIN_HITS");
      write_expect(RegMinHits, '{8'd32}, '{1'b1}, "MIN_HITS 32");
      read_one(RegMinHits, 8'd32, "MIN_HITS");
      write_expect(RegMinHt, '{8'd33}, '{1'b0}, "MIN_HT 33");
      write_expect(RegMinHt, '{8'h80}, '{1'b0}, "MIN_HT 128");
      read_one(RegMinHt, 8'd0, "MIN_HT after refused writes");
      write_expect(RegMinHt, '{8'd32}, '{1'b1}, "MIN_HT 32");
      read_one(RegMinHt, 8'd32, "MIN_HT");
      write_expect(RegWindow, '{8'd0}, '{1'b0}, "WINDOW 0");
      write_expect(RegWindow, '{8'd8}, '{1'b0}, "WINDOW 8");
      read_one(RegWindow, 8'd1, "WINDOW after refused writes");
      write_expect(RegWindow, '{8'd7}, '{1'b1}, "WINDOW 7");
      read_one(RegWindow, 8'd7, "WINDOW");
      write_expect(RegThreshold, '{8'h00}, '{1'b1}, "THRESHOLD 0");
      read_one(RegThreshold, 8'h00, "THRESHOLD");
      write_expect(RegThreshold, '{8'hFF}, '{1'b1}, "THRESHOLD 255");
      read_one(RegThreshold, 8'hFF, "THRESHOLD");
      write_expect(RegAlarmMask, '{8'hA5}, '{1'b1}, "ALARM_MASK");
      read_one(RegAlarmMask, 8'hA5, "ALARM_MASK");
      write_expect(RegScrub, '{8'h00}, '{1'b1}, "SCRUB 0");
      read_one(RegScrub, 8'h00, "SCRUB");
      write_expect(RegScrub, '{8'hFF}, '{1'b1}, "SCRUB 255");
      read_one(RegScrub, 8'hFF, "SCRUB");

      // auto-increment over a refused byte in the middle of a write
      write_expect(RegAlarmMask, '{8'h00, 8'h90, 8'h00, 8'h05, 8'h03, 8'hEC},
                   '{1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1}, "ALARM_MASK to ORBIT_LO");
      read_expect(RegAlarmMask, '{8'h00, 8'h90, 8'd32, 8'h05, 8'h03, 8'hEC, 8'h0D},
                  "ALARM_MASK to ORBIT_HI");
      write_expect(RegCrcLo, '{8'h78, 8'h56, 8'd16, 8'h55, 8'h55},
                   '{1'b1, 1'b1, 1'b1, 1'b0, 1'b0}, "CRC to unmapped");
      read_expect(RegCrcLo, '{8'h78, 8'h56, 8'd16, 8'h00, 8'h00}, "CRC to unmapped");
      env.configure(threshold, 8, 0, 1);
      env.set_alarm_mask(8'h00);

      // ORBIT is staged in its low byte and committed by its high byte
      write_one(RegOrbitLo, 8'h40, 1'b1, "ORBIT_LO");
      read_expect(RegOrbitLo, '{8'hEC, 8'h0D}, "ORBIT with a staged low byte");
      write_one(RegOrbitHi, 8'h01, 1'b1, "ORBIT_HI");
      orbit_changed(320);
      read_expect(RegOrbitLo, '{8'h40, 8'h01}, "ORBIT 320");
      write_expect(RegOrbitLo, '{8'h0F, 8'h00}, '{1'b1, 1'b0}, "ORBIT 15");
      read_expect(RegOrbitLo, '{8'h40, 8'h01}, "ORBIT after a refused 15");
      write_expect(RegOrbitLo, '{8'h10, 8'h00}, '{1'b1, 1'b1}, "ORBIT 16");
      orbit_changed(16);
      read_expect(RegOrbitLo, '{8'h10, 8'h00}, "ORBIT 16");
      write_expect(RegOrbitLo, '{8'hFF, 8'h0F}, '{1'b1, 1'b1}, "ORBIT 4095");
      orbit_changed(4095);
      read_expect(RegOrbitLo, '{8'hFF, 8'h0F}, "ORBIT 4095");
      env.set_orbit(DefaultOrbit);
      read_expect(RegOrbitLo, '{8'hEC, 8'h0D}, "ORBIT 3564");

      // CRC the same way
      write_one(RegCrcLo, 8'h34, 1'b1, "CRC_LO");
      read_expect(RegCrcLo, '{8'h78, 8'h56}, "CRC with a staged low byte");
      write_one(RegCrcHi, 8'h12, 1'b1, "CRC_HI");
      read_expect(RegCrcLo, '{8'h34, 8'h12}, "CRC");

      // road entries commit with their enable byte, two in one transfer
      write_expect(RegRoadBase + 16'(4 * 63), '{8'd77, 8'hF3, 8'd5}, '{1'b1, 1'b1, 1'b1},
                   "ROAD_63 staged");
      read_expect(RegRoadBase + 16'(4 * 63), '{8'h00, 8'h00, 8'h00, 8'h00}, "ROAD_63 staged");
      write_one(RegRoadBase + 16'(4 * 63 + 3), 8'h01, 1'b1, "ROAD_63 enable");
      read_expect(RegRoadBase + 16'(4 * 63), '{8'd77, 8'hF3, 8'd5, 8'h01}, "ROAD_63");
      write_expect(RegRoadBase, '{8'd10, 8'd20, 8'd3, 8'h00, 8'd200, 8'h80, 8'd15, 8'h01},
                   '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1}, "ROAD_0 and ROAD_1");
      read_expect(RegRoadBase, '{8'd10, 8'd20, 8'd3, 8'h00, 8'd200, 8'h80, 8'd15, 8'h01},
                  "ROAD_0 and ROAD_1");

      // Reserved bits of an entry: the write may be refused as out of range,
      // or taken with the reserved bits reading zero
      env.write_regs(RegRoadBase + 16'(4 * 62), '{8'h12, 8'h34, 8'hF6, 8'hFF}, acks);
      env.read_regs(RegRoadBase + 16'(4 * 62), 4, data);
      lul_log::check((data[2] & 8'hF0) == 0 && (data[3] & 8'hFE) == 0, $sformatf(
                     "ROAD_62 reserved bits read 0x%02x 0x%02x", data[2], data[3]));
      if (acks[3])
        lul_log::check(data[0] == 8'h12 && data[1] == 8'h34 && data[3] == 8'h01, $sformatf(
                       "ROAD_62 taken but reads 0x%02x 0x%02x 0x%02x 0x%02x",
                       data[0], data[1], data[2], data[3]));
      else
        lul_log::check(data[0] == 0 && data[1] == 0 && data[3] == 0,
                       "ROAD_62 refused but changed");
      env.write_road(0, 0, 0, 0, 1'b0);
      env.write_road(1, 0, 0, 0, 1'b0);
      env.write_road(62, 0, 0, 0, 1'b0);
      env.write_road(63, 0, 0, 0, 1'b0);

      // PARAM window ends at byte 463
      write_expect(RegParamEnd - 16'd2, '{8'h11, 8'h22, 8'h33, 8'h44}, '{1'b1, 1'b1, 1'b0, 1'b0},
                   "PARAM end");
      read_expect(RegParamEnd - 16'd4, '{8'h00, 8'h00, 8'h11, 8'h22, 8'h00, 8'h00},
                  "PARAM end");
      write_expect(RegParamBase, '{8'h7F}, '{1'b1}, "PARAM byte 0");
      read_one(RegParamBase, 8'h7F, "PARAM byte 0");
      write_expect(RegParamBase, '{8'h00}, '{1'b1}, "PARAM byte 0");
      write_expect(RegParamEnd - 16'd2, '{8'h00, 8'h00}, '{1'b1, 1'b1}, "PARAM end");

      // CONTROL: reserved bits, RELOAD and CLEAR read zero, ENABLE needs a
      // valid bank
      env.write_regs(RegControl, '{8'hF8}, acks);
      read_one(RegControl, 8'h00, "CONTROL after 0xF8");
      write_one(RegControl, 8'h01, 1'b0, "ENABLE with no valid bank");
      read_one(RegControl, 8'h00, "CONTROL after ENABLE with no valid bank");
      read_one(RegBank, 8'h00, "BANK");
      env.reload(1'b0);
      read_one(RegControl, 8'h00, "CONTROL after RELOAD");
      read_one(RegBank, 8'h00, "BANK after a failed reload");

      // STATUS is write-one-to-clear
      write_one(RegStatus, 8'h00, 1'b1, "STATUS 0x00");
      expect_status(8'h01, "after writing 0x00");
      write_one(RegStatus, 8'hFE, 1'b1, "STATUS 0xFE");
      expect_status(8'h01, "after writing 0xFE");
      write_one(RegStatus, 8'h01, 1'b1, "STATUS 0x01");
      expect_status(8'h00, "after writing 0x01");
      env.reload_failed_seen = 1'b0;

      // a zero bank with its CRC passes
      begin
        byte unsigned zeros[$];
        repeat (ParamBytes) zeros.push_back(8'h00);
        crc = lul_model::crc16(zeros);
      end
      env.set_crc(crc);
      env.reload(1'b1);
      read_one(RegBank, 8'h03, "BANK after bank 1 passed");
      write_one(RegBank, 8'h00, 1'b0, "BANK");
      read_one(RegBank, 8'h03, "BANK after a refused write");

      // enabled: WINDOW and ORBIT refused, other settings taken
      env.set_enable(1'b1);
      read_one(RegControl, 8'h01, "CONTROL enabled");
      write_one(RegWindow, 8'd2, 1'b0, "WINDOW while enabled");
      write_one(RegWindow, 8'd1, 1'b0, "WINDOW of the same value while enabled");
      read_one(RegWindow, 8'd1, "WINDOW after a refused write");
      env.write_regs(RegOrbitLo, '{8'h20, 8'h01}, acks);
      lul_log::check(!acks[1], "ORBIT_HI taken while enabled");
      env.write_regs(RegOrbitLo, '{8'h20}, acks);
      write_one(RegOrbitHi, 8'h01, 1'b0, "ORBIT_HI while enabled");
      env.write_regs(RegOrbitLo, '{8'hEC, 8'h0D}, acks);
      lul_log::check(!acks[1], "ORBIT_HI of the same value taken while enabled");
      read_expect(RegOrbitLo, '{8'hEC, 8'h0D}, "ORBIT after refused writes");
      write_one(RegMinHits, 8'd9, 1'b1, "MIN_HITS while enabled");
      write_one(RegThreshold, 8'h81, 1'b1, "THRESHOLD while enabled");
      read_expect(RegThreshold, '{8'h81, 8'd9}, "THRESHOLD and MIN_HITS while enabled");
      env.reload(1'b1);
      read_one(RegBank, 8'h02, "BANK after bank 0 passed");
      env.set_enable(1'b0);
      env.configure(threshold, 8, 0, 1);
      read_one(RegControl, 8'h00, "CONTROL disabled");

      // and the block still works
      env.install_params(weights);
      env.write_road(5, 60, 20, 2, 1'b1);
      env.sync_counter();
      env.set_enable(1'b1);
      begin
        longint at;
        send_road(5, 32, 3, 0, at);
      end
      finish_checks();
      lul_log::check(env.sb.words.size() == 1, $sformatf(
                     "%0d words, expected 1", env.sb.words.size()));
    endtask
  endclass

  // ==========================================================================
  // reg_random
  // ==========================================================================

  // Random transfers over the whole map against a model of the registers,
  // with the block disabled and idle. CONTROL is written as zero and ORBIT as
  // its committed value. A transfer never starts on the last byte of a
  // staged field, so every commit follows its staged bytes in one transfer.
  class test_reg_random extends lul_control_test;
    byte unsigned model[bit [15:0]];
    bit [15:0]    pointer;
    int           taken_bytes;
    int           refused_bytes;
    int           read_bytes;

    function new(lul_env env);
      super.new(env);
    endfunction

    function byte unsigned expected_read(bit [15:0] address);
      if (model.exists(address)) return model[address];
      return reg_entry(address, env.copies).reset;
    endfunction

    function bit [15:0] random_pointer();
      bit [15:0] edges[$] = '{16'h0000, 16'h00FC, 16'h016C, 16'h03FC, 16'h04FC, 16'h07FC,
                              16'h09CC, 16'hFFE8};
      case ($urandom_range(9))
        0, 1, 2: return 16'($urandom_range(16'h0012));
        3, 4: return edges[$urandom_range(edges.size() - 1)] + 16'($urandom_range(6));
        5: return RegCounterBase + 16'($urandom_range(2 * AllCounters));
        6: return RegRoadBase + 16'($urandom_range(255));
        7, 8: return RegParamBase + 16'($urandom_range(ParamBytes - 1));
        default: return 16'($urandom());
      endcase
    endfunction

    // Data of a write, made legal where the model cannot decide, and the
    // answers and register values it must give
    task automatic random_write(bit [15:0] start, int count);
      byte unsigned data     [$];
      bit           expected [$];
      byte unsigned staged   [4];
      for (int i = 0; i < count; i++) begin
        bit [15:0]      address = start + 16'(i);
        lul_reg_entry_t e = reg_entry(address, env.copies);
        byte unsigned   value = 8'($urandom());
        bit             taken = 1'b0;
        if (address == RegControl) value = 8'h00;
        if (address == RegOrbitLo || address == RegOrbitHi) value = expected_read(address);
        if (address >= RegRoadBase && address < RegRoadEnd) value &= e.used;
        case (e.access)
          AccessRw: taken = int'(value) >= e.low && int'(value) <= e.high;
          AccessW1c: taken = 1'b1;
          default: taken = 1'b0;
        endcase
        data.push_back(value);
        expected.push_back(taken);
        if (taken) taken_bytes++;
        else refused_bytes++;
        if (!taken || address == RegControl || address == RegStatus) continue;
        if (address == RegCrcLo) staged[0] = value;
        else if (address == RegCrcHi) begin
          model[RegCrcLo] = staged[0];
          model[RegCrcHi] = value;
        end else if (address >= RegRoadBase && address < RegRoadEnd) begin
          staged[address[1:0]] = value;
          if (address[1:0] == 2'd3)
            for (int b = 0; b < 4; b++) model[address-16'd3+16'(b)] = staged[b];
        end else if (address != RegOrbitLo && address != RegOrbitHi) model[address] = value;
      end
      write_expect(start, data, expected, "random write");
      pointer = start + 16'(count);
    endtask

    task automatic random_read(bit [15:0] start, int count, bit current);
      byte unsigned data[$];
      bit           ack;
      if (current) begin
        env.i2c.read_current(count, ack, data);
        lul_log::check(ack, "read without pointer not acknowledged");
      end else env.read_regs(start, count, data);
      read_bytes += count;
      foreach (data[i])
        lul_log::check(data[i] == expected_read(start + 16'(i)), $sformatf(
                       "random read: 0x%04x (%s) reads 0x%02x, expected 0x%02x",
                       start + 16'(i),
                       reg_entry(
                           start + 16'(i), env.copies
                       ).name,
                       data[i],
                       expected_read(
                           start + 16'(i)
                       )
                       ));
      pointer = start + 16'(count);
    endtask

    task automatic body();
      byte unsigned data[$];
      int           transfers;

      if (!$value$plusargs("TRANSFERS=%d", transfers)) transfers = 400;
      env.i2c.set_speed(0);
      env.check_identity();
      pointer = 16'h0003;
      random_write(RegCrcLo, 2);

      for (int k = 0; k < transfers; k++) begin
        bit [15:0] start = random_pointer();
        int        count = int'($urandom_range(12, 1));
        if (start == RegOrbitHi || start == RegCrcHi) start--;
        if (start >= RegRoadBase && start < RegRoadEnd) start[1:0] = 2'd0;
        if (int'(start) + count > 16'hFFFF) start = 16'hFFF0;
        case ($urandom_range(4))
          0, 1: random_write(start, count);
          2, 3: random_read(start, count, 1'b0);
          default: begin
            if (int'(pointer) + count > 16'hFFFF) random_read(16'h0000, 1, 1'b0);
            random_read(pointer, count, 1'b1);
          end
        endcase
      end

      lul_log::note($sformatf("%0d bytes written, %0d refused, %0d read", taken_bytes,
                              refused_bytes, read_bytes));

      // everything that can hold a value, read back whole
      random_read(16'h0000, 18, 1'b0);
      random_read(RegRoadBase, 256, 1'b0);
      random_read(RegParamBase, ParamBytes, 1'b0);
      env.configure(threshold, 8, 0, 1);
      env.set_alarm_mask(8'h00);
      env.write_reg(RegScrub, 8'(ResetScrub));
      for (int r = 0; r < Roads; r++)
        if (model.exists(RegRoadBase + 16'(4 * r + 3)) && model[RegRoadBase+16'(4*r+3)][0])
          env.write_road(r, 0, 0, 0, 1'b0);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // i2c_corners
  // ==========================================================================

  // Address straps, pointer handling, repeated START, STOP and START inside
  // a byte, glitches and the shortest timing
  class test_i2c_corners extends lul_control_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    // THRESHOLD and 16 PARAM bytes written and read back
    task automatic exchange(byte unsigned value, string what);
      byte unsigned image[$];
      bit           expected[$];
      write_expect(RegThreshold, '{value}, '{1'b1}, what);
      read_one(RegThreshold, value, what);
      for (int a = 0; a < 16; a++) begin
        image.push_back(8'(weights[a] ^ value ^ a));
        expected.push_back(1'b1);
      end
      write_expect(RegParamBase, image, expected, what);
      read_expect(RegParamBase, image, what);
    endtask

    // address phase to another target, write or read
    task automatic probe(bit [6:0] other, bit read, string what);
      bit ack;
      env.i2c.lock.get();
      env.i2c.start();
      env.i2c.write_byte({other, read}, ack);
      env.i2c.stop();
      env.i2c.lock.put();
      lul_log::check(!ack, $sformatf("%s: address 0x%02x %s acknowledged", what, other,
                                     read ? "R" : "W"));
    endtask

    task automatic pointer_only(bit [15:0] pointer);
      bit ack;
      env.i2c.lock.get();
      env.i2c.start();
      env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
      env.i2c.write_byte(pointer[15:8], ack);
      env.i2c.write_byte(pointer[7:0], ack);
      env.i2c.stop();
      env.i2c.lock.put();
    endtask

    task automatic read_current_expect(byte unsigned expected[$], string what);
      byte unsigned data[$];
      bit           ack;
      env.i2c.read_current(expected.size(), ack, data);
      lul_log::check(ack, $sformatf("%s: read without pointer not acknowledged", what));
      foreach (expected[i])
        lul_log::check(ack && data[i] == expected[i], $sformatf(
                       "%s: byte %0d reads 0x%02x, expected 0x%02x", what, i, data[i], expected[i]));
    endtask

    // Up to the given number of bits of a byte after a pointer phase, then a
    // STOP, or a repeated START that writes MIN_HT
    task automatic cut_byte(bit [15:0] pointer, byte unsigned first[$], bit [7:0] value, int bits,
                            bit restart, byte unsigned min_ht);
      bit ack;
      env.i2c.lock.get();
      env.i2c.start();
      env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
      env.i2c.write_byte(pointer[15:8], ack);
      env.i2c.write_byte(pointer[7:0], ack);
      foreach (first[i]) env.i2c.write_byte(first[i], ack);
      for (int i = 7; i > 7 - bits; i--) env.i2c.write_bit(value[i]);
      if (restart) begin
        env.i2c.start();
        env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
        lul_log::check(ack, $sformatf("address after a START at bit %0d not acknowledged", bits));
        env.i2c.write_byte(RegMinHt[15:8], ack);
        env.i2c.write_byte(RegMinHt[7:0], ack);
        env.i2c.write_byte(min_ht, ack);
        lul_log::check(ack, $sformatf("MIN_HT after a START at bit %0d not acknowledged", bits));
      end
      env.i2c.stop();
      env.i2c.lock.put();
    endtask

    // some bits of a read byte of ones, then a STOP or a repeated START
    task automatic cut_read(bit [15:0] pointer, int bits, bit restart);
      bit ack;
      bit level;
      env.i2c.lock.get();
      env.i2c.start();
      env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
      env.i2c.write_byte(pointer[15:8], ack);
      env.i2c.write_byte(pointer[7:0], ack);
      env.i2c.start();
      env.i2c.write_byte({env.i2c.address, 1'b1}, ack);
      for (int i = 0; i < bits; i++) env.i2c.read_bit(level);
      if (restart) begin
        env.i2c.start();
        env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
        lul_log::check(ack, $sformatf("address after a START in a read at bit %0d not acknowledged",
                                      bits));
      end
      env.i2c.stop();
      lul_log::check(env.vif.sda === 1'b1, $sformatf("SDA low after a read cut at bit %0d", bits));
      env.i2c.lock.put();
    endtask

    task automatic body();
      byte unsigned data[$];
      bit           ack;
      bit    [6:0]  others[$];

      env.i2c.set_speed(0);

      // every strap, with every other address and a few far ones refused
      others = '{7'h00, 7'h08, 7'h28, 7'h48, 7'h4F, 7'h58, 7'h5F, 7'h70, 7'h7F};
      for (int sel = 0; sel < 8; sel++) begin
        env.vif.address_sel <= 3'(sel);
        env.i2c.address = I2cAddressBase | 7'(sel);
        env.apply_reset();
        env.check_identity();
        for (int other = 0; other < 8; other++) begin
          if (other == sel) continue;
          probe(I2cAddressBase | 7'(other), 1'b0, $sformatf("strap %0d", sel));
          probe(I2cAddressBase | 7'(other), 1'b1, $sformatf("strap %0d", sel));
        end
        foreach (others[i]) probe(others[i], 1'b0, $sformatf("strap %0d", sel));
        env.read_regs(RegThreshold, 1, data);
        lul_log::check(data[0] == 8'h80, $sformatf("strap %0d: THRESHOLD reads 0x%02x", sel, data[0]));
      end
      env.vif.address_sel <= 3'(I2cAddressSel);
      env.i2c.address = I2cAddressBase | 7'(I2cAddressSel);
      env.apply_reset();
      env.check_identity();

      // the pointer after reads, a pointer phase alone, writes and refusals
      env.read_regs(RegId, 2, data);
      read_current_expect('{8'(env.copies), 8'h00, 8'h00}, "after reading ID and VERSION");
      pointer_only(RegThreshold);
      read_current_expect('{8'h80, 8'd8, 8'd0}, "after a pointer phase");
      pointer_only(RegMinHits);
      env.i2c.probe(env.i2c.address, ack);
      lul_log::check(ack, "address-only write not acknowledged");
      read_current_expect('{8'd8}, "after an address-only write");
      write_one(RegAlarmMask, 8'h00, 1'b1, "ALARM_MASK");
      read_current_expect('{8'h80}, "after writing ALARM_MASK");
      write_one(RegBank, 8'h00, 1'b0, "BANK");
      read_current_expect('{8'h00, 8'h80}, "after a refused BANK byte");
      write_expect(RegId, '{8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00},
                   '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0}, "ID to BANK");
      read_current_expect('{8'h00}, "after seven bytes from ID");

      // repeated START: a write, a write elsewhere, another target, a read
      begin
        bit [7:0] value;
        env.i2c.lock.get();
        env.i2c.start();
        env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
        env.i2c.write_byte(8'h00, ack);
        env.i2c.write_byte(RegThreshold[7:0], ack);
        env.i2c.write_byte(8'h55, ack);
        lul_log::check(ack, "THRESHOLD before a repeated START not acknowledged");
        env.i2c.start();
        env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
        env.i2c.write_byte(8'h00, ack);
        env.i2c.write_byte(RegAlarmMask[7:0], ack);
        env.i2c.write_byte(8'h33, ack);
        lul_log::check(ack, "ALARM_MASK after a repeated START not acknowledged");
        env.i2c.start();
        env.i2c.write_byte({I2cAddressBase | 7'(I2cAddressSel ^ 3'b100), 1'b1}, ack);
        lul_log::check(!ack, "another target acknowledged after a repeated START");
        env.i2c.start();
        env.i2c.write_byte({env.i2c.address, 1'b1}, ack);
        lul_log::check(ack, "read address after a repeated START not acknowledged");
        env.i2c.read_byte(1'b1, value);
        lul_log::check(value == 8'h55, $sformatf("read after repeated STARTs gives 0x%02x", value));
        env.i2c.read_byte(1'b0, value);
        lul_log::check(value == 8'd8, $sformatf("second read byte gives 0x%02x", value));
        env.i2c.stop();
        env.i2c.lock.put();
        read_expect(RegAlarmMask, '{8'h33, 8'h55}, "after repeated STARTs");
      end
      write_expect(RegAlarmMask, '{8'h00, 8'h80}, '{1'b1, 1'b1}, "restore");

      // STOP or START at every bit of a data byte leaves no partial write
      for (int bits = 1; bits < 8; bits++) begin
        byte unsigned none[$];
        cut_byte(RegThreshold, none, 8'h3C ^ 8'(bits), bits, 1'b0, 0);
        read_one(RegThreshold, 8'h80, $sformatf("THRESHOLD after a STOP at bit %0d", bits));
        cut_byte(RegThreshold, none, 8'hC3 ^ 8'(bits), bits, 1'b1, 8'(bits));
        read_expect(RegThreshold, '{8'h80, 8'd8, 8'(bits)},
                    $sformatf("THRESHOLD after a START at bit %0d", bits));
        cut_byte(RegThreshold, '{8'h44}, 8'h0A, bits, 1'b0, 0);
        read_expect(RegThreshold, '{8'h44, 8'd8}, $sformatf(
                    "second byte cut by a STOP at bit %0d", bits));
        write_one(RegThreshold, 8'h80, 1'b1, "restore");
        cut_byte(RegOrbitLo, '{8'h40}, 8'h01, bits, 1'b0, 0);
        read_expect(RegOrbitLo, '{8'hEC, 8'h0D}, $sformatf("ORBIT_HI cut by a STOP at bit %0d",
                                                             bits));
      end
      write_one(RegMinHt, 8'h00, 1'b1, "restore");

      // STOP and START inside the address and pointer bytes
      for (int bits = 1; bits < 8; bits++) begin
        env.i2c.lock.get();
        env.i2c.start();
        for (int i = 6; i > 6 - bits; i--) env.i2c.write_bit(env.i2c.address[i]);
        if (bits % 2) env.i2c.stop();
        else begin
          bit [7:0] value;
          env.i2c.start();
          env.i2c.write_byte({env.i2c.address, 1'b1}, ack);
          lul_log::check(ack, $sformatf("address after a START at address bit %0d", bits));
          env.i2c.read_byte(1'b0, value);
          env.i2c.stop();
        end
        env.i2c.lock.put();
        env.check_identity();
      end
      for (int bits = 1; bits < 8; bits++) begin
        env.i2c.lock.get();
        env.i2c.start();
        env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
        env.i2c.write_byte(8'h00, ack);
        for (int i = 7; i > 7 - bits; i--) env.i2c.write_bit(RegThreshold[i]);
        env.i2c.stop();
        env.i2c.lock.put();
        env.check_identity();
      end

      // a read byte cut by a STOP or a START, with the target letting go
      write_one(RegAlarmMask, 8'hFF, 1'b1, "ALARM_MASK");
      for (int bits = 1; bits < 8; bits++) begin
        cut_read(RegAlarmMask, bits, bits % 2);
        env.check_identity();
      end
      write_one(RegAlarmMask, 8'h00, 1'b1, "ALARM_MASK");

      // glitches shorter than the filter on every bit of whole transfers
      env.i2c.glitch_every_bit = 1'b1;
      for (int length = 1; length < 4; length++) begin
        int offsets[$] = '{-3, -1, 0, 2, 5, 8, 26};
        env.i2c.scl_glitch = length;
        exchange(8'h10 + 8'(length), $sformatf("SCL high glitch of %0d", length));
        env.i2c.scl_glitch     = 0;
        env.i2c.scl_low_glitch = length;
        exchange(8'h20 + 8'(length), $sformatf("SCL low glitch of %0d", length));
        env.i2c.scl_low_glitch = 0;
        foreach (offsets[i]) begin
          env.i2c.sda_glitch = length;
          env.i2c.sda_offset = offsets[i];
          exchange(8'h30 + 8'(length), $sformatf("SDA glitch of %0d at %0d", length, offsets[i]));
        end
        env.i2c.sda_glitch = 0;
      end
      env.i2c.sda_pulse = 12;
      exchange(8'h41, "SDA pulse of 12 in every high phase of a one");
      env.i2c.clear_glitches();
      env.i2c.idle_sda_pulse(3);
      env.i2c.idle_sda_pulse(20);
      exchange(8'h42, "after SDA pulses on the idle bus");

      // shortest timing of the table, with the data set-up and hold at their
      // minimum in turn
      env.i2c.set_speed(0);
      env.i2c.data_delay = 16;
      exchange(8'h51, "data set-up 16 cycles");
      env.i2c.data_delay = 0;
      exchange(8'h52, "data hold 0 cycles");
      env.i2c.set_speed(0);
      write_one(RegThreshold, 8'h80, 1'b1, "restore");
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // reg_pointer
  // ==========================================================================

  // The pointer from reset, its wrap, a lone high pointer byte, an address
  // NACK and cut bytes, staged bytes kept across commits and shared by the
  // road table, bits outside fields, the high byte of an unlatched counter,
  // and the target's drive delay on every read bit
  class test_reg_pointer extends test_i2c_corners;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      byte unsigned byte_value;
      byte unsigned ignored[$] = '{8'h00, 8'h07, 8'h55};
      bit           ack;
      longint       last;
      int unsigned  value;

      env.i2c.set_speed(0);
      env.i2c.check_drive_delay = 1'b1;

      // the pointer is 0x0000 after reset, and the staged bytes hold the
      // reset values of their fields
      read_current_expect('{8'h4C, 8'h01}, "first read after reset");
      write_one(RegOrbitHi, 8'h02, 1'b1, "ORBIT_HI alone after reset");
      orbit_changed(16'h02EC);
      read_expect(RegOrbitLo, '{8'hEC, 8'h02}, "ORBIT_HI alone after reset");
      write_one(RegCrcHi, 8'h5A, 1'b1, "CRC_HI alone after reset");
      read_expect(RegCrcLo, '{8'h00, 8'h5A}, "CRC_HI alone after reset");

      // wrap from 0xFFFF, in reads and in writes
      read_expect(16'hFFFF, '{8'h00, 8'h4C, 8'h01}, "read across 0xFFFF");
      write_expect(16'hFFFF, '{8'h00, 8'h00}, '{1'b0, 1'b0}, "write across 0xFFFF");
      read_current_expect('{8'h01}, "after a write across 0xFFFF");

      // a lone high pointer byte leaves the pointer
      pointer_only(RegThreshold);
      env.i2c.lock.get();
      env.i2c.start();
      env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
      env.i2c.write_byte(8'h04, ack);
      lul_log::check(ack, "pointer high byte not acknowledged");
      env.i2c.stop();
      env.i2c.lock.put();
      read_current_expect('{8'h80}, "after a lone pointer high byte");

      // after an address NACK the rest of the transfer is ignored
      pointer_only(RegThreshold);
      env.i2c.lock.get();
      env.i2c.start();
      env.i2c.write_byte({I2cAddressBase | 7'(I2cAddressSel ^ 3'b010), 1'b0}, ack);
      lul_log::check(!ack, "another address acknowledged");
      foreach (ignored[i]) begin
        env.i2c.write_byte(ignored[i], ack);
        lul_log::check(!ack, $sformatf("byte %0d after an address NACK acknowledged", i));
      end
      env.i2c.write_byte({env.i2c.address, 1'b0}, ack);
      lul_log::check(!ack, "own address without a START acknowledged");
      env.i2c.stop();
      env.i2c.lock.put();
      read_current_expect('{8'h80}, "after an address NACK");
      read_one(RegAlarmMask, 8'h00, "ALARM_MASK after an address NACK");

      // a read byte cut by a STOP moved the pointer, a written one did not
      write_one(RegAlarmMask, 8'hFF, 1'b1, "ALARM_MASK");
      cut_read(RegAlarmMask, 3, 1'b0);
      read_current_expect('{8'h80}, "after a read byte cut by a STOP");
      begin
        byte unsigned none[$];
        cut_byte(RegThreshold, none, 8'h11, 5, 1'b0, 0);
      end
      read_current_expect('{8'h80}, "after a written byte cut by a STOP");
      write_one(RegAlarmMask, 8'h00, 1'b1, "ALARM_MASK");

      // staged bytes keep their value across a commit and a refused commit
      write_expect(RegCrcLo, '{8'h11, 8'h22}, '{1'b1, 1'b1}, "CRC");
      write_one(RegCrcHi, 8'h33, 1'b1, "CRC_HI alone");
      read_expect(RegCrcLo, '{8'h11, 8'h33}, "CRC_HI alone after a commit");
      write_expect(RegOrbitLo, '{8'h05, 8'h00}, '{1'b1, 1'b0}, "ORBIT 5");
      read_expect(RegOrbitLo, '{8'hEC, 8'h02}, "ORBIT after a refused commit");
      write_one(RegOrbitHi, 8'h01, 1'b1, "ORBIT_HI alone after a refused commit");
      orbit_changed(16'h0105);
      read_expect(RegOrbitLo, '{8'h05, 8'h01}, "ORBIT_HI alone after a refused commit");
      env.set_orbit(DefaultOrbit);

      // the staged road bytes are shared by all roads
      write_expect(RegRoadBase + 16'(4 * 3), '{8'd10, 8'd20, 8'd3}, '{1'b1, 1'b1, 1'b1},
                   "ROAD_3 staged");
      write_one(RegRoadBase + 16'(4 * 7 + 3), 8'h01, 1'b1, "ROAD_7 enable alone");
      write_one(RegRoadBase + 16'(4 * 8 + 3), 8'h01, 1'b1, "ROAD_8 enable alone");
      read_expect(RegRoadBase + 16'(4 * 3), '{8'h00, 8'h00, 8'h00, 8'h00}, "ROAD_3");
      read_expect(RegRoadBase + 16'(4 * 7), '{8'd10, 8'd20, 8'd3, 8'h01, 8'd10, 8'd20, 8'd3,
                                              8'h01}, "ROAD_7 and ROAD_8");
      env.write_road(7, 0, 0, 0, 1'b0);
      env.write_road(8, 0, 0, 0, 1'b0);

      // bits outside the fields are ignored
      write_one(RegControl, 8'hF8, 1'b1, "CONTROL 0xF8");
      read_one(RegControl, 8'h00, "CONTROL after 0xF8");
      write_expect(RegRoadBase + 16'(4 * 9), '{8'd1, 8'd2, 8'hF5, 8'hFE},
                   '{1'b1, 1'b1, 1'b1, 1'b1}, "ROAD_9 with bits outside the fields");
      read_expect(RegRoadBase + 16'(4 * 9), '{8'd1, 8'd2, 8'h05, 8'h00}, "ROAD_9");
      env.write_road(9, 0, 0, 0, 1'b0);

      // a reload with a wrong CRC is taken on the bus and fails
      write_one(RegControl, 8'h02, 1'b1, "RELOAD");
      expect_status(8'h01, "after a reload with a wrong CRC");
      write_one(RegStatus, 8'h01, 1'b1, "STATUS");

      // the odd address of a counter without a latch gives the current byte
      bring_up(8, 0, 1);
      late_hits(32'h1, 300, last);
      env.read_reg(counter_address("LATE"), byte_value);
      late_hits(32'h1, 300, last);
      env.read_reg(counter_address("", 1), byte_value);
      env.read_reg(counter_address("LATE") + 16'd1, byte_value);
      lul_log::check(byte_value == 8'h02, $sformatf(
                     "LATE high byte 0x%02x after a low byte of another counter, expected 0x02",
                     byte_value));
      env.read_reg(counter_address("", 2) + 16'd1, byte_value);
      lul_log::check(byte_value == 8'h00, $sformatf("DROP_L2 high byte 0x%02x", byte_value));
      counter("LATE", value);
      lul_log::check(value == 600, $sformatf("LATE %0d, expected 600", value));
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // counters_hits
  // ==========================================================================

  // DROP_L of every layer, LATE, ORDER and FLUSH from real hits, the latched
  // high byte, CLEAR, and a clear that meets increments
  class test_counters_hits extends lul_control_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      bit          [31:0] valid;
      lul_hit_t           hits   [Layers];
      longint             at;
      longint             last;
      int                 crossing;
      int unsigned        values [AllCounters];
      int unsigned        late;
      int unsigned        high;
      byte unsigned       value;

      bring_up(8, 0, 1);
      env.write_road(5, 60, 20, 2, 1'b1);
      env.set_enable(1'b1);

      // layer l drops l + 1 late hits, so every DROP_L address is told apart
      at = env.cycle + 6;
      for (int k = 0; k < Layers; k++)
        for (int l = k; l < Layers; l++) env.schedule_hit(l, at + k, late_hit());

      // a second hit of the same crossing on layers 0 to 3 is out of order
      crossing = env.crossing_ahead(30);
      road_hits(5, 32'h0000_000F, valid, hits);
      void'(env.schedule_event(crossing, valid, hits, 0));
      void'(env.schedule_event(crossing, valid, hits, 1));
      env.drain();

      // 12 hits buffered under WINDOW 4 and flushed by an out-of-phase reset
      env.set_enable(1'b0);
      env.configure(threshold, 8, 0, 4);
      env.set_enable(1'b1);
      crossing = env.crossing_ahead(20);
      if (crossing == env.orbit - 1) crossing = 0;
      road_hits(5, first_layers(12), valid, hits);
      void'(env.schedule_event(crossing, valid, hits));
      env.schedule_bunch_reset(env.cycle_of(crossing, 1));
      env.drain();
      env.set_enable(1'b0);
      env.configure(threshold, 8, 0, 1);
      env.set_enable(1'b1);
      send_road(5, 32, 3, 0, at);
      env.drain();

      read_all_counters(values);
      for (int l = 0; l < Layers; l++)
        lul_log::check(values[l] == l + 1 + int'(l < 4) + int'(l < 12), $sformatf(
                       "DROP_L%0d %0d, expected %0d", l, values[l], l + 1 + int'(l < 4) + int'(l < 12)));
      lul_log::check(values[Layers+0] == 528, $sformatf("LATE %0d, expected 528", values[Layers]));
      lul_log::check(values[Layers+1] == 4, $sformatf("ORDER %0d, expected 4", values[Layers+1]));
      lul_log::check(values[Layers+4] == 12, $sformatf("FLUSH %0d, expected 12", values[Layers+4]));
      lul_log::check(values[Layers+17] == 1, $sformatf("DECISIONS %0d, expected 1",
                                                       values[Layers+17]));
      finish_checks();

      // the pointer carries into its high byte
      read_expect(16'h00FE, '{8'h00, 8'h00, 8'h03, 8'h00}, "reads across 0x00FF");

      // the high byte is latched by a read of the low byte
      counter("LATE", late);
      env.read_reg(counter_address("LATE"), value);
      late_hits(AllLayers, 10, last);
      lul_log::check(((late + 320) >> 8) != (late >> 8), "testbench: LATE high byte unchanged");
      env.read_reg(counter_address("LATE") + 16'd1, value);
      lul_log::check(value == 8'(late >> 8), $sformatf(
                     "LATE high byte 0x%02x after new drops, latched 0x%02x", value, late >> 8));
      counter("LATE", high);
      lul_log::check(high == late + 320, $sformatf("LATE %0d, expected %0d", high, late + 320));

      // CLEAR zeroes every counter, and only the counters
      env.write_reg(RegControl, 8'h05);
      read_one(RegControl, 8'h01, "CONTROL after CLEAR");
      expect_status(8'h80, "after CLEAR");
      read_expect(RegThreshold, '{8'(threshold), 8'd8, 8'd0, 8'd1}, "after CLEAR");
      read_all_counters(values);
      foreach (values[i])
        lul_log::check(values[i] == 0, $sformatf(
                       "%s %0d after CLEAR", reg_entry(RegCounterBase + 16'(2 * i), env.copies).name,
                       values[i]));

      // A clear among drops of every cycle: LATE and DROP_L0 count the same
      // drops, those after the clear, which came after the START of its write
      begin
        longint started;
        fork
          late_hits(32'h1, 4000, last);
          begin
            env.wait_cycles(1000);
            started = env.cycle;
            env.write_reg(RegControl, 8'h05);
          end
        join
        env.wait_cycles(16);
        counter("LATE", late);
        env.read_counter(counter_address("", 0), high);
        lul_log::check(late == high, $sformatf(
                       "after a clear among drops LATE %0d, DROP_L0 %0d", late, high));
        lul_log::check(late > 0 && late <= last - started, $sformatf(
                       "after a clear among drops LATE %0d, %0d drops since the START",
                       late, last - started));
        lul_log::note($sformatf("clear among drops left %0d", late));
      end
    endtask
  endclass

  // ==========================================================================
  // counter_saturation
  // ==========================================================================

  class test_counter_saturation extends lul_control_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      int unsigned values[AllCounters];
      longint      last;

      bring_up(8, 0, 1);

      // DROP_L0 read while it rises by one a cycle: each read is a snapshot
      // that moved on by the cycles between the reads
      fork
        late_hits(AllLayers, 65535 + 40, last);
        begin
          int unsigned value;
          int unsigned previous;
          longint      at;
          longint      previous_at = -1;
          env.wait_cycles(100);
          for (int k = 0; k < 10; k++) begin
            timed_counter(counter_address("", 0), value, at);
            if (previous_at >= 0 && value < 16'hFFFF)
              lul_log::check(
                  longint'(value) - previous >= at - previous_at - 150 &&
                      longint'(value) - previous <= at - previous_at + 150, $sformatf(
                  "DROP_L0 read %0d at cycle %0d, then %0d at cycle %0d", previous, previous_at,
                  value, at));
            previous    = value;
            previous_at = at;
            env.wait_cycles(2000);
          end
        end
      join
      read_all_counters(values);
      for (int l = 0; l < Layers; l++)
        lul_log::check(values[l] == 16'hFFFF, $sformatf("DROP_L%0d 0x%04x", l, values[l]));
      lul_log::check(values[Layers] == 16'hFFFF, $sformatf("LATE 0x%04x", values[Layers]));
      late_hits(AllLayers, 300, last);
      read_all_counters(values);
      for (int l = 0; l < Layers; l++)
        lul_log::check(values[l] == 16'hFFFF, $sformatf("DROP_L%0d 0x%04x later", l, values[l]));
      lul_log::check(values[Layers] == 16'hFFFF, $sformatf("LATE 0x%04x later", values[Layers]));
      expect_status(8'h80, "after the drops");
      expect_alarm(1'b1, "after the drops");
    endtask
  endclass

  // ==========================================================================
  // counters_overflow, counters_lapped
  // ==========================================================================

  // A road in every crossing with decision_ready_i low, so the closed
  // pointer falls behind, buffers overflow and candidates are dropped. Over
  // 200 crossings of the full orbit it stays well inside the orbit. With an
  // orbit of 16 the road builder is busy for longer than the lap distance of
  // 8 crossings, so crossings are lapped. Afterwards a road gives its word
  // again.
  class test_counters_stall extends lul_control_test;
    int orbit;
    int crossings;

    function new(lul_env env, int orbit, int crossings);
      super.new(env);
      this.orbit     = orbit;
      this.crossings = crossings;
    endfunction

    task automatic body();
      bit          [31:0] valid;
      lul_hit_t           fixed  [Layers];
      longint             at;
      int unsigned        values [AllCounters];
      int                 words;
      bit                 lapped = crossings > orbit;

      bring_up(32, 0, 1);
      if (orbit != DefaultOrbit) begin
        env.set_orbit(orbit);
        env.sync_counter();
      end
      env.write_road(6, 120, 3, 2, 1'b1);
      env.set_enable(1'b1);
      env.overflow_allowed = 1'b1;
      env.align_exact      = 1'b0;
      env.ready_percent    = 0;

      road_hits(6, AllLayers, valid, fixed);
      lul_log::check(valid == AllLayers, "testbench: road 6 misses a layer");
      every_crossing(fixed, valid, crossings);
      while (env.stimulus_pending()) env.wait_cycles(16);
      env.wait_cycles(400);
      env.ready_percent = 100;
      env.drain();

      read_all_counters(values);
      lul_log::note($sformatf(
                    "OVERFLOW %0d, DISCARD %0d, LAPPED %0d, CANDIDATES %0d, CAND_OVERFLOW %0d",
                    values[Layers+2],
                    values[Layers+3],
                    values[Layers+7],
                    values[Layers+8],
                    values[Layers+9]
                    ));
      if (lapped) begin
        env.expect_count("LAPPED", 1, 16'hFFFF);
        lul_log::check(values[Layers+7] > 0, "LAPPED 0 with the road builder busy past the lap distance");
        lul_log::check(values[Layers+3] > 0, "DISCARD 0 after lapped crossings");
      end else begin
        lul_log::check(values[Layers+7] == 0, "LAPPED with the pointer well inside the orbit");
        lul_log::check(values[Layers+3] == 0, "DISCARD with the pointer well inside the orbit");
      end
      if (!lapped) lul_log::check(values[Layers+2] > 0, "OVERFLOW 0 with full buffers");
      lul_log::check(values[Layers+9] > 0, "CAND_OVERFLOW 0 with the port stalled");
      lul_log::check(values[Layers+0] == 0 && values[Layers+1] == 0,
                     "hits dropped as late or out of order");

      words = env.sb.words.size();
      send_road(6, 32, 3, 0, at);
      env.drain();
      lul_log::check(env.sb.words.size() == words + 1, $sformatf(
                     "%0d words for the road after the stall", env.sb.words.size() - words));
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // param_faults
  // ==========================================================================

  // Parameter upsets deposited into the banks: the scrubber corrects single
  // errors and counts double ones, roads correct on the read or abort
  class test_param_faults extends lul_control_test;
    // A short interval keeps the sweeps of this test within its run time.
    localparam int Interval = 16;
    localparam int Sweep = 2 * BankWords * Interval;

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      lul_track_gen tracks = new($urandom());
      bit           shadow;
      int unsigned  value;
      int unsigned  first;
      int unsigned  refused;
      int           words;

      bring_up(8, 0, 1);
      random_roads(4);
      env.write_reg(RegScrub, 8'(Interval));
      env.set_enable(1'b1);
      shadow = !env.active_bank;

      // a single-bit error in the shadow bank is written back once
      env.inject(shadow, 10, 72'h1 << 17);
      env.wait_cycles(3 * Sweep);
      counter("SCRUB_CORRECTED", value);
      lul_log::check(value == 1, $sformatf("SCRUB_CORRECTED %0d, expected 1", value));
      counter("SCRUB_DOUBLE", value);
      lul_log::check(value == 0, $sformatf("SCRUB_DOUBLE %0d, expected 0", value));
      expect_status(8'h00, "after a scrubbed single error");

      // a double-bit error is left and found again on the next pass
      env.inject(shadow, 20, (72'h1 << 5) | (72'h1 << 60));
      env.wait_cycles(Sweep + 100);
      counter("SCRUB_DOUBLE", first);
      lul_log::check(first >= 1, "SCRUB_DOUBLE 0 after a double error");
      expect_status(8'h04, "after a double error found by the scrubber");
      env.wait_cycles(2 * Sweep);
      counter("SCRUB_DOUBLE", value);
      lul_log::check(value > first, $sformatf("SCRUB_DOUBLE %0d then %0d, the word was changed",
                                              first, value));
      counter("PARAM_DOUBLE", value);
      lul_log::check(value == 0, $sformatf("PARAM_DOUBLE %0d from the scrubber", value));

      // rewriting the bank ends it
      env.load_params(env.bank_image[shadow], 116, 0, refused);
      lul_log::check(refused == 0, "rewrite of the shadow bank refused");
      env.write_reg(RegStatus, 8'h04);
      counter("SCRUB_DOUBLE", first);
      env.wait_cycles(2 * Sweep);
      counter("SCRUB_DOUBLE", value);
      lul_log::check(value == first, $sformatf(
                     "SCRUB_DOUBLE %0d then %0d after the word was rewritten", first, value));
      expect_status(8'h00, "after the rewrite");

      // with the scrubber stopped, roads correct a single error on the read
      env.write_reg(RegScrub, 8'h00);
      env.inject(env.active_bank, 3, 72'h1 << 40);
      track_traffic(tracks, 6, 4, 12, 20);
      env.drain();
      counter("PARAM_SINGLE", first);
      lul_log::check(first >= 1, "PARAM_SINGLE 0 after roads read a single error");
      counter("ROADS_ABORTED", value);
      lul_log::check(value == 0, $sformatf("ROADS_ABORTED %0d with a single error", value));

      // then the scrubber writes it back, and roads read it clean
      env.write_reg(RegScrub, 8'(Interval));
      env.wait_cycles(2 * Sweep);
      counter("SCRUB_CORRECTED", value);
      lul_log::check(value == 2, $sformatf("SCRUB_CORRECTED %0d, expected 2", value));
      track_traffic(tracks, 4, 4, 12, 20);
      env.drain();
      counter("PARAM_SINGLE", value);
      lul_log::check(value == first, $sformatf(
                     "PARAM_SINGLE %0d then %0d after the scrubber corrected", first, value));

      // a double error read by roads aborts them
      env.param_error_mode = 1'b1;
      env.inject(env.active_bank, 0, (72'h1 << 3) | (72'h1 << 40));
      words = env.sb.words.size();
      track_traffic(tracks, 6, 4, 10, 20);
      env.drain();
      counter("ROADS_ABORTED", value);
      lul_log::check(value == env.sb.aborted_words && value >= 1, $sformatf(
                     "ROADS_ABORTED %0d, aborted words %0d", value, env.sb.aborted_words));
      counter("PARAM_DOUBLE", value);
      lul_log::check(value >= 1, "PARAM_DOUBLE 0 after roads read a double error");
      expect_status(8'h04, "after roads read a double error");

      // a clean bank, the broken one rewritten, and normal roads
      env.param_error_mode = 1'b0;
      env.install_params(weights);
      env.load_params(weights, 116, 0, refused);
      checkpoint();
      track_traffic(tracks, 6, 4, 12, 20);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // status_alarm
  // ==========================================================================

  // Each STATUS bit that traffic or a parameter upset can set raises alarm_o
  // unless masked, and a write of one clears it
  class test_status_alarm extends lul_control_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic alarm_cycle(int position, string name);
      byte unsigned bit_mask = 8'h01 << position;
      expect_status(bit_mask, name);
      expect_alarm(1'b0, {name, ", every bit masked"});
      env.set_alarm_mask(~bit_mask);
      expect_alarm(1'b1, {name, ", other bits masked"});
      env.set_alarm_mask(bit_mask);
      expect_alarm(1'b0, {name, ", its bit masked"});
      env.set_alarm_mask(8'h00);
      expect_alarm(1'b1, {name, ", no bit masked"});
      env.write_reg(RegStatus, ~bit_mask);
      expect_status(bit_mask, {name, ", after writing ones elsewhere"});
      expect_alarm(1'b1, {name, ", after writing ones elsewhere"});
      env.write_reg(RegStatus, bit_mask);
      expect_status(8'h00, {name, ", after writing its one"});
      expect_alarm(1'b0, {name, ", after writing its one"});
      env.set_alarm_mask(8'hFF);
    endtask

    task automatic body();
      byte unsigned other[ParamBytes];
      bit    [31:0] valid;
      lul_hit_t     hits [Layers];
      int           crossing;
      longint       at;
      longint       last;
      int unsigned  refused;

      bring_up(8, 0, 1);
      random_roads(4);
      env.set_enable(1'b1);
      env.set_alarm_mask(8'hFF);
      expect_alarm(1'b0, "after bring-up");

      // HIT_DROPPED
      late_hits(32'h0000_0100, 1, last);
      alarm_cycle(StHitDropped, "HIT_DROPPED");

      // RELOAD_FAILED
      env.set_crc(env.image_crc(weights) ^ 16'h8000);
      env.reload(1'b0);
      env.reload_failed_seen = 1'b0;
      alarm_cycle(StReloadFailed, "RELOAD_FAILED");
      env.set_crc(env.image_crc(weights));

      // WRITE_REFUSED: roads hold the former bank while the port is stalled
      small_image(other);
      env.load_params(other, 116, 0, refused);
      env.set_crc(env.image_crc(other));
      env.ready_percent = 0;
      for (int i = 0; i < 6; i++) begin
        send_road(i % 4, 32, 3, 0, at);
        env.wait_cycles(60);
      end
      env.wait_cycles(4000);
      env.reload(1'b1);
      env.write_reg(RegParamBase, 8'h00, 1'b0);
      alarm_cycle(StWriteRefused, "WRITE_REFUSED");
      env.ready_percent = 100;
      env.drain();

      // CAND_OVERFLOW: three events of twelve candidates
      for (int r = 0; r < 4; r++) env.write_road(r, 0, 0, 0, 1'b0);
      for (int r = 0; r < 12; r++) env.write_road(10 + r, 80, 6, 2, 1'b1);
      env.overflow_allowed = 1'b1;
      env.ready_percent    = 70;
      crossing             = env.crossing_ahead(4);
      for (int i = 0; i < 3; i++) begin
        road_hits(10, AllLayers, valid, hits);
        at       = env.schedule_event(crossing, valid, hits);
        crossing = (crossing + 2) % env.orbit;
      end
      env.drain();
      env.ready_percent = 100;
      alarm_cycle(StCandOverflow, "CAND_OVERFLOW");

      // PARAM_DOUBLE: a double error read by roads. The scrubber is stopped
      // because it would find the word again and set the bit after its clear.
      env.write_reg(RegScrub, 8'h00);
      env.param_error_mode = 1'b1;
      env.inject(env.active_bank, 2, (72'h1 << 9) | (72'h1 << 50));
      send_road(10, 32, 3, 0, at);
      env.drain();
      alarm_cycle(StParamDouble, "PARAM_DOUBLE");
      env.param_error_mode = 1'b0;
      env.install_params(weights);
      env.load_params(weights, 116, 0, refused);
      env.write_reg(RegScrub, 8'(ResetScrub));
      env.write_reg(RegStatus, 8'hFF);

      // two bits at once
      late_hits(32'h0000_0100, 1, last);
      env.set_crc(env.image_crc(weights) ^ 16'h0001);
      env.reload(1'b0);
      env.set_crc(env.image_crc(weights));
      expect_status(8'h81, "two bits");
      env.set_alarm_mask(8'h80);
      expect_alarm(1'b1, "two bits, HIT_DROPPED masked");
      env.set_alarm_mask(8'h81);
      expect_alarm(1'b0, "two bits, both masked");
      env.write_reg(RegStatus, 8'h01);
      env.set_alarm_mask(8'h01);
      expect_alarm(1'b1, "HIT_DROPPED left, RELOAD_FAILED masked");
      env.write_reg(RegStatus, 8'h80);
      expect_alarm(1'b0, "both cleared");
      env.set_alarm_mask(8'h00);
      expect_alarm(1'b0, "both cleared, no bit masked");

      checkpoint();
      track_traffic(tracks_of(), 6, 12, 12, 20);
      finish_checks();
    endtask

    function lul_track_gen tracks_of();
      lul_track_gen tracks = new($urandom());
      return tracks;
    endfunction
  endclass

  // ==========================================================================
  // i2c_standard_mode, i2c_fast_mode
  // ==========================================================================

  // Configuration, weights, traffic and the counters, all at one bus speed
  class test_i2c_speed extends lul_control_test;
    int unsigned rate;

    function new(lul_env env, int unsigned rate);
      super.new(env);
      this.rate = rate;
    endfunction

    task automatic body();
      lul_track_gen tracks = new($urandom());
      env.i2c.set_speed(rate);
      bring_up(8, 0, 1);
      random_roads(6);
      env.set_enable(1'b1);
      track_traffic(tracks, 30, 6, 12, 10);
      finish_checks();
      lul_log::note($sformatf("ran at %0d kHz", rate));
    endtask
  endclass

  // ==========================================================================
  // reset_cut_i2c
  // ==========================================================================

  // Resets that cut a write at many bits, with the rest of the transfer sent
  // after the reset, a transfer during reset, and a START and a hit in the
  // first cycle after it
  class test_reset_cut_i2c extends lul_control_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic cut_at(int cut);
      bit [7:0] bytes[5];
      bit       level;
      bytes = '{{env.i2c.address, 1'b0}, 8'h00, RegThreshold[7:0], 8'h11, 8'h05};
      env.i2c.lock.get();
      env.i2c.start();
      for (int index = 0; index < 45; index++) begin
        if (index == cut) begin
          env.apply_reset();
          lul_log::check(env.vif.sda_oe === 1'b0, $sformatf(
                         "SDA driven after a reset at bit %0d", cut));
        end
        if (index % 9 == 8) begin
          env.i2c.read_bit(level);
          if (index >= cut)
            lul_log::check(level, $sformatf(
                           "byte %0d acknowledged after a reset at bit %0d", index / 9, cut));
          else
            lul_log::check(!level, $sformatf("byte %0d not acknowledged", index / 9));
        end else env.i2c.write_bit(bytes[index/9][7-index%9]);
      end
      env.i2c.stop();
      env.i2c.lock.put();
      read_expect(RegThreshold, '{8'h80, 8'd8, 8'd0}, $sformatf("after a reset at bit %0d", cut));
    endtask

    task automatic body();
      bit           ack;
      int unsigned  value;
      lul_hit_t     hit;

      env.i2c.set_speed(0);
      env.check_identity();

      // a reset at every third bit and at every acknowledge
      for (int cut = 0; cut < 45; cut++) if (cut % 3 == 0 || cut % 9 == 8) cut_at(cut);

      // nothing is acknowledged while in reset
      fork
        begin
          @(negedge env.vif.clk);
          env.vif.rst_n <= 1'b0;
          env.wait_cycles(4000);
          @(negedge env.vif.clk);
          env.vif.rst_n <= 1'b1;
        end
        begin
          bit acks[$];
          env.wait_cycles(20);
          env.i2c.write(RegThreshold, '{8'h22}, ack, acks);
          lul_log::check(!ack, "address acknowledged in reset");
          env.i2c.probe(env.i2c.address, ack);
          lul_log::check(!ack, "address acknowledged in reset");
        end
      join
      while (env.in_reset) env.wait_cycles(1);
      read_one(RegThreshold, 8'h80, "THRESHOLD after a write in reset");

      // a START and a late hit in the first cycle after the reset
      hit          = random_hit(40);
      hit.crossing = 12'd100;
      env.apply_reset_with_first_cycle(7, hit);
      env.i2c.idle = 1'b0;
      env.i2c.lock.get();
      env.i2c.finish_start();
      env.i2c.write_byte({env.i2c.address, 1'b1}, ack);
      lul_log::check(ack, "START in the first cycle after reset not taken");
      begin
        bit [7:0] data;
        env.i2c.read_byte(1'b0, data);
      end
      env.i2c.stop();
      env.i2c.lock.put();
      env.read_counter(counter_address("", 7), value);
      lul_log::check(value == 1, $sformatf("DROP_L7 %0d, the hit of the first cycle", value));
      counter("LATE", value);
      lul_log::check(value == 1, $sformatf("LATE %0d, the hit of the first cycle", value));
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // reset_cut_traffic
  // ==========================================================================

  // A reset alone in traffic. Hits in reset and in the two cycles after it
  // are ignored, the hit of the next cycle is taken, no word comes out, and
  // every register is back at its reset value.
  class test_reset_cut_traffic extends lul_control_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      lul_track_gen tracks = new($urandom());
      int unsigned  values[AllCounters];
      byte unsigned expected[$];
      longint       release_cycle;

      bring_up(8, 0, 1);
      random_roads(6);
      env.set_enable(1'b1);
      env.ready_percent = 30;
      fork
        track_traffic(tracks, 1000, 6, 12, 10);
        begin
          lul_hit_t hit;
          longint   last;
          env.wait_cycles(6000);
          late_hits(32'h8000_0000, 1, last);
          expect_alarm(1'b1, "before the reset");
          env.stop_traffic = 1'b1;
          @(negedge env.vif.clk);
          env.vif.rst_n <= 1'b0;
          repeat (4) @(negedge env.vif.clk);
          release_cycle = env.cycle + 6;
          hit          = random_hit(90);
          hit.crossing = 12'd100;
          for (longint at = env.cycle + 2; at <= release_cycle; at++)
            for (int l = 0; l < 10; l++) env.schedule_hit(l, at, hit);
          env.schedule_hit(10, release_cycle + 1, hit);
          env.schedule_hit(11, release_cycle + 2, hit);
          env.schedule_hit(12, release_cycle + 3, hit);
          while (env.cycle < release_cycle) @(negedge env.vif.clk);
          env.vif.rst_n <= 1'b1;
          while (env.in_reset) @(posedge env.vif.clk);
        end
      join
      env.stop_traffic  = 1'b0;
      env.ready_percent = 100;
      lul_log::check(env.reset_end_cycle == release_cycle + 2, $sformatf(
                     "testbench: reset ended at cycle %0d, released at %0d",
                     env.reset_end_cycle, release_cycle));
      env.wait_cycles(3000);

      read_all_counters(values);
      foreach (values[i]) begin
        int unsigned expect_value = (i == 12 || i == Layers) ? 1 : 0;
        lul_log::check(values[i] == expect_value, $sformatf(
                       "%s %0d after the reset, expected %0d",
                       reg_entry(RegCounterBase + 16'(2 * i), env.copies).name,
                       values[i], expect_value));
      end
      for (int i = 0; i < 18; i++) expected.push_back(reg_entry(16'(i), env.copies).reset);
      expected[RegStatus] = 8'h80;
      read_expect(16'h0000, expected, "after the reset");
      env.write_reg(RegStatus, 8'h80);
      lul_log::check(env.sb.words.size() == 0, "words after the reset");

      bring_up(8, 0, 1);
      random_roads(6);
      env.set_enable(1'b1);
      track_traffic(tracks, 20, 6, 12, 10);
      env.status_cleared[StHitDropped] = 1'b1;
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // reg_header
  // ==========================================================================

  // The software header against the register table, and its addresses
  // through I2C
  class test_reg_header extends lul_control_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    function bit value_of(string name, output longint value);
      if (lul_regs_value(name, value)) return 1'b1;
      lul_log::error($sformatf("header: %s not defined", name));
      return 1'b0;
    endfunction

    function void expect_macro(string name, longint expected);
      longint value;
      if (!value_of(name, value)) return;
      lul_log::check(value == expected, $sformatf(
                     "header: %s is 0x%0x, expected 0x%0x", name, value, expected));
    endfunction

    // header address of a register, or -1
    function int address_of(string name);
      longint value;
      if (!lul_regs_value({"LUL_REG_", name}, value)) return -1;
      return int'(value);
    endfunction

    task automatic body();
      string        names[$];
      string        fields[$];
      longint       value;
      int           address;
      byte unsigned data[$];
      bit    [31:0] valid;
      longint       last;
      longint       at;

      if (!lul_regs_found()) begin
        lul_log::error("header: sw/lul_regs.h not found");
        return;
      end

      // constants and addresses against the register table
      expect_macro("LUL_I2C_ADDRESS_BASE", I2cAddressBase);
      expect_macro("LUL_COUNTER_COUNT", AllCounters);
      expect_macro("LUL_PARAM_BYTES", ParamBytes);
      for (int a = 0; a <= 16'h0010; a++) begin
        lul_reg_entry_t e = reg_entry(16'(a), env.copies);
        if (e.access == AccessNone) continue;
        expect_macro({"LUL_REG_", e.name}, a);
        if (e.access == AccessRw) expect_macro({"LUL_RESET_", e.name}, e.reset);
      end
      counter_names(names);
      foreach (names[i]) expect_macro({"LUL_REG_", names[i]}, counter_address(names[i]));
      for (int l = 0; l < Layers; l++)
        lul_log::check(lul_regs_drop_l(l) == counter_address("", l), $sformatf(
                       "header: LUL_REG_DROP_L(%0d) is %0d", l, lul_regs_drop_l(l)));
      for (int r = 0; r < Roads; r++)
        for (int b = 0; b < 4; b++)
          lul_log::check(lul_regs_road(r, b) == RegRoadBase + 4 * r + b, $sformatf(
                         "header: LUL_REG_ROAD(%0d, %0d) is %0d", r, b, lul_regs_road(r, b)));
      for (int a = 0; a < ParamBytes; a++)
        lul_log::check(lul_regs_param(a) == RegParamBase + a, $sformatf(
                       "header: LUL_REG_PARAM(%0d) is %0d", a, lul_regs_param(a)));
      if (lul_regs_value("LUL_RESET_ROAD", value))
        lul_log::check(value == 0, $sformatf("header: LUL_RESET_ROAD is %0d", value));
      else lul_log::note("header: LUL_RESET_ROAD not defined, the road table resets to zero");
      if (lul_regs_value("LUL_RESET_PARAM", value))
        lul_log::check(value == 0, $sformatf("header: LUL_RESET_PARAM is %0d", value));
      else lul_log::note("header: LUL_RESET_PARAM not defined, the banks reset to zero");

      // field masks
      fields = '{"CONTROL_ENABLE", "CONTROL_RELOAD", "CONTROL_CLEAR"};
      foreach (fields[i]) expect_macro({"LUL_", fields[i]}, 1 << i);
      fields = '{"STATUS_RELOAD_FAILED", "STATUS_WRITE_REFUSED", "STATUS_PARAM_DOUBLE",
                 "STATUS_UNCORRECTABLE", "STATUS_INPUT_ERROR", "STATUS_CONFIG_ERROR",
                 "STATUS_CAND_OVERFLOW", "STATUS_HIT_DROPPED"};
      foreach (fields[i]) expect_macro({"LUL_", fields[i]}, 1 << i);
      fields = '{"BANK_ACTIVE", "BANK_VALID", "BANK_CHECK", "BANK_HELD"};
      foreach (fields[i]) expect_macro({"LUL_", fields[i]}, 1 << i);

      // the block answers at the header's address
      if (lul_regs_value("LUL_I2C_ADDRESS_BASE", value)) begin
        env.i2c.address = 7'(value) | 7'(I2cAddressSel);
        env.check_identity();
        env.i2c.address = I2cAddressBase | 7'(I2cAddressSel);
      end

      // reset values read at the header's addresses
      for (int a = 0; a <= 16'h0010; a++) begin
        lul_reg_entry_t e = reg_entry(16'(a), env.copies);
        if (e.access == AccessNone || address_of(e.name) < 0) continue;
        read_one(16'(address_of(e.name)), e.reset, {"reset value at LUL_REG_", e.name});
      end

      // writes at the header's addresses read back at the table's
      begin
        string        rw_names [$] = '{"ALARM_MASK", "THRESHOLD", "MIN_HITS", "MIN_HT", "WINDOW",
                                      "SCRUB", "CRC_LO", "CRC_HI"};
        byte unsigned rw_values[$] = '{8'h3C, 8'h42, 8'd17, 8'd3, 8'd5, 8'd7, 8'h21, 8'h43};
        foreach (rw_names[i]) begin
          if (address_of(rw_names[i]) < 0) continue;
          write_one(16'(address_of(rw_names[i])), rw_values[i], 1'b1, {"LUL_REG_", rw_names[i]});
        end
        read_expect(RegAlarmMask, '{8'h3C, 8'h42, 8'd17, 8'd3, 8'd5}, "written at header addresses");
        read_expect(RegCrcLo, '{8'h21, 8'h43, 8'd7}, "written at header addresses");
        if (address_of("ORBIT_LO") >= 0 && address_of("ORBIT_HI") >= 0) begin
          write_one(16'(address_of("ORBIT_LO")), 8'hB8, 1'b1, "LUL_REG_ORBIT_LO");
          write_one(16'(address_of("ORBIT_HI")), 8'h0B, 1'b1, "LUL_REG_ORBIT_HI");
          read_expect(RegOrbitLo, '{8'hB8, 8'h0B}, "ORBIT written at header addresses");
        end
        env.set_orbit(DefaultOrbit);
        env.configure(threshold, 8, 0, 1);
        env.write_reg(RegScrub, 8'(ResetScrub));
        env.set_alarm_mask(8'h00);
        for (int b = 0; b < 4; b++)
          if (lul_regs_road(9, b) >= 0)
            write_one(16'(lul_regs_road(9, b)), 8'(b + 1), 1'b1, "LUL_REG_ROAD(9, b)");
        read_expect(RegRoadBase + 16'(4 * 9), '{8'd1, 8'd2, 8'd3, 8'd4 & 8'h01},
                    "ROAD_9 written at header addresses");
        env.write_road(9, 0, 0, 0, 1'b0);
      end
      for (int k = 0; k < 5; k++) begin
        int a = (k * 115) % ParamBytes;
        if (lul_regs_param(a) < 0) continue;
        write_one(16'(lul_regs_param(a)), 8'(a ^ 8'h5A), 1'b1, "LUL_REG_PARAM(a)");
        read_one(RegParamBase + 16'(a), 8'(a ^ 8'h5A), "PARAM written at a header address");
      end

      // counters at the header's addresses: layer l drops l + 1 hits
      bring_up(8, 0, 1);
      at = env.cycle + 6;
      for (int k = 0; k < Layers; k++)
        for (int l = k; l < Layers; l++) env.schedule_hit(l, at + k, late_hit());
      env.wait_until(at + Layers + 4);
      for (int l = 0; l < Layers; l++) begin
        int unsigned count;
        if (lul_regs_drop_l(l) < 0) continue;
        env.read_counter(16'(lul_regs_drop_l(l)), count);
        lul_log::check(count == l + 1, $sformatf("DROP_L at LUL_REG_DROP_L(%0d) reads %0d", l,
                                                 count));
      end
      if (address_of("LATE") >= 0) begin
        int unsigned count;
        env.read_counter(16'(address_of("LATE")), count);
        lul_log::check(count == 528, $sformatf("LUL_REG_LATE reads %0d, expected 528", count));
      end
      if (address_of("STATUS") >= 0 && lul_regs_value("LUL_STATUS_HIT_DROPPED", value)) begin
        read_one(16'(address_of("STATUS")), 8'(value), "STATUS at LUL_REG_STATUS");
        write_one(16'(address_of("STATUS")), 8'(value), 1'b1, "LUL_STATUS_HIT_DROPPED");
        read_one(RegStatus, 8'h00, "STATUS after a write of LUL_STATUS_HIT_DROPPED");
        env.status_cleared[StHitDropped] = 1'b1;
      end
      if (address_of("BANK") >= 0 && lul_regs_value("LUL_BANK_VALID", value)) begin
        longint active;
        if (lul_regs_value("LUL_BANK_ACTIVE", active))
          read_one(16'(address_of("BANK")), 8'(value | active), "BANK at LUL_REG_BANK");
      end
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // Factory
  // ==========================================================================

  class lul_control_test_factory;
    static function lul_test create(string name, lul_env env);
      test_reg_sweep          reg_sweep;
      test_i2c_corners        i2c_corners;
      test_counters_hits      counters_hits;
      test_counter_saturation counter_saturation;
      test_counters_stall     counters_stall;
      test_param_faults       param_faults;
      test_status_alarm       status_alarm;
      test_i2c_speed          i2c_speed;
      test_reset_cut_i2c      reset_cut_i2c;
      test_reset_cut_traffic  reset_cut_traffic;
      test_reg_header         reg_header;
      test_reg_random         reg_random;
      test_reg_pointer        reg_pointer;
      case (name)
        "reg_pointer": begin
          reg_pointer = new(env);
          return reg_pointer;
        end
        "reg_random": begin
          reg_random = new(env);
          return reg_random;
        end
        "reg_header": begin
          reg_header = new(env);
          return reg_header;
        end
        "counters_hits": begin
          counters_hits = new(env);
          return counters_hits;
        end
        "counter_saturation": begin
          counter_saturation = new(env);
          return counter_saturation;
        end
        "counters_overflow": begin
          counters_stall = new(env, DefaultOrbit, 200);
          return counters_stall;
        end
        "counters_lapped": begin
          counters_stall = new(env, 16, 400);
          return counters_stall;
        end
        "param_faults": begin
          param_faults = new(env);
          return param_faults;
        end
        "status_alarm": begin
          status_alarm = new(env);
          return status_alarm;
        end
        "i2c_standard_mode": begin
          i2c_speed = new(env, 100);
          return i2c_speed;
        end
        "i2c_fast_mode": begin
          i2c_speed = new(env, 400);
          return i2c_speed;
        end
        "reset_cut_i2c": begin
          reset_cut_i2c = new(env);
          return reset_cut_i2c;
        end
        "reset_cut_traffic": begin
          reset_cut_traffic = new(env);
          return reset_cut_traffic;
        end
        "i2c_corners": begin
          i2c_corners = new(env);
          return i2c_corners;
        end
        "reg_sweep": begin
          reg_sweep = new(env);
          return reg_sweep;
        end
        default: return null;
      endcase
    endfunction
  endclass

endpackage
