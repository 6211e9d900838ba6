// ============================================================================
// tb_i2c.sv : I2C target and register file driven over the bus
// ============================================================================

module tb_i2c;
  import lul_pkg::*;

  localparam lul_cfg_t Cfg = LulCfgBarrel;
  localparam logic [2:0] AddressSel = 3'b101;
  localparam logic [6:0] TargetAddress = {4'b1010, AddressSel};
  localparam real GlitchWidth = 30.0;  // under the four-cycle filter
  localparam int unsigned MaxCheck = 64;

  // register addresses
  localparam int unsigned AddrId = 'h0000;
  localparam int unsigned AddrControl = 'h0004;
  localparam int unsigned AddrStatus = 'h0005;
  localparam int unsigned AddrBank = 'h0006;
  localparam int unsigned AddrAlarmMask = 'h0007;
  localparam int unsigned AddrThreshold = 'h0008;
  localparam int unsigned AddrMinHits = 'h0009;
  localparam int unsigned AddrMinHt = 'h000A;
  localparam int unsigned AddrWindow = 'h000B;
  localparam int unsigned AddrOrbitLo = 'h000C;
  localparam int unsigned AddrOrbitHi = 'h000D;
  localparam int unsigned AddrCrcLo = 'h000E;
  localparam int unsigned AddrCrcHi = 'h000F;
  localparam int unsigned AddrScrub = 'h0010;
  localparam int unsigned AddrDrop = 'h0100;
  localparam int unsigned AddrLate = 'h0140;
  localparam int unsigned AddrOrder = 'h0142;
  localparam int unsigned AddrOverflow = 'h0144;
  localparam int unsigned AddrDiscard = 'h0146;
  localparam int unsigned AddrFlush = 'h0148;
  localparam int unsigned AddrFifoEcc = 'h014A;
  localparam int unsigned AddrFifoCorrected = 'h014C;
  localparam int unsigned AddrLapped = 'h014E;
  localparam int unsigned AddrCandidates = 'h0150;
  localparam int unsigned AddrDecisions = 'h0162;
  localparam int unsigned AddrScrubCorrected = 'h016A;
  localparam int unsigned AddrScrubDouble = 'h016C;
  localparam int unsigned AddrConfigParity = 'h016E;
  localparam int unsigned CounterBytes = 'h70;
  localparam int unsigned AddrRoad = 'h0400;
  localparam int unsigned AddrParam = 'h0800;

  // ==========================================================================
  // Bus, devices and models of the neighbours
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // The clock period is 10 time units, 12.5 ns at 80 MHz, and bus times are
  // given in nanoseconds.
  localparam real UnitsPerNs = 0.8;

  always #5 clk = ~clk;

  task automatic wait_ns(real time_ns);
    #(time_ns * UnitsPerNs);
  endtask

  // Open drain: a line is low while anyone pulls it. A glitch inverts the line.
  logic controller_scl_low = 1'b0;
  logic controller_sda_low = 1'b0;
  logic scl_glitch = 1'b0;
  logic sda_glitch = 1'b0;
  logic sda_oe;
  wire  scl_bus = !controller_scl_low ^ scl_glitch;
  wire  sda_bus = !(controller_sda_low || sda_oe) ^ sda_glitch;

  // A slow falling SCL edge reaches the target late, so SDA changed with a
  // zero hold time moves before the target sees SCL low.
  real  scl_fall_lag = 0.0;
  logic scl_target = 1'b1;

  always @(scl_bus) begin
    if (scl_bus || scl_fall_lag == 0.0) scl_target = scl_bus;
    else scl_target <= #(scl_fall_lag * UnitsPerNs) scl_bus;
  end

  lul_reg_req_t                     reg_req;
  lul_reg_rsp_t                     reg_rsp;
  lul_config_t                      config_q;
  logic                             config_error;
  logic                             refresh = 1'b0;
  logic                             reload;
  lul_road_write_t                  road_write;
  logic                             road_write_ready = 1'b1;
  logic            [           5:0] road_read_index;
  lul_road_t                        road_read;
  lul_param_req_t                   param_req;
  lul_param_rsp_t                   param_rsp;
  lul_status_t                      status;
  lul_status_t                      status_drive = '0;
  logic                             alarm;

  logic            [     Slots-1:0] slot_busy = '0;
  logic            [     Slots-1:0] slot_bank = '0;
  logic                             bank_active;
  logic                             bank_valid;
  logic                             checking;
  logic                             shadow_held;
  logic                             reload_done;
  logic                             reload_failed;
  logic                             write_refused;
  logic                             fetch_single;
  logic                             fetch_double;
  logic                             scrub_corrected;
  logic                             scrub_double;
  logic                             scrub_tick;
  lul_fetch_rsp_t  [Cfg.copies-1:0] fetch_rsp;

  lul_i2c_target #(
      .Cfg      (Cfg),
      .reg_req_t(lul_reg_req_t),
      .reg_rsp_t(lul_reg_rsp_t)
  ) u_target (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .scl_i        (scl_target),
      .sda_i        (sda_bus),
      .sda_oe_o     (sda_oe),
      .address_sel_i(AddressSel),
      .reg_req_o    (reg_req),
      .reg_rsp_i    (reg_rsp)
  );

  lul_regfile #(
      .Cfg         (Cfg),
      .reg_req_t   (lul_reg_req_t),
      .reg_rsp_t   (lul_reg_rsp_t),
      .param_req_t (lul_param_req_t),
      .param_rsp_t (lul_param_rsp_t),
      .road_write_t(lul_road_write_t)
  ) u_regfile (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .refresh_i         (refresh),
      .reg_req_i         (reg_req),
      .reg_rsp_o         (reg_rsp),
      .config_o          (config_q),
      .config_error_o    (config_error),
      .reload_o          (reload),
      .road_write_o      (road_write),
      .road_write_ready_i(road_write_ready),
      .road_read_index_o (road_read_index),
      .road_read_i       (road_read),
      .param_req_o       (param_req),
      .param_rsp_i       (param_rsp),
      .status_i          (status),
      .alarm_o           (alarm)
  );

  lul_param_store #(
      .Cfg        (Cfg),
      .fetch_req_t(lul_fetch_req_t),
      .fetch_rsp_t(lul_fetch_rsp_t),
      .param_req_t(lul_param_req_t),
      .param_rsp_t(lul_param_rsp_t)
  ) u_param_store (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .refresh_i      (1'b0),
      .fetch_i        ('0),
      .fetch_o        (fetch_rsp),
      .host_req_i     (param_req),
      .host_rsp_o     (param_rsp),
      .reload_i       (reload),
      .crc_expected_i (config_q.crc_expected),
      .scrub_tick_i   (scrub_tick),
      .slot_busy_i    (slot_busy),
      .slot_bank_i    (slot_bank),
      .bank_active_o  (bank_active),
      .bank_valid_o   (bank_valid),
      .checking_o     (checking),
      .shadow_held_o  (shadow_held),
      .reload_done_o  (reload_done),
      .reload_failed_o(reload_failed),
      .write_refused_o(write_refused),
      .fetch_single_o (fetch_single),
      .fetch_double_o (fetch_double),
      .scrub_corrected_o(scrub_corrected),
      .scrub_double_o (scrub_double)
  );

  // An increment of DECISIONS in the cycle of a CLEAR write, or one cycle later.
  typedef enum int {
    ClashNone,
    ClashSame,
    ClashNext
  } clash_e;

  clash_e clash_mode = ClashNone;
  logic   clear_seen;
  logic   clear_seen_q = 1'b0;
  logic   clash_pulse;

  assign clear_seen = reg_req.valid && reg_req.write && reg_req.addr == 16'(AddrControl)
                    && reg_req.wdata[2];
  assign clash_pulse = (clash_mode == ClashSame && clear_seen)
                     || (clash_mode == ClashNext && clear_seen_q);

  always @(posedge clk) clear_seen_q <= clear_seen;

  always_comb begin
    status               = status_drive;
    status.decision_sent = status_drive.decision_sent | clash_pulse;
    status.reload_done   = reload_done;
    status.reload_failed = reload_failed;
    status.write_refused = write_refused;
    status.param_double  = fetch_double;
    status.param_single  = fetch_single;
    status.scrub_corrected = status_drive.scrub_corrected | scrub_corrected;
    status.scrub_double  = status_drive.scrub_double | scrub_double;
    status.bank_active   = bank_active;
    status.bank_valid    = bank_valid;
    status.checking      = checking;
    status.shadow_held   = shadow_held;
  end

  // Scrub tick every SCRUB cycles as in the top, none at 0. The refresh
  // strobe comes every 64 cycles, more often than in the top.
  localparam int unsigned RefreshPeriod = 64;

  int unsigned refresh_count = 0;
  int unsigned scrub_count = 0;

  assign scrub_tick = (config_q.scrub_interval != 0) && (scrub_count + 1 >= config_q.scrub_interval);

  always @(posedge clk) begin
    refresh_count <= (refresh_count == RefreshPeriod - 1) ? 0 : refresh_count + 1;
    refresh       <= (refresh_count == RefreshPeriod - 1);
    scrub_count   <= (scrub_count + 1 >= ((config_q.scrub_interval == 0) ? 256
                                                                          : config_q.scrub_interval))
                     ? 0 : scrub_count + 1;
  end

  // road builder: table of committed entries, writes taken while ready
  lul_road_t road_table[Roads];
  int unsigned road_writes_taken = 0;
  int unsigned road_parity_errors = 0;

  initial foreach (road_table[r]) road_table[r] = '0;

  always @(posedge clk) begin
    if (rst_n && road_write.valid && road_write_ready) begin
      road_table[road_write.index] <= road_write.entry;
      road_writes_taken++;
      if (^road_write.entry) road_parity_errors++;
    end
  end

  assign road_read = road_table[road_read_index];

  // ==========================================================================
  // Checks and models
  // ==========================================================================

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // The target may move SDA only while SCL is low.
  int unsigned sda_high_phase_changes = 0;

  always @(sda_oe) begin
    if (rst_n && scl_bus) sda_high_phase_changes++;
  end

  // road write held with stable contents until taken
  int unsigned road_write_unstable = 0;
  lul_road_write_t road_write_last;

  always @(posedge clk) begin
    if (rst_n && road_write_last.valid && road_write != road_write_last) road_write_unstable++;
    road_write_last <= (road_write.valid && !road_write_ready) ? road_write : '0;
  end

  lul_config_t       model_config;
  logic        [7:0] model_status = '0;
  int unsigned       model_counter       [int unsigned];
  logic        [7:0] model_bank          [2]            [ParamBytes];
  logic              model_active = 1'b0;
  int unsigned       model_pointer = 0;

  function automatic void reset_models();
    model_config = '{
        enable: 1'b0,
        threshold: 8'h80,
        min_hits: 6'd8,
        min_ht: 6'd0,
        window: 3'd1,
        orbit_length: 12'd3564,
        crc_expected: 16'h0000,
        alarm_mask: 8'h00,
        scrub_interval: 8'd255
    };
    for (int unsigned l = 0; l < Layers; l++) model_counter[AddrDrop+2*l] = 0;
    for (int unsigned a = AddrLate; a < AddrDrop + CounterBytes; a += 2) model_counter[a] = 0;
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned a = 0; a < ParamBytes; a++) model_bank[b][a] = '0;
    end
  endfunction

  function automatic void count(int unsigned addr, int unsigned amount);
    model_counter[addr] = (model_counter[addr] + amount > 'hFFFF) ? 'hFFFF
                                                                 : model_counter[addr] + amount;
  endfunction

  function automatic int unsigned ones(logic [Layers-1:0] bits);
    int unsigned total = 0;
    for (int unsigned i = 0; i < Layers; i++) total += bits[i];
    return total;
  endfunction

  // Counters and STATUS as the register map defines them.
  function automatic void model_pulse(lul_status_t s);
    lul_ingest_events_t e = s.ingest;
    for (int unsigned l = 0; l < Layers; l++) begin
      count(AddrDrop + 2 * l,
            e.late[l] + e.order[l] + e.overflow[l] + e.discard[l] + e.flush[l] + e.ecc_error[l]);
    end
    count(AddrLate, ones(e.late));
    count(AddrOrder, ones(e.order));
    count(AddrOverflow, ones(e.overflow));
    count(AddrDiscard, ones(e.discard));
    count(AddrFlush, ones(e.flush));
    count(AddrFifoEcc, ones(e.ecc_error));
    count(AddrFifoCorrected, ones(e.corrected));
    count(AddrLapped, e.lapped);
    count('h0150, s.cand_accepted);
    count('h0152, s.cand_overflow);
    count('h0154, s.event_parity);
    count('h0156, s.road_done);
    count('h0158, s.road_aborted);
    count('h015A, s.mismatch);
    count('h015C, s.param_double);
    count('h015E, s.param_single);
    count('h0160, s.input_error);
    count('h0162, s.decision_sent);
    count('h0164, s.corrected_first);
    count('h0166, s.corrected_second);
    count('h0168, s.double_fault);
    count(AddrScrubCorrected, s.scrub_corrected);
    count(AddrScrubDouble, s.scrub_double);
    count(AddrConfigParity, s.road_error);
    model_status[2] |= s.param_double | s.scrub_double;
    model_status[3] |= s.uncorrectable;
    model_status[4] |= s.input_error;
    model_status[5] |= s.road_error;
    model_status[6] |= s.cand_overflow;
    model_status[7] |= |{e.late, e.order, e.overflow, e.discard, e.flush, e.ecc_error};
  endfunction

  task automatic pulse(lul_status_t s);
    @(negedge clk);
    status_drive = s;
    @(negedge clk);
    status_drive = '0;
    model_pulse(s);
  endtask

  function automatic lul_status_t random_status();
    lul_status_t s = '0;
    s.ingest.late = $urandom & $urandom;
    s.ingest.order = $urandom & $urandom & $urandom;
    s.ingest.overflow = $urandom & $urandom & $urandom;
    s.ingest.discard = $urandom & $urandom;
    s.ingest.flush = $urandom & $urandom & $urandom;
    s.ingest.ecc_error = $urandom & $urandom & $urandom & $urandom;
    s.ingest.corrected = $urandom & $urandom;
    s.ingest.lapped = 1'($urandom);
    {s.scrub_corrected, s.scrub_double, s.road_error} = 3'($urandom) & 3'($urandom);
    {s.event_parity, s.cand_accepted, s.cand_overflow, s.road_done, s.road_aborted,
     s.mismatch, s.input_error, s.decision_sent} = 8'($urandom);
    {s.corrected_first, s.corrected_second, s.double_fault, s.uncorrectable} = 4'($urandom);
    return s;
  endfunction

  function automatic logic [15:0] crc_bank(logic bank);
    logic [15:0] crc = 16'hFFFF;
    for (int unsigned a = 0; a < ParamBytes; a++) begin
      crc ^= {model_bank[bank][a], 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
    end
    return crc;
  endfunction

  // ==========================================================================
  // Bus controller
  // ==========================================================================

  typedef struct {
    real low;          // SCL low
    real high;         // SCL high
    real hold;         // SDA change after the falling SCL edge
    real setup_start;  // SCL high before a repeated START
    real hold_start;   // SDA low before SCL falls after START
    real setup_stop;   // SCL high before STOP
    real bus_free;     // idle after STOP
  } bus_timing_t;

  // 1 MHz keeps most of the run short, the two standard modes run once each.
  localparam bus_timing_t TimingQuick = '{600.0, 400.0, 100.0, 400.0, 400.0, 400.0, 600.0};
  localparam bus_timing_t TimingFast = '{1300.0, 1200.0, 0.0, 600.0, 600.0, 600.0, 1300.0};
  localparam bus_timing_t TimingStandard = '{4700.0, 5300.0, 300.0, 4700.0, 4000.0, 4000.0, 4700.0};

  bus_timing_t timing = TimingQuick;
  bit          glitches = 1'b0;

  task automatic glitch(ref logic line);
    line = 1'b1;
    wait_ns(GlitchWidth);
    line = 1'b0;
  endtask

  // Spikes in the middle of each phase: SCL high while low, SDA and SCL low
  // while high, each shorter than the filter.
  task automatic low_phase();
    if (glitches) begin
      wait_ns(timing.low / 2 - timing.hold);
      glitch(scl_glitch);
      wait_ns(timing.low / 2 - GlitchWidth);
    end else begin
      wait_ns(timing.low - timing.hold);
    end
  endtask

  task automatic high_phase(output bit value);
    if (glitches) begin
      wait_ns(timing.high / 4);
      glitch(sda_glitch);
      wait_ns(timing.high / 4 - GlitchWidth);
      value = sda_bus;
      glitch(scl_glitch);
      wait_ns(timing.high / 2 - GlitchWidth);
    end else begin
      wait_ns(timing.high / 2);
      value = sda_bus;
      wait_ns(timing.high / 2);
    end
  endtask

  task automatic bus_start();
    if (controller_scl_low) begin
      wait_ns(timing.hold);
      controller_sda_low = 1'b0;
      wait_ns(timing.low - timing.hold);
      controller_scl_low = 1'b0;
      wait_ns(timing.setup_start);
    end
    controller_sda_low = 1'b1;
    wait_ns(timing.hold_start);
    controller_scl_low = 1'b1;
  endtask

  task automatic bus_stop();
    wait_ns(timing.hold);
    controller_sda_low = 1'b1;
    wait_ns(timing.low - timing.hold);
    controller_scl_low = 1'b0;
    wait_ns(timing.setup_stop);
    controller_sda_low = 1'b0;
    wait_ns(timing.bus_free);
  endtask

  task automatic bus_bit(bit value, output bit seen);
    wait_ns(timing.hold);
    controller_sda_low = !value;
    low_phase();
    controller_scl_low = 1'b0;
    high_phase(seen);
    controller_scl_low = 1'b1;
  endtask

  task automatic write_byte(logic [7:0] value, output bit ack);
    bit seen;
    for (int i = 7; i >= 0; i--) bus_bit(value[i], seen);
    bus_bit(1'b1, seen);
    ack = !seen;
  endtask

  task automatic read_byte(output logic [7:0] value, input bit ack);
    bit seen;
    for (int i = 7; i >= 0; i--) begin
      bus_bit(1'b1, seen);
      value[i] = seen;
    end
    bus_bit(!ack, seen);
  endtask

  // Address and pointer phase, all acknowledged.
  task automatic pointer_phase(int unsigned addr, string what);
    bit ack;
    bus_start();
    write_byte({TargetAddress, 1'b0}, ack);
    check(ack, {what, ": address not acknowledged"});
    write_byte(8'(addr >> 8), ack);
    check(ack, {what, ": pointer high byte not acknowledged"});
    write_byte(8'(addr), ack);
    check(ack, {what, ": pointer low byte not acknowledged"});
    model_pointer = addr;
  endtask

  task automatic bus_write(int unsigned addr, logic [7:0] data[$], output bit acks[$]);
    bit ack;
    pointer_phase(addr, $sformatf("write at 0x%04h", addr));
    acks = {};
    foreach (data[i]) begin
      write_byte(data[i], ack);
      acks.push_back(ack);
      model_pointer++;
    end
    bus_stop();
  endtask

  task automatic read_data(int unsigned count, output logic [7:0] data[$]);
    logic [7:0] value;
    data = {};
    for (int unsigned i = 0; i < count; i++) begin
      read_byte(value, i + 1 < count);
      data.push_back(value);
      model_pointer++;
    end
    bus_stop();
  endtask

  task automatic bus_read(int unsigned addr, int unsigned count, output logic [7:0] data[$]);
    bit ack;
    pointer_phase(addr, $sformatf("read at 0x%04h", addr));
    bus_start();
    write_byte({TargetAddress, 1'b1}, ack);
    check(ack, "read address not acknowledged");
    read_data(count, data);
  endtask

  task automatic bus_read_current(int unsigned count, output logic [7:0] data[$]);
    bit ack;
    bus_start();
    write_byte({TargetAddress, 1'b1}, ack);
    check(ack, "read address not acknowledged");
    read_data(count, data);
  endtask

  task automatic write_reg(int unsigned addr, logic [7:0] value, bit expect_ack);
    bit acks[$];
    bus_write(addr, '{value}, acks);
    check(acks[0] == expect_ack, $sformatf(
          "write 0x%02h at 0x%04h: ack %0b, expected %0b", value, addr, acks[0], expect_ack));
  endtask

  task automatic expect_reg(int unsigned addr, logic [7:0] expected, string what);
    logic [7:0] data[$];
    bus_read(addr, 1, data);
    check(data[0] === expected, $sformatf(
          "%s: 0x%04h reads 0x%02h, expected 0x%02h", what, addr, data[0], expected));
  endtask

  typedef logic [7:0] bytes_t[$];
  typedef bit acks_t[$];

  function automatic bit same(bytes_t data, bytes_t expected);
    return data == expected;
  endfunction

  function automatic bit same_acks(acks_t acks, acks_t expected);
    return acks == expected;
  endfunction

  function automatic lul_road_t road_entry(logic [7:0] base, logic [7:0] slope,
                                           logic [3:0] half_width, logic enable);
    lul_road_t entry = '{
        parity: 1'b0,
        enable: enable,
        half_width: half_width,
        slope: slope,
        base: base
    };
    entry.parity = ^entry;
    return entry;
  endfunction

  function automatic void check_config(string what);
    check(config_q === model_config, $sformatf(
          "%s: configuration %p, expected %p", what, config_q, model_config));
  endfunction

  task automatic check_counters(string what);
    logic [7:0] data[$];
    int unsigned errors = 0;
    bus_read(AddrDrop, CounterBytes + 4, data);
    foreach (model_counter[addr]) begin
      int unsigned offset = addr - AddrDrop;
      if ({data[offset+1], data[offset]} !== 16'(model_counter[addr])) begin
        errors++;
        $display("counter 0x%04h reads 0x%04h, expected 0x%04h", addr, {
                 data[offset+1], data[offset]}, model_counter[addr]);
      end
    end
    check(errors == 0, {what, ": counters"});
    check({data[CounterBytes], data[CounterBytes+1], data[CounterBytes+2], data[CounterBytes+3]}
          == '0, {what, ": unmapped counter slots"});
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_identity();
    logic [7:0] data[$];
    bus_read(AddrId, 4, data);
    check(data[0] == 8'h4C && data[1] == 8'h01 && data[2] == 8'(Cfg.copies) && data[3] == 8'h00,
          $sformatf("ID, VERSION, BUILD and a gap read %p", data));
    bus_read(AddrControl, 13, data);
    check(same(
          data,
          '{8'h00, 8'h00, 8'h00, 8'h00, 8'h80, 8'd8, 8'd0, 8'd1, 8'hEC, 8'h0D, 8'h00, 8'h00, 8'd255}
          ), $sformatf("reset values read %p", data));
    check_config("reset");
  endtask

  // Burst writes, refusals with the pointer still moving, reads from the
  // current pointer.
  task automatic test_config();
    bit         acks[$];
    logic [7:0] data[$];

    bus_write(AddrThreshold, '{8'h90, 8'd12, 8'd3}, acks);
    check(same_acks(acks, '{1'b1, 1'b1, 1'b1}), "burst write acknowledged");
    model_config.threshold = 8'h90;
    model_config.min_hits  = 6'd12;
    model_config.min_ht    = 6'd3;
    check_config("burst write");

    write_reg(AddrMinHits, 8'd0, 1'b0);
    write_reg(AddrMinHits, 8'd33, 1'b0);
    write_reg(AddrMinHits, 8'd32, 1'b1);
    model_config.min_hits = 6'd32;
    write_reg(AddrMinHt, 8'd33, 1'b0);
    write_reg(AddrMinHt, 8'd32, 1'b1);
    model_config.min_ht = 6'd32;
    write_reg(AddrWindow, 8'd0, 1'b0);
    write_reg(AddrWindow, 8'd8, 1'b0);
    write_reg(AddrWindow, 8'd7, 1'b1);
    model_config.window = 3'd7;
    write_reg(AddrScrub, 8'd200, 1'b1);
    model_config.scrub_interval = 8'd200;
    check_config("single writes");

    // read-only and unmapped bytes
    write_reg(AddrId, 8'h00, 1'b0);
    write_reg('h0003, 8'h01, 1'b0);
    write_reg(AddrBank, 8'h01, 1'b0);
    write_reg(AddrLate, 8'h01, 1'b0);
    write_reg('h0011, 8'h01, 1'b0);
    write_reg('h0200, 8'h01, 1'b0);
    write_reg(AddrParam + ParamBytes, 8'h01, 1'b0);
    expect_reg('h0011, 8'h00, "unmapped");
    expect_reg(AddrParam + ParamBytes, 8'h00, "past the window");
    check_config("refused writes");

    // a refused byte still moves the pointer
    bus_write(AddrMinHits, '{8'd0, 8'd20, 8'd5}, acks);
    check(same_acks(acks, '{1'b0, 1'b1, 1'b1}), $sformatf("burst with a refused byte acked %p", acks
          ));
    model_config.min_ht = 6'd20;
    model_config.window = 3'd5;
    check_config("burst with a refused byte");

    // read without a pointer phase
    bus_read(AddrThreshold, 2, data);
    check(same(data, '{8'h90, 8'd32}), "read of THRESHOLD and MIN_HITS");
    bus_read_current(3, data);
    check(same(data, '{8'd20, 8'd5, 8'hEC}), $sformatf("read from the current pointer %p", data));
    check(model_pointer == AddrOrbitHi, "pointer model");
  endtask

  task automatic test_staged();
    write_reg(AddrOrbitLo, 8'h10, 1'b1);
    check_config("orbit low byte staged");
    expect_reg(AddrOrbitLo, 8'hEC, "staged byte not visible");
    write_reg(AddrOrbitHi, 8'h00, 1'b1);
    model_config.orbit_length = 12'd16;
    check_config("orbit committed");
    write_reg(AddrOrbitLo, 8'h0F, 1'b1);
    write_reg(AddrOrbitHi, 8'h00, 1'b0);
    check_config("orbit below 16 refused");
    begin
      bit acks[$];
      bus_write(AddrOrbitLo, '{8'hAC, 8'h0D}, acks);
      check(same_acks(acks, '{1'b1, 1'b1}), "orbit burst acknowledged");
    end
    model_config.orbit_length = 12'd3500;
    check_config("orbit burst");
    expect_reg(AddrOrbitHi, 8'h0D, "orbit high byte");

    write_reg(AddrCrcLo, 8'h34, 1'b1);
    check_config("CRC low byte staged");
    write_reg(AddrCrcHi, 8'h12, 1'b1);
    model_config.crc_expected = 16'h1234;
    check_config("CRC committed");
    expect_reg(AddrCrcLo, 8'h34, "CRC low byte");
  endtask

  // Pointer wrap, a transfer cut after the pointer high byte, staged bytes kept
  // after a commit and road bytes staged for one road and committed for another.
  task automatic test_pointer_corners();
    bit         ack;
    bit         acks[$];
    logic [7:0] data[$];

    bus_write('hFFFF, '{8'h00, 8'h00}, acks);
    check(same_acks(acks, '{1'b0, 1'b0}), $sformatf("writes at 0xFFFF and 0x0000 acked %p", acks));
    bus_read_current(1, data);
    check(data[0] == 8'h01, $sformatf("pointer wrapped to 0x0001 reads 0x%02h", data[0]));

    bus_read(AddrThreshold, 1, data);
    bus_start();
    write_byte({TargetAddress, 1'b0}, ack);
    write_byte(8'h04, ack);
    check(ack, "pointer high byte acknowledged");
    bus_stop();
    bus_read_current(1, data);
    check(data[0] == 8'(model_config.min_hits), $sformatf(
          "pointer kept after a transfer cut after its high byte, read 0x%02h", data[0]));

    write_reg(AddrCrcLo, 8'h34, 1'b1);
    write_reg(AddrCrcHi, 8'h12, 1'b1);
    write_reg(AddrCrcHi, 8'h56, 1'b1);
    model_config.crc_expected = 16'h5634;
    check_config("CRC_HI alone commits the kept low byte");

    bus_write(AddrRoad + 4 * 10, '{8'h21, 8'hFE, 8'hF5}, acks);
    check(same_acks(acks, '{1'b1, 1'b1, 1'b1}), "road 10 bytes staged");
    write_reg(AddrRoad + 4 * 20 + 3, 8'hFF, 1'b1);
    repeat (3) @(negedge clk);
    check(road_table[20] == road_entry(8'h21, 8'hFE, 4'h5, 1'b1), $sformatf(
          "road 20 committed from the bytes staged at road 10: %p", road_table[20]));
    bus_read(AddrRoad + 4 * 20, 4, data);
    check(same(data, '{8'h21, 8'hFE, 8'h05, 8'h01}), $sformatf("road 20 reads %p", data));
    check(road_table[10] == '0, "road 10 unchanged");
  endtask

  // START or STOP inside a byte abandons it.
  task automatic test_abandon();
    bit ack;
    bit seen;
    pointer_phase(AddrThreshold, "abandon");
    for (int i = 0; i < 4; i++) bus_bit(1'b0, seen);
    bus_stop();
    check_config("byte cut by STOP");

    pointer_phase(AddrThreshold, "abandon");
    for (int i = 0; i < 7; i++) bus_bit(1'b1, seen);
    bus_start();
    write_byte({TargetAddress, 1'b0}, ack);
    check(ack, "address after a repeated START in a byte");
    write_byte(8'h00, ack);
    write_byte(8'(AddrScrub), ack);
    write_byte(8'd99, ack);
    check(ack, "write after a repeated START");
    bus_stop();
    model_config.scrub_interval = 8'd99;
    check_config("byte cut by a repeated START");
  endtask

  task automatic test_wrong_address();
    bit ack;
    logic [7:0] value;
    for (int unsigned sel = 0; sel < 8; sel++) begin
      if (sel == AddressSel) continue;
      bus_start();
      write_byte({4'b1010, 3'(sel), 1'b0}, ack);
      check(!ack, $sformatf("address 0x%02h acknowledged", {4'b1010, 3'(sel)}));
      write_byte(8'h00, ack);
      check(!ack, "byte after a wrong address acknowledged");
      write_byte(8'(AddrThreshold), ack);
      write_byte(8'h11, ack);
      bus_stop();
    end
    bus_start();
    write_byte({7'h2A, 1'b1}, ack);
    check(!ack, "read address of another target acknowledged");
    read_byte(value, 1'b0);
    check(value == 8'hFF, "another target's read left the bus released");
    bus_stop();
    check_config("wrong addresses");
  endtask

  task automatic test_counters();
    logic [7:0] data[$];

    for (int i = 0; i < 300; i++) pulse(random_status());
    check_counters("random events");

    // low byte read latches the high byte
    check(model_counter[AddrDecisions] < 'h1FF, "DECISIONS below 0x1FF");
    while (model_counter[AddrDecisions] < 'h1FF) begin
      lul_status_t s = '0;
      s.decision_sent = 1'b1;
      pulse(s);
    end
    expect_reg(AddrDecisions, 8'hFF, "DECISIONS low byte");
    for (int i = 0; i < 2; i++) begin
      lul_status_t s = '0;
      s.decision_sent = 1'b1;
      pulse(s);
    end
    expect_reg(AddrDecisions + 1, 8'h01, "DECISIONS high byte latched");
    bus_read(AddrDecisions, 2, data);
    check({data[1], data[0]} == 16'h0201, "DECISIONS read as a pair");

    // saturation
    for (int i = 0; i < 2100; i++) begin
      lul_status_t s = '0;
      s.ingest.late = '1;
      @(negedge clk);
      status_drive = s;
      model_pulse(s);
    end
    @(negedge clk);
    status_drive = '0;
    check(model_counter[AddrLate] == 'hFFFF, "LATE model saturates");
    check_counters("saturation");
  endtask

  task automatic test_clear();
    clash_mode = ClashSame;
    write_reg(AddrControl, 8'h04, 1'b1);
    clash_mode = ClashNone;
    foreach (model_counter[addr]) model_counter[addr] = 0;
    check_counters("clear with an increment in the same cycle");

    clash_mode = ClashNext;
    write_reg(AddrControl, 8'h04, 1'b1);
    clash_mode = ClashNone;
    model_counter[AddrDecisions] = 1;
    check_counters("clear with an increment one cycle later");
    check_config("clear leaves the configuration");
  endtask

  task automatic test_status_alarm();
    lul_status_t s;
    model_status = '0;
    write_reg(AddrStatus, 8'hFF, 1'b1);
    expect_reg(AddrStatus, 8'h00, "STATUS cleared");
    check(!alarm, "no alarm with a clear STATUS");

    s = '0;
    s.uncorrectable = 1'b1;
    pulse(s);
    s = '0;
    s.road_error = 1'b1;
    s.ingest.flush[9] = 1'b1;
    pulse(s);
    expect_reg(AddrStatus, model_status, "STATUS sticky bits");
    check(model_status == 8'b1010_1000, "STATUS model");
    check(alarm, "alarm with unmasked bits");

    write_reg(AddrAlarmMask, 8'b1010_0000, 1'b1);
    model_config.alarm_mask = 8'b1010_0000;
    @(negedge clk);
    check(alarm, "alarm with one unmasked bit");
    write_reg(AddrAlarmMask, 8'b1010_1000, 1'b1);
    model_config.alarm_mask = 8'b1010_1000;
    @(negedge clk);
    check(!alarm, "alarm masked");
    check_config("alarm mask");

    write_reg(AddrStatus, 8'b0000_1000, 1'b1);
    model_status[3] = 1'b0;
    expect_reg(AddrStatus, model_status, "STATUS bit 3 cleared");
    write_reg(AddrAlarmMask, 8'h00, 1'b1);
    model_config.alarm_mask = 8'h00;
    @(negedge clk);
    check(alarm, "alarm from the remaining bits");
    write_reg(AddrStatus, 8'hFF, 1'b1);
    model_status = '0;
    @(negedge clk);
    check(!alarm, "alarm gone after clearing");
    expect_reg(AddrStatus, 8'h00, "STATUS all cleared");
  endtask

  // Field offsets in each copy of the guarded register, from SCRUB_INTERVAL
  // at bit 0 up to ALARM_MASK, with the parity bits above them.
  localparam int unsigned BitScrub     = 0;
  localparam int unsigned BitCrc       = 8;
  localparam int unsigned BitOrbit     = 24;
  localparam int unsigned BitWindow    = BitOrbit + CrossingWidth;
  localparam int unsigned BitMinHt     = BitWindow + 3;
  localparam int unsigned BitMinHits   = BitMinHt + CountWidth;
  localparam int unsigned BitAlarmMask = BitMinHits + CountWidth;

  // Upsets are deposited into the first copies of the guarded register, so a
  // write can repair them. The deposit follows an edge without a load or
  // refresh, because the register checks that its copies agree right after
  // one.
  task automatic flip_guarded(int unsigned position, int copies);
    do @(negedge clk); while (u_regfile.u_guarded.enable_i || u_regfile.u_guarded.refresh_i);
    @(posedge clk);
    #1;
    for (int c = 0; c < copies; c++) begin
      u_regfile.u_guarded.copy_q[c][position] = !u_regfile.u_guarded.copy_q[c][position];
    end
    @(negedge clk);
  endtask

  function automatic bit guarded_copies_agree();
    return (u_regfile.u_guarded.copy_q[0] == u_regfile.u_guarded.copy_q[1])
        && (u_regfile.u_guarded.copy_q[1] == u_regfile.u_guarded.copy_q[2]);
  endfunction

  // With two copies each field fails, raises the error once and ends it when
  // written again. One copy is outvoted.
  task automatic upset_field(int unsigned addr, int copies = 2);
    unique case (addr)
      AddrAlarmMask: flip_guarded(BitAlarmMask + 6, copies);
      AddrMinHits:   flip_guarded(BitMinHits + 1, copies);
      AddrMinHt:     flip_guarded(BitMinHt + 0, copies);
      AddrWindow:    flip_guarded(BitWindow + 2, copies);
      AddrOrbitHi:   flip_guarded(BitOrbit + 11, copies);
      AddrCrcHi:     flip_guarded(BitCrc + 9, copies);
      default:       flip_guarded(BitScrub + 5, copies);
    endcase
  endtask

  task automatic rewrite_field(int unsigned addr);
    unique case (addr)
      AddrAlarmMask: write_reg(addr, model_config.alarm_mask, 1'b1);
      AddrMinHits:   write_reg(addr, 8'(model_config.min_hits), 1'b1);
      AddrMinHt:     write_reg(addr, 8'(model_config.min_ht), 1'b1);
      AddrWindow:    write_reg(addr, 8'(model_config.window), 1'b1);
      AddrOrbitHi: begin
        write_reg(AddrOrbitLo, model_config.orbit_length[7:0], 1'b1);
        check(config_error, "error stays after the staged ORBIT low byte");
        write_reg(AddrOrbitHi, 8'(model_config.orbit_length[11:8]), 1'b1);
      end
      AddrCrcHi: begin
        write_reg(AddrCrcLo, model_config.crc_expected[7:0], 1'b1);
        check(config_error, "error stays after the staged CRC low byte");
        write_reg(AddrCrcHi, model_config.crc_expected[15:8], 1'b1);
      end
      default:       write_reg(addr, model_config.scrub_interval, 1'b1);
    endcase
  endtask

  task automatic expect_config_error(bit expected, string what);
    repeat (2) @(negedge clk);
    check(config_error == expected, $sformatf("%s: configuration error %0b, expected %0b", what,
                                              config_error, expected));
  endtask

  task automatic test_config_parity();
    int unsigned fields[$] = '{AddrAlarmMask, AddrMinHits, AddrMinHt, AddrWindow, AddrOrbitHi,
                               AddrCrcHi, AddrScrub};

    write_reg(AddrStatus, 8'hFF, 1'b1);
    model_status = '0;
    expect_config_error(1'b0, "before the upsets");

    // one upset copy is outvoted and repaired by the refresh
    foreach (fields[i]) begin
      string what = $sformatf("upset of one copy of 0x%04h", fields[i]);
      upset_field(fields[i], 1);
      check(!guarded_copies_agree(), {what, ": copies agree after the upset"});
      check_config(what);
      expect_config_error(1'b0, what);
      expect_reg(AddrStatus, model_status, {what, ": STATUS"});
      check(!alarm, {what, ": alarm"});
      repeat (RefreshPeriod + 2) @(negedge clk);
      check(guarded_copies_agree(), {what, ": copies differ after a refresh"});
      expect_config_error(1'b0, {what, ": refreshed"});
    end
    check_counters("one copy of each field upset");

    foreach (fields[i]) begin
      string what = $sformatf("upset of 0x%04h", fields[i]);
      upset_field(fields[i]);
      expect_config_error(1'b1, what);
      count(AddrConfigParity, 1);
      model_status[5] = 1'b1;
      expect_reg(AddrStatus, model_status, {what, ": STATUS.CONFIG_ERROR"});
      check(alarm, {what, ": alarm"});
      write_reg(AddrStatus, 8'h20, 1'b1);
      model_status[5] = 1'b0;
      expect_reg(AddrStatus, model_status, {what, ": STATUS bit cleared while the error stays"});
      check(config_error, {what, ": error stays after the STATUS write"});
      write_reg(AddrThreshold, model_config.threshold, 1'b1);
      check(config_error, {what, ": error stays after a write of THRESHOLD"});
      rewrite_field(fields[i]);
      expect_config_error(1'b0, {what, ": rewritten"});
    end
    check_config("fields rewritten");

    // two failing fields, one rise, the error ends with the second rewrite
    upset_field(AddrMinHt);
    expect_config_error(1'b1, "MIN_HT");
    upset_field(AddrScrub);
    count(AddrConfigParity, 1);
    model_status[5] = 1'b1;
    rewrite_field(AddrMinHt);
    expect_config_error(1'b1, "SCRUB still failing");
    rewrite_field(AddrScrub);
    expect_config_error(1'b0, "both rewritten");

    // a refused write repairs nothing
    upset_field(AddrWindow);
    count(AddrConfigParity, 1);
    write_reg(AddrWindow, 8'd0, 1'b0);
    expect_config_error(1'b1, "WINDOW after a refused write");
    rewrite_field(AddrWindow);
    expect_config_error(1'b0, "WINDOW rewritten");

    // a road-table level from the road builder, held, rises once
    @(negedge clk);
    status_drive.road_error = 1'b1;
    @(negedge clk);
    check(config_error, "road error raises the configuration error in the next cycle");
    repeat (20) @(negedge clk);
    check(config_error, "configuration error held with the road error");
    status_drive.road_error = 1'b0;
    expect_config_error(1'b0, "road error gone");
    count(AddrConfigParity, 1);

    // a road error over a failing field keeps one rise
    upset_field(AddrAlarmMask);
    count(AddrConfigParity, 1);
    @(negedge clk);
    status_drive.road_error = 1'b1;
    rewrite_field(AddrAlarmMask);
    expect_config_error(1'b1, "road error after the field was rewritten");
    status_drive.road_error = 1'b0;
    expect_config_error(1'b0, "road error and field both gone");
    expect_reg(AddrStatus, model_status, "STATUS after the parity errors");
    check_counters("configuration parity");

    // one upset copy of ENABLE and THRESHOLD is outvoted and repaired by the refresh
    @(negedge clk);
    u_regfile.u_voted.copy_q[1] = ~u_regfile.u_voted.copy_q[1];
    @(negedge clk);
    check_config("one voted copy upset");
    expect_config_error(1'b0, "voted copy upset");
    repeat (RefreshPeriod + 2) @(negedge clk);
    check(u_regfile.u_voted.copy_q[1] == u_regfile.u_voted.copy_q[0], "refresh repairs the copy");
    write_reg(AddrStatus, 8'hFF, 1'b1);
    model_status = '0;
    check(!alarm, "alarm gone");
  endtask

  // While ALARM_MASK fails its parity the whole mask is dropped, so the error
  // that an upset of the mask raises reaches alarm_o whatever the mask holds.
  task automatic test_alarm_mask_parity();
    lul_status_t s;
    write_reg(AddrStatus, 8'hFF, 1'b1);
    model_status = '0;

    for (int b = 0; b < 8; b++) begin
      string what = $sformatf("ALARM_MASK bit %0d upset", b);
      write_reg(AddrAlarmMask, 8'hFF, 1'b1);
      model_config.alarm_mask = 8'hFF;
      flip_guarded(BitAlarmMask + b, 1);
      expect_config_error(1'b0, {what, " in one copy"});
      check(!alarm, {what, " in one copy: alarm"});
      repeat (RefreshPeriod + 2) @(negedge clk);
      check(guarded_copies_agree(), {what, " in one copy: copies differ after a refresh"});

      flip_guarded(BitAlarmMask + b, 2);
      expect_config_error(1'b1, what);
      @(negedge clk);
      count(AddrConfigParity, 1);
      model_status[5] = 1'b1;
      check(alarm, {what, ": alarm"});

      write_reg(AddrStatus, 8'h20, 1'b1);
      model_status[5] = 1'b0;
      @(negedge clk);
      check(!alarm, {what, ": no alarm with STATUS clear"});
      s = '0;
      s.input_error = 1'b1;
      pulse(s);
      @(negedge clk);
      check(alarm, {what, ": alarm from INPUT_ERROR"});

      write_reg(AddrAlarmMask, 8'hFF, 1'b1);
      expect_config_error(1'b0, {what, ": rewritten"});
      check(!alarm, {what, ": masked again after the rewrite"});
      write_reg(AddrStatus, 8'hFF, 1'b1);
      model_status = '0;
    end

    write_reg(AddrAlarmMask, 8'h00, 1'b1);
    model_config.alarm_mask = 8'h00;
    check_config("alarm mask after the upsets");
    expect_reg(AddrStatus, 8'h00, "STATUS after the mask upsets");
    check_counters("alarm mask upsets");
  endtask

  // gate latches of the idle check, sampled at the rising edge they pass or stop
  logic [5:0] counter_gate_open;

  for (genvar g = 0; g < 6; g++) begin : g_counter_gate
    assign counter_gate_open[g] = u_regfile.g_counter_group[g].u_clock_gate_counter.enable_q;
  end

  function automatic int unsigned quiet_gates_open();
    return int'(|counter_gate_open) + u_regfile.u_clock_gate_status.enable_q
         + u_regfile.u_clock_gate_stage.enable_q
         + u_regfile.u_clock_gate_error.enable_q + u_regfile.u_clock_gate_access.enable_q
         + u_target.u_clock_gate_engine.enable_q + u_target.u_clock_gate_driver.enable_q
         + u_param_store.u_clock_gate_port.enable_q + u_param_store.u_clock_gate_crc.enable_q
         + u_param_store.g_bank[0].u_bank_clock_gate.enable_q
         + u_param_store.g_bank[1].u_bank_clock_gate.enable_q;
  endfunction

  // With the bus idle and SCRUB at its reset value, the only gates that open
  // are the scrubber's, once an interval, and the TMR copies at the refresh.
  task automatic test_idle_gates();
    localparam int unsigned Cycles = 640;
    logic [7:0]  scrub_before = model_config.scrub_interval;
    int unsigned quiet_open = 0;
    int unsigned scrub_open = 0;
    int unsigned pulse_open = 0;
    int unsigned voted_open = 0;
    int unsigned guarded_open = 0;
    int unsigned target_root_open = 0;
    int unsigned register_root_open = 0;
    int unsigned register_copy_open = 0;
    int unsigned param_root_open = 0;
    int unsigned param_copy_open = 0;

    write_reg(AddrScrub, 8'd16, 1'b1);
    model_config.scrub_interval = 8'd16;
    repeat (40) @(negedge clk);

    for (int c = 0; c < Cycles; c++) begin
      @(posedge clk);
      quiet_open += quiet_gates_open();
      scrub_open += u_param_store.u_clock_gate_scrub.enable_q;
      pulse_open += u_param_store.u_clock_gate_pulse.enable_q;
      voted_open += u_regfile.u_voted.g_copy[0].u_clock_gate.enable_q;
      guarded_open += u_regfile.u_guarded.g_copy[2].u_clock_gate.enable_q;
      target_root_open += u_target.u_root_gate.enable_q;
      register_root_open += u_regfile.u_root_gate.enable_q;
      register_copy_open += u_regfile.g_copy_root[1].u_copy_root_gate.enable_q;
      param_root_open += u_param_store.u_root_gate.enable_q;
      param_copy_open += u_param_store.g_copy_root[2].u_copy_root_gate.enable_q;
    end

    check(quiet_open == 0, $sformatf("idle: %0d openings of gates that should stay closed",
                                     quiet_open));
    check(scrub_open >= Cycles / 16 - 1 && scrub_open <= Cycles / 16 + 1, $sformatf(
          "idle: scrubber gate open %0d of %0d cycles", scrub_open, Cycles));
    check(pulse_open <= 2 * (Cycles / 16 + 1), $sformatf(
          "idle: status pulse gate open %0d of %0d cycles", pulse_open, Cycles));
    check(voted_open >= Cycles / RefreshPeriod - 1
          && voted_open <= Cycles / RefreshPeriod + 1, $sformatf(
          "idle: ENABLE and THRESHOLD copy gate open %0d of %0d cycles", voted_open, Cycles));
    check(guarded_open == voted_open, $sformatf(
          "idle: guarded configuration copy gate open %0d cycles, the voted one %0d", guarded_open,
          voted_open));

    // roots: the target and the register file closed, the copy roots of the
    // register file open at the refresh, the store's roots at the scrub tick
    check(target_root_open == 0, $sformatf("idle: I2C root open %0d cycles", target_root_open));
    check(register_root_open == 0, $sformatf("idle: register-file data root open %0d cycles",
                                             register_root_open));
    check(register_copy_open == voted_open, $sformatf(
          "idle: register-file copy root open %0d cycles, its copy gate %0d", register_copy_open,
          voted_open));
    check(param_root_open >= Cycles / 16 - 1 && param_root_open <= 2 * (Cycles / 16 + 1),
          $sformatf("idle: parameter-store data root open %0d of %0d cycles", param_root_open,
                    Cycles));
    check(param_copy_open >= Cycles / 16 - 1 && param_copy_open <= Cycles / 16 + 1, $sformatf(
          "idle: parameter-store copy root open %0d of %0d cycles", param_copy_open, Cycles));

    write_reg(AddrScrub, scrub_before, 1'b1);
    model_config.scrub_interval = scrub_before;
  endtask

  // A reset in the ACK of a byte releases SDA at once, and the staged byte of
  // the cut transfer is lost. A START in the first cycle after reset is taken.
  task automatic test_reset_cut();
    bit         ack;
    bit         seen;
    bit         acks[$];
    logic [7:0] data[$];

    pointer_phase(AddrOrbitLo, "reset cut");
    write_byte(8'h20, ack);
    check(ack, "staged ORBIT low byte acknowledged");
    for (int i = 7; i >= 0; i--) bus_bit(1'b0, seen);
    wait_ns(timing.hold + 300.0);
    check(sda_oe, "target drives the ACK before the reset");
    rst_n = 1'b0;
    #1;
    check(!sda_oe, "SDA released as reset rises");
    repeat (3) @(negedge clk);
    check(!sda_oe, "SDA released in reset");
    rst_n = 1'b1;
    bus_bit(1'b1, seen);
    bus_stop();

    reset_models();
    model_status  = '0;
    model_active  = 1'b0;
    model_pointer = 0;
    check_config("after a reset cut a transfer");
    write_reg(AddrOrbitHi, 8'h01, 1'b1);
    model_config.orbit_length = 12'h1EC;
    check_config("ORBIT_HI after the reset commits the reset value of the low byte");

    // START at once after the reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_models();
    bus_write(AddrThreshold, '{8'h42}, acks);
    check(acks[0], "write after a START in the first cycle after reset");
    model_config.threshold = 8'h42;
    bus_read(AddrThreshold, 1, data);
    check(data[0] == 8'h42, "read after the reset");
    check_config("START in the first cycle after reset");
  endtask

  task automatic test_roads();
    bit                acks  [$];
    logic        [7:0] data  [$];
    int unsigned       taken;

    // entry held until the road builder is ready
    road_write_ready = 1'b0;
    bus_write(AddrRoad + 4 * 5, '{8'h40, 8'hF0, 8'hA3, 8'h01}, acks);
    check(same_acks(acks, '{1'b1, 1'b1, 1'b1, 1'b1}), "road 5 acknowledged");
    check(road_write.valid && road_write.index == 6'd5, "road write pending");
    check(road_table[5] == '0, "road 5 not yet taken");
    expect_reg(AddrRoad + 4 * 5, 8'h00, "road 5 reads the committed entry");
    taken = road_writes_taken;
    @(negedge clk);
    road_write_ready = 1'b1;
    @(negedge clk);
    @(negedge clk);
    check(!road_write.valid && road_writes_taken == taken + 1, "road write taken once");
    check(road_table[5] == road_entry(8'h40, 8'hF0, 4'h3, 1'b1), $sformatf(
          "road 5 entry %p", road_table[5]));
    bus_read(AddrRoad + 4 * 5, 4, data);
    check(same(data, '{8'h40, 8'hF0, 8'h03, 8'h01}), $sformatf("road 5 reads %p", data));

    // a second commit while one is pending is refused
    road_write_ready = 1'b0;
    bus_write(AddrRoad + 4 * 62, '{8'h11, 8'h02, 8'h05, 8'h01, 8'h22, 8'h03, 8'h06, 8'h00}, acks);
    check(same_acks(acks, '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0}), $sformatf(
          "second pending road refused, acks %p", acks));
    road_write_ready = 1'b1;
    @(negedge clk);
    @(negedge clk);
    bus_write(AddrRoad + 4 * 63 + 3, '{8'h00}, acks);
    check(acks[0], "road 63 commit");
    bus_read(AddrRoad + 4 * 62, 8, data);
    check(same(data, '{8'h11, 8'h02, 8'h05, 8'h01, 8'h22, 8'h03, 8'h06, 8'h00}), $sformatf(
          "roads 62 and 63 read %p", data));
    check(road_parity_errors == 0, "road entries with odd parity");
    check(road_write_unstable == 0, "road write changed while pending");
  endtask

  // Shadow bank window, reload with a wrong and a right CRC, ENABLE.
  task automatic test_param();
    bit                 acks [$];
    logic        [ 7:0] data [$];
    logic        [ 7:0] bytes[$];
    logic        [15:0] crc;
    int unsigned        base;

    write_reg(AddrControl, 8'h01, 1'b0);
    check_config("ENABLE refused while no bank is valid");

    for (int unsigned burst = 0; burst < 4; burst++) begin
      base  = (burst == 3) ? ParamBytes - 6 : $urandom_range(ParamBytes - 12);
      bytes = {};
      for (int i = 0; i < 6; i++) bytes.push_back(8'($urandom));
      bus_write(AddrParam + base, bytes, acks);
      check(same_acks(acks, '{6{1'b1}}), "parameter bytes acknowledged");
      foreach (bytes[i]) model_bank[!model_active][base+i] = bytes[i];
      bus_read(AddrParam + base, 6, data);
      check(same(data, bytes), $sformatf("parameter bytes at %0d read %p", base, data));
    end

    crc = crc_bank(!model_active);
    bus_write(AddrCrcLo, '{crc[7:0] ^ 8'h01, crc[15:8]}, acks);
    model_config.crc_expected = crc ^ 16'h0001;
    write_reg(AddrControl, 8'h02, 1'b1);
    repeat (MaxCheck + 8) @(negedge clk);
    model_status[0] = 1'b1;
    expect_reg(AddrStatus, model_status, "reload with a wrong CRC fails");
    expect_reg(AddrBank, 8'h00, "bank unchanged");

    bus_write(AddrCrcLo, '{crc[7:0], crc[15:8]}, acks);
    model_config.crc_expected = crc;
    write_reg(AddrControl, 8'h02, 1'b1);
    repeat (MaxCheck + 8) @(negedge clk);
    model_active = 1'b1;
    expect_reg(AddrBank, 8'h03, "bank 1 active and valid");
    write_reg(AddrStatus, 8'h01, 1'b1);
    model_status[0] = 1'b0;
    expect_reg(AddrStatus, model_status, "reload failure cleared");

    write_reg(AddrControl, 8'h01, 1'b1);
    model_config.enable = 1'b1;
    check_config("enabled");
    write_reg(AddrWindow, 8'd2, 1'b0);
    write_reg(AddrOrbitLo, 8'h40, 1'b1);
    write_reg(AddrOrbitHi, 8'h01, 1'b0);
    write_reg(AddrThreshold, 8'h70, 1'b1);
    model_config.threshold = 8'h70;
    check_config("WINDOW and ORBIT refused while enabled");
    expect_reg(AddrControl, 8'h01, "CONTROL reads ENABLE");

    // a road still on the former bank holds it
    slot_busy = 2'b10;
    slot_bank = 2'b00;
    bus_write(AddrParam + 10, '{8'h5A}, acks);
    check(!acks[0], "parameter write refused while a road holds the shadow bank");
    model_status[1] = 1'b1;
    expect_reg(AddrBank, 8'h0B, "BANK shows the hold");
    expect_reg(AddrStatus, model_status, "write refusal in STATUS");
    slot_busy = 2'b00;
    bus_write(AddrParam + 10, '{8'h5B}, acks);
    check(acks[0], "parameter write after the road ended");
    model_bank[!model_active][10] = 8'h5B;
    expect_reg(AddrParam + 10, 8'h5B, "write went to the new shadow bank");
    check(u_param_store.bank_q[0][1][23:16] == 8'h5B, "byte 10 in bank 0");

    write_reg(AddrControl, 8'h00, 1'b1);
    model_config.enable = 1'b0;
    write_reg(AddrStatus, 8'hFF, 1'b1);
    model_status = '0;
    check_config("disabled");
  endtask

  // Each phase of every bit carries spikes shorter than the filter.
  task automatic test_glitches();
    bit         acks[$];
    logic [7:0] data[$];
    glitches = 1'b1;
    bus_write(AddrThreshold, '{8'hC3, 8'd17}, acks);
    check(same_acks(acks, '{1'b1, 1'b1}), "write with glitches acknowledged");
    model_config.threshold = 8'hC3;
    model_config.min_hits  = 6'd17;
    bus_read(AddrThreshold, 2, data);
    check(same(data, '{8'hC3, 8'd17}), $sformatf("read with glitches %p", data));
    glitches = 1'b0;
    check_config("glitches");
  endtask

  task automatic test_speed(bus_timing_t mode, real lag, logic [7:0] value, string what);
    bit         acks[$];
    logic [7:0] data[$];
    timing = mode;
    scl_fall_lag = lag;
    bus_write(AddrScrub, '{value}, acks);
    check(acks[0], {what, ": write acknowledged"});
    model_config.scrub_interval = value;
    bus_read(AddrOrbitHi, 4, data);
    check(same(
          data,
          '{
              8'(model_config.orbit_length[11:8]),
              model_config.crc_expected[7:0],
              model_config.crc_expected[15:8],
              value
          }
          ), $sformatf("%s: read %p", what, data));
    timing = TimingQuick;
    scl_fall_lag = 0.0;
    check_config(what);
  endtask

  // A write and a read after a long idle, in which the target's root stays
  // closed, so the first edges of the transfer reach a stopped engine.
  task automatic test_after_idle(bus_timing_t mode, real lag, logic [7:0] value, string what);
    localparam int unsigned IdleCycles = 20000;
    int unsigned open = 0;
    for (int c = 0; c < IdleCycles; c++) begin
      @(posedge clk);
      open += u_target.u_root_gate.enable_q;
    end
    check(open == 0, $sformatf("%s: I2C root open %0d cycles of the idle", what, open));
    test_speed(mode, lag, value, what);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  localparam real Timeout = 32.0e6;  // 40 ms

  initial begin
    #(Timeout);
    failed++;
    $error("timeout");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    reset_models();

    // a reset with an edge, so flops behind a closed clock gate still reset
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!sda_oe, "SDA released in reset");
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    test_identity();
    test_config();
    test_staged();
    test_pointer_corners();
    test_abandon();
    test_wrong_address();
    test_counters();
    test_clear();
    test_status_alarm();
    test_config_parity();
    test_alarm_mask_parity();
    test_roads();
    test_param();
    test_idle_gates();
    test_glitches();
    test_speed(TimingFast, 250.0, 8'd40, "400 kHz");
    test_speed(TimingStandard, 0.0, 8'd100, "100 kHz");
    test_after_idle(TimingFast, 250.0, 8'd41, "400 kHz after an idle");
    test_after_idle(TimingStandard, 0.0, 8'd101, "100 kHz after an idle");
    test_reset_cut();

    check(sda_high_phase_changes == 0, "target moved SDA while SCL was high");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
