// ============================================================================
// lul_tb_pkg.sv : drivers, I2C controller, monitor and scoreboard
// ============================================================================

package lul_tb_pkg;

  import lul_pkg::*;
  import lul_model_pkg::*;

  // ==========================================================================
  // Register map
  // ==========================================================================

  // verilog_format: off
  localparam bit [15:0] RegId           = 16'h0000;
  localparam bit [15:0] RegVersion      = 16'h0001;
  localparam bit [15:0] RegBuild        = 16'h0002;
  localparam bit [15:0] RegControl      = 16'h0004;
  localparam bit [15:0] RegStatus       = 16'h0005;
  localparam bit [15:0] RegBank         = 16'h0006;
  localparam bit [15:0] RegAlarmMask    = 16'h0007;
  localparam bit [15:0] RegThreshold    = 16'h0008;
  localparam bit [15:0] RegMinHits      = 16'h0009;
  localparam bit [15:0] RegMinHt        = 16'h000A;
  localparam bit [15:0] RegWindow       = 16'h000B;
  localparam bit [15:0] RegOrbitLo      = 16'h000C;
  localparam bit [15:0] RegOrbitHi      = 16'h000D;
  localparam bit [15:0] RegCrcLo        = 16'h000E;
  localparam bit [15:0] RegCrcHi        = 16'h000F;
  localparam bit [15:0] RegScrub        = 16'h0010;
  localparam bit [15:0] RegDropBase     = 16'h0100;
  localparam bit [15:0] RegLate         = 16'h0140;
  localparam bit [15:0] RegOrder        = 16'h0142;
  localparam bit [15:0] RegOverflow     = 16'h0144;
  localparam bit [15:0] RegDiscard      = 16'h0146;
  localparam bit [15:0] RegFlush        = 16'h0148;
  localparam bit [15:0] RegFifoEcc      = 16'h014A;
  localparam bit [15:0] RegCandidates   = 16'h0150;
  localparam bit [15:0] RegCandOverflow = 16'h0152;
  localparam bit [15:0] RegEventParity  = 16'h0154;
  localparam bit [15:0] RegRoadsDone    = 16'h0156;
  localparam bit [15:0] RegRoadsAborted = 16'h0158;
  localparam bit [15:0] RegMismatch     = 16'h015A;
  localparam bit [15:0] RegParamDouble  = 16'h015C;
  localparam bit [15:0] RegParamSingle  = 16'h015E;
  localparam bit [15:0] RegInputError   = 16'h0160;
  localparam bit [15:0] RegDecisions    = 16'h0162;
  localparam bit [15:0] RegRoadBase     = 16'h0400;
  localparam bit [15:0] RegParamBase    = 16'h0800;

  // CONTROL bits
  localparam int CtrlEnable = 0;
  localparam int CtrlReload = 1;
  localparam int CtrlClear  = 2;

  // BANK bits
  localparam int BankActive = 0;
  localparam int BankValid  = 1;
  localparam int BankCheck  = 2;
  localparam int BankHeld   = 3;

  // STATUS bits
  localparam int StReloadFailed = 0;
  localparam int StWriteRefused = 1;
  localparam int StParamDouble  = 2;
  localparam int StUncorrect    = 3;
  localparam int StInputError   = 4;
  localparam int StConfigError  = 5;
  localparam int StCandOverflow = 6;
  localparam int StHitDropped   = 7;

  // reset values
  localparam int ResetThreshold = 8'h80;
  localparam int ResetMinHits   = 8;
  localparam int ResetWindow    = 1;
  localparam int ResetScrub     = 255;
  localparam int RefreshTicks   = 256;  // scrub ticks between refresh strobes

  // fault and scrubber counters
  // verilog_format: off
  localparam bit [15:0] RegFifoCorrected   = 16'h014C;
  localparam bit [15:0] RegLapped          = 16'h014E;
  localparam bit [15:0] RegCorrectedFirst  = 16'h0164;
  localparam bit [15:0] RegCorrectedSecond = 16'h0166;
  localparam bit [15:0] RegDoubleFault     = 16'h0168;
  localparam bit [15:0] RegScrubCorrected  = 16'h016A;
  localparam bit [15:0] RegScrubDouble     = 16'h016C;
  localparam bit [15:0] RegConfigParity    = 16'h016E;
  // verilog_format: on

  // ==========================================================================
  // Upset targets of tb_faults
  // ==========================================================================

  // The FIFO and road-table targets are fixed to one layer and one road
  localparam int FaultLayer = 5;
  localparam int FaultRoad  = 7;

  typedef enum int {
    FtParamWord,     // copy: bank, index: word
    FtProduct,       // copy: datapath, index: lane
    FtLaneWeight,    // copy: datapath, index: lane
    FtGateSum,       // copy: datapath, four gate sums as one vector
    FtCell,          // copy: datapath, activation cell register
    FtOutputGate,    // copy: datapath, activation output gate register
    FtResult,        // copy: slot, index: result buffer, one step of 8 units
    FtHeadResult,    // copy: slot, index: result buffer, head score
    FtCommittedH,    // copy: TMR copy, index: slot
    FtCommittedC,    // copy: TMR copy, index: slot
    FtSlotRoad,      // copy: TMR copy, index: slot, header of the road
    FtSlotRecords,   // copy: TMR copy, index: slot
    FtSlotControl,   // copy: TMR copy, index: slot
    FtCounter,       // copy: TMR copy, crossing counter
    FtBusy,          // copy: TMR copy, pool busy bits
    FtFifoEntry,     // FaultLayer FIFO entry holding the hit in value
    FtFifoHead,      // FaultLayer registered head
    FtEventHit,      // event buffer holding the crossing in value, bits as in lul_event_t
    FtHeader,        // pool header of value = {road, crossing}, bits as in lul_header_t
    FtRecord,        // record word index of that pool entry
    FtOutQueue,      // output queue entry index places behind the oldest
    FtRoadEntry,     // road-table entry FaultRoad
    FtConfig,        // committed configuration
    FtGateLatch,     // index 0 road builder, 1 and 2 banks, 3 MAC, 4 activation of copy,
                     // 5 ingest data root, 6 ingest root of copy, 7 entry gate of layer 5,
                     // 8 to 11 fault manager, sequencer, slot 0 and slot 1 roots (copy 0
                     // data root, 1 to 3 TMR copy roots), 12 road builder data root,
                     // 13 pool data root
    FtHeadFlags,     // copy: TMR copy, FaultLayer head flags, bit 0 match, 1 uncorrectable
    FtBuilderBusy,   // copy: TMR copy, road builder busy state
    FtLaneInput,     // copy: datapath, index: lane register 0 to 11
    FtTmrGate        // copy: TMR copy, gate latch of index 0 counter, 1 pool busy, 2 and 3 slot control,
                     // 4 road builder copy root, 5 pool copy root
  } lul_fault_target_e;

  typedef enum int {
    FmNow,      // at the next falling edge
    FmLoad,     // delay falling edges after a load that passes the filters
    FmMatch,    // once the entry named by value is found
    FmRefresh,  // when the cycle of the refresh period reads delay
    FmStuck     // target held at value while requested
  } lul_fault_mode_e;

  // ==========================================================================
  // Timing
  // ==========================================================================

  localparam real ClockHz       = 80.0e6;
  localparam int  I2cAddressSel = 3'b011;
  localparam int  WordsInFlight = 8;  // output queue, both slots and the port register
  // verilog_format: on

  // ==========================================================================
  // Counters read at the end of a test
  // ==========================================================================

  typedef struct {
    int unsigned drop[Layers];
    int unsigned late;
    int unsigned order;
    int unsigned overflow;
    int unsigned discard;
    int unsigned flush;
    int unsigned fifo_ecc;
    int unsigned candidates;
    int unsigned cand_overflow;
    int unsigned event_parity;
    int unsigned roads_done;
    int unsigned roads_aborted;
    int unsigned mismatch;
    int unsigned param_double;
    int unsigned param_single;
    int unsigned input_error;
    int unsigned decisions;
    int unsigned fifo_corrected;
    int unsigned lapped;
    int unsigned corrected_first;
    int unsigned corrected_second;
    int unsigned double_fault;
    int unsigned scrub_corrected;
    int unsigned scrub_double;
    int unsigned config_parity;
  } lul_counters_t;

  // ==========================================================================
  // Messages
  // ==========================================================================

  class lul_log;
    static int unsigned errors            = 0;
    static int unsigned printed           = 0;
    static bit          verbose           = 0;
    static longint      first_error_cycle = -1;
    static longint      now               = 0;

    static function void error(string text);
      errors++;
      if (first_error_cycle < 0) first_error_cycle = now;
      if (printed < 60) begin
        $display("ERROR   [cycle %0d] %s", now, text);
        printed++;
      end
    endfunction

    static function void note(string text);
      $display("NOTE    [cycle %0d] %s", now, text);
    endfunction

    static function void debug(string text);
      if (verbose) $display("DEBUG   [cycle %0d] %s", now, text);
    endfunction

    static function void check(bit condition, string text);
      if (!condition) error(text);
    endfunction
  endclass

  function automatic string word_text(lul_decision_t w);
    return $sformatf(
        {
          "crossing %0d road %0d hits %0d score %0d dec %0b corr %0b unc %0b ",
          "perr %0b ierr %0b loss %0b cerr %0b bank %0b par %0b"
        },
        w.crossing,
        w.road,
        w.hit_count,
        w.score,
        w.decision,
        w.flags.corrected,
        w.flags.uncorrectable,
        w.flags.param_error,
        w.flags.input_error,
        w.flags.loss,
        w.flags.config_error,
        w.bank,
        w.parity
    );
  endfunction

  // ==========================================================================
  // I2C controller
  // ==========================================================================

  class lul_i2c_master;
    virtual lul_tb_if       vif;
    bit               [6:0] address;
    int unsigned            low_cycles;
    int unsigned            high_cycles;
    int unsigned            hold_cycles;
    int unsigned            setup_cycles;
    int unsigned            free_cycles;
    int unsigned            data_delay;
    bit                     idle;
    bit                     abort;
    longint                 sample_cycle;
    longint                 rise_cycle;
    semaphore               lock;

    // glitches, each of the given length in cycles, 0 for none
    int unsigned            scl_glitch;      // SCL high in the low phase
    int unsigned            scl_low_glitch;  // SCL low in the high phase
    int unsigned            sda_pulse;       // SDA low late in the high phase of a one
    int unsigned            sda_glitch;      // SDA inverted at sda_offset from the SCL rise
    int                     sda_offset;
    bit                     glitch_every_bit;

    // the target's bit must be on SDA 16 cycles after SCL fell
    bit                     check_drive_delay;

    function new(virtual lul_tb_if vif, bit [6:0] address);
      this.vif     = vif;
      this.address = address;
      lock         = new(1);
      idle         = 1'b1;
      abort        = 1'b0;
      set_speed(0);
    endfunction

    // Standard mode (100), fast mode (400), or 0 for the shortest timing the
    // target takes, which the fast path of the tests uses
    function void set_speed(int unsigned rate);
      case (rate)
        100: begin
          low_cycles   = 400;
          high_cycles  = 400;
          hold_cycles  = 400;
          setup_cycles = 400;
          free_cycles  = 400;
        end
        400: begin
          low_cycles   = 112;
          high_cycles  = 88;
          hold_cycles  = 56;
          setup_cycles = 56;
          free_cycles  = 112;
        end
        default: begin
          low_cycles   = 32;
          high_cycles  = 32;
          hold_cycles  = 32;
          setup_cycles = 32;
          free_cycles  = 32;
`ifdef LUL_GATE_LEVEL
          // The power run shortens the two phases of a bit to cut the
          // parameter load. The low phase must stay above the target's
          // 16-cycle drive delay and the high phase above its 4-cycle filter.
          void'($value$plusargs("I2C_LOW_CYCLES=%d", low_cycles));
          void'($value$plusargs("I2C_HIGH_CYCLES=%d", high_cycles));
          if (low_cycles < 24 || high_cycles < 12)
            $fatal(1, "I2C bit phases of %0d and %0d cycles are below 24 and 12", low_cycles,
                   high_cycles);
`endif
        end
      endcase
      data_delay = low_cycles / 2;
    endfunction

    function void clear_glitches();
      scl_glitch       = 0;
      scl_low_glitch   = 0;
      sda_pulse        = 0;
      sda_glitch       = 0;
      sda_offset       = 0;
      glitch_every_bit = 1'b0;
    endfunction

    task automatic wait_cycles(int unsigned count);
      if (abort) return;
      repeat (count) @(posedge vif.clk);
    endtask

    function void set_scl(bit level);
      if (!abort) vif.scl <= level;
    endfunction

    function void set_sda(bit level);
      if (!abort) vif.sda_low <= !level;
    endfunction

    // Release the bus at once, used when a reset cuts a transfer
    function void release_bus();
      vif.scl     <= 1'b1;
      vif.sda_low <= 1'b0;
      idle = 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Bus conditions, each ending data_delay cycles after SCL fell
    // ------------------------------------------------------------------------

    task automatic start();
      if (!idle) begin
        set_sda(1'b1);
        wait_cycles(low_cycles - data_delay);
        set_scl(1'b1);
        wait_cycles(setup_cycles);
      end
      set_sda(1'b0);
      wait_cycles(hold_cycles);
      set_scl(1'b0);
      wait_cycles(data_delay);
      idle = 1'b0;
    endtask

    // second half of a START whose SDA edge the environment drove
    task automatic finish_start();
      wait_cycles(hold_cycles);
      set_scl(1'b0);
      wait_cycles(data_delay);
      idle = 1'b0;
    endtask

    task automatic stop();
      set_sda(1'b0);
      wait_cycles(low_cycles - data_delay);
      set_scl(1'b1);
      wait_cycles(setup_cycles);
      set_sda(1'b1);
      wait_cycles(free_cycles);
      idle = 1'b1;
    endtask

    // One clock period, built a cycle at a time from the data change. SCL
    // rises after the rest of the low phase and falls after the high phase.
    // A read releases SDA and samples it in the middle of the high phase.
    task automatic clock_bit(bit value, bit read, output bit sampled);
      int unsigned rest = low_cycles - data_delay;
      int unsigned total = rest + high_cycles + data_delay;
      bit          scl_level;
      bit          sda_level;
      logic        early_level;
      int          t;

      sampled = 1'b1;
      for (t = 0; t < int'(total) && !abort; t++) begin
        if (t == int'(rest)) rise_cycle = lul_log::now;
        if (read && check_drive_delay && data_delay <= 16 && t == 17 - int'(data_delay))
          early_level = vif.sda;
        if (t == int'(rest + high_cycles / 2)) begin
          sampled      = vif.sda === 1'b1;
          sample_cycle = lul_log::now;
          if (read && check_drive_delay && data_delay <= 16 && early_level !== vif.sda)
            lul_log::error("I2C: target bit not on SDA 16 cycles after SCL fell");
          if (read && $isunknown(vif.sda)) lul_log::error("I2C: SDA unknown while read");
          if (!read && value && vif.sda !== 1'b1)
            lul_log::error("I2C: SDA held low by the target during a controller bit");
        end
        scl_level = t >= int'(rest) && t < int'(rest + high_cycles);
        sda_level = read ? 1'b1 : value;
        if (scl_glitch > 0 && t >= 2 && t < 2 + int'(scl_glitch)) scl_level = 1'b1;
        if (scl_low_glitch > 0 && t >= int'(rest + high_cycles / 4) &&
            t < int'(rest + high_cycles / 4 + scl_low_glitch))
          scl_level = 1'b0;
        if (sda_pulse > 0 && value && !read && t >= int'(rest + high_cycles / 2 + 2) &&
            t < int'(rest + high_cycles / 2 + 2 + sda_pulse))
          sda_level = 1'b0;
        if (sda_glitch > 0 && t >= int'(rest) + sda_offset &&
            t < int'(rest) + sda_offset + int'(sda_glitch))
          sda_level = read ? 1'b0 : !value;
        set_scl(scl_level);
        set_sda(sda_level);
        @(posedge vif.clk);
      end
      // SCL falls here when the data changes with the falling edge
      set_scl(1'b0);
      set_sda(read ? 1'b1 : value);
      if (!glitch_every_bit) begin
        scl_glitch     = 0;
        scl_low_glitch = 0;
        sda_pulse      = 0;
        sda_glitch     = 0;
      end
    endtask

    task automatic write_bit(bit value);
      bit sampled;
      clock_bit(value, 1'b0, sampled);
    endtask

    task automatic read_bit(output bit value);
      clock_bit(1'b1, 1'b1, value);
    endtask

    // SDA low for some cycles on an idle bus
    task automatic idle_sda_pulse(int unsigned cycles);
      lock.get();
      set_sda(1'b0);
      wait_cycles(cycles);
      set_sda(1'b1);
      wait_cycles(free_cycles);
      lock.put();
    endtask

    task automatic write_byte(bit [7:0] value, output bit ack);
      bit level;
      for (int i = 7; i >= 0; i--) write_bit(value[i]);
      read_bit(level);
      ack = !level && !abort;
    endtask

    task automatic read_byte(bit ack, output bit [7:0] value);
      bit level;
      for (int i = 7; i >= 0; i--) begin
        read_bit(level);
        value[i] = level;
      end
      write_bit(!ack);
      set_sda(1'b1);
    endtask

    // ------------------------------------------------------------------------
    // Transfers
    // ------------------------------------------------------------------------

    // Write with the pointer phase. acks holds one entry per data byte.
    task automatic write(bit [15:0] pointer, byte unsigned data[$], output bit address_ack,
                         output bit acks[$]);
      bit ack;
      lock.get();
      acks.delete();
      start();
      write_byte({address, 1'b0}, address_ack);
      if (address_ack) begin
        write_byte(pointer[15:8], ack);
        if (!ack) lul_log::error("I2C: pointer high byte not acknowledged");
        write_byte(pointer[7:0], ack);
        if (!ack) lul_log::error("I2C: pointer low byte not acknowledged");
        foreach (data[i]) begin
          write_byte(data[i], ack);
          acks.push_back(ack);
        end
      end
      stop();
      lock.put();
    endtask

    // Read with the pointer phase and a repeated start
    task automatic read(bit [15:0] pointer, int count, output bit address_ack,
                        output byte unsigned data[$]);
      bit ack;
      bit [7:0] value;
      lock.get();
      data.delete();
      start();
      write_byte({address, 1'b0}, address_ack);
      if (address_ack) begin
        write_byte(pointer[15:8], ack);
        if (!ack) lul_log::error("I2C: pointer high byte not acknowledged");
        write_byte(pointer[7:0], ack);
        if (!ack) lul_log::error("I2C: pointer low byte not acknowledged");
        start();
        write_byte({address, 1'b1}, ack);
        if (!ack) lul_log::error("I2C: read address not acknowledged after repeated start");
        for (int i = 0; i < count; i++) begin
          read_byte(i != count - 1, value);
          data.push_back(value);
        end
      end
      stop();
      lock.put();
    endtask

    // Read from the current pointer, without a pointer phase
    task automatic read_current(int count, output bit address_ack, output byte unsigned data[$]);
      bit [7:0] value;
      lock.get();
      data.delete();
      start();
      write_byte({address, 1'b1}, address_ack);
      if (address_ack) begin
        for (int i = 0; i < count; i++) begin
          read_byte(i != count - 1, value);
          data.push_back(value);
        end
      end
      stop();
      lock.put();
    endtask

    // Address phase only, to another target
    task automatic probe(bit [6:0] other, output bit address_ack);
      lock.get();
      start();
      write_byte({other, 1'b0}, address_ack);
      stop();
      lock.put();
    endtask
  endclass

  // ==========================================================================
  // Expected words
  // ==========================================================================

  // road table and settings used by the road builder
  class lul_view;
    lul_model road_table;
    bit       enable;

    function new(lul_model road_table, bit enable);
      this.road_table = road_table;
      this.enable = enable;
    endfunction
  endclass

  // one expected word and the values it may take
  class lul_slot;
    int            road;
    lul_decision_t options    [$];
    bit            seen;
    longint        seen_cycle;
  endclass

  // the words of an event under one view
  class lul_outcome;
    lul_view view;
    lul_slot slots [$];
    bit      alive;

    function new(lul_view view);
      this.view = view;
      alive     = 1'b1;
    endfunction

    function int unseen();
      int count = 0;
      foreach (slots[i]) count += int'(!slots[i].seen);
      return count;
    endfunction

    function lul_slot find(int road);
      foreach (slots[i]) if (slots[i].road == road) return slots[i];
      return null;
    endfunction
  endclass

  class lul_event_exp;
    int unsigned        id;
    int                 crossing;
    bit          [31:0] mask;
    lul_hit_t           hits        [Layers];
    longint             close_cycle;
    lul_outcome         outcomes    [     $];
  endclass

  // compare everything but loss, config_error and parity, which are checked
  // on their own
  function automatic bit same_word(lul_decision_t a, lul_decision_t b);
    a.flags.loss         = 1'b0;
    b.flags.loss         = 1'b0;
    a.flags.config_error = 1'b0;
    b.flags.config_error = 1'b0;
    a.parity     = 1'b0;
    b.parity     = 1'b0;
    return a == b;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  class lul_scoreboard;
    lul_event_exp  pending       [$];
    int unsigned   next_id;

    // port log
    longint        word_cycle    [$];
    bit            word_loss     [$];
    longint        word_close    [$];
    lul_decision_t words         [$];
    int unsigned   aborted_words;

    // loss events at known cycles, and whether a word must report them
    longint        loss_cycle    [$];
    bit            loss_required [$];

    // configuration error: 0 clear, 1 raised, 2 changing
    int            config_state;

    // words are logged without an expectation while this is clear
    bit            expect_words = 1'b1;

    // Configuration error spans, used instead of config_state when any is
    // given. A span is raised from a cycle in [rise_first, rise_last] until a
    // cycle in [fall_first, fall_last].
    longint        config_rise_first[$];
    longint        config_rise_last [$];
    longint        config_fall_first[$];
    longint        config_fall_last [$];

    // close to the start of its scan, road builder idle
    localparam int ScanSlack = 48;

    function new();
      clear();
    endfunction

    function void clear();
      pending.delete();
      word_cycle.delete();
      word_loss.delete();
      word_close.delete();
      words.delete();
      loss_cycle.delete();
      loss_required.delete();
      aborted_words = 0;
    endfunction

    function void add(lul_event_exp e);
      bit any = 1'b0;
      e.id = next_id++;
      foreach (e.outcomes[o]) any |= e.outcomes[o].slots.size() > 0;
      if (any) pending.push_back(e);
    endfunction

    function void note_loss(longint cycle, bit required);
      loss_cycle.push_back(cycle);
      loss_required.push_back(required);
    endfunction

    // Words still expected, under the live outcome of each event that expects
    // most. An event closed long ago counts under the outcome that expects
    // least, because a disabled event that fits both never settles.
    function int outstanding();
      int count = 0;
      foreach (pending[i]) begin
        bit recent = lul_log::now - pending[i].close_cycle < 8000;
        int chosen = -1;
        foreach (pending[i].outcomes[o]) begin
          int unseen = pending[i].outcomes[o].unseen();
          if (!pending[i].outcomes[o].alive) continue;
          if (chosen < 0 || (recent ? unseen > chosen : unseen < chosen)) chosen = unseen;
        end
        if (chosen > 0) count += chosen;
      end
      return count;
    endfunction

    function void take(lul_decision_t w, longint cycle);
      lul_slot slot;
      bit      fits [$];
      bit      any;
      string   text;

      if (^w !== 1'b0) lul_log::error($sformatf("parity: %s", word_text(w)));
      if (config_rise_first.size() == 0) begin
        if (config_state == 0 && w.flags.config_error)
          lul_log::error($sformatf("config_error without a configuration error: %s", word_text(w)));
        if (config_state == 1 && !w.flags.config_error)
          lul_log::error($sformatf("config_error missing while the error is raised: %s", word_text(w)));
      end

      if (!expect_words) begin
        log_word(w, cycle, -1);
        return;
      end

      foreach (pending[i]) begin
        if (pending[i].crossing != int'(w.crossing)) continue;
        any = 1'b0;
        fits.delete();
        foreach (pending[i].outcomes[o]) begin
          bit fit = 1'b0;
          if (pending[i].outcomes[o].alive) begin
            slot = pending[i].outcomes[o].find(int'(w.road));
            if (slot != null && !slot.seen)
              foreach (slot.options[k]) fit |= same_word(slot.options[k], w);
          end
          fits.push_back(fit);
          any |= fit;
        end
        if (!any) continue;

        foreach (pending[i].outcomes[o]) begin
          if (!fits[o]) begin
            pending[i].outcomes[o].alive = 1'b0;
            continue;
          end
          slot            = pending[i].outcomes[o].find(int'(w.road));
          slot.seen       = 1'b1;
          slot.seen_cycle = cycle;
        end
        check_config_error(w, pending[i].close_cycle, cycle);
        log_word(w, cycle, pending[i].close_cycle);
        retire(i);
        return;
      end

      // no event takes the word: name the nearest expectation
      text = "";
      foreach (pending[i]) begin
        if (pending[i].crossing != int'(w.crossing)) continue;
        foreach (pending[i].outcomes[o]) begin
          slot = pending[i].outcomes[o].find(int'(w.road));
          if (slot == null) continue;
          text = $sformatf(
              "%s\n          expected %s%s",
              text,
              word_text(
                  slot.options[0]
              ),
              slot.seen ? " (already taken)" : ""
          );
        end
      end
      if (text == "") text = "\n          no candidate of this crossing and road";
      lul_log::error($sformatf("unexpected word %s%s", word_text(w), text));
      log_word(w, cycle, -1);
    endfunction

    // 1 when a span holds the error over the whole of [first, last], 0 when
    // none touches it, 2 otherwise
    function int config_raised(longint first, longint last);
      int state = 0;
      foreach (config_rise_first[k]) begin
        if (last < config_rise_first[k] || first >= config_fall_last[k]) continue;
        if (first >= config_rise_last[k] && last < config_fall_first[k]) return 1;
        state = 2;
      end
      return state;
    endfunction

    function void set_config_rise(longint first, longint last);
      config_rise_first.push_back(first);
      config_rise_last.push_back(last);
      config_fall_first.push_back(64'h7FFF_FFFF_FFFF_FFFF);
      config_fall_last.push_back(64'h7FFF_FFFF_FFFF_FFFF);
    endfunction

    function void set_config_fall(longint first, longint last);
      config_fall_first[$] = first;
      config_fall_last[$]  = last;
    endfunction

    // A word carries config_error when the error was raised at the start of
    // its event's scan or when it was queued. The word was queued at some
    // cycle between the close and the port.
    protected function void check_config_error(lul_decision_t w, longint close, longint cycle);
      int at_scan;
      int at_queue;
      int expected;
      if (config_rise_first.size() == 0) return;
      at_scan  = config_raised(close, close + ScanSlack);
      at_queue = config_raised(close, cycle);
      if (at_scan == 1 || at_queue == 1) expected = 1;
      else if (at_scan == 0 && at_queue == 0) expected = 0;
      else expected = 2;
      if (expected != 2 && w.flags.config_error != expected[0])
        lul_log::error($sformatf("config_error %0b, expected %0b (event closed at cycle %0d): %s",
                                 w.flags.config_error, expected[0], close, word_text(w)));
    endfunction

    protected function void log_word(lul_decision_t w, longint cycle, longint close);
      words.push_back(w);
      word_cycle.push_back(cycle);
      word_loss.push_back(w.flags.loss);
      word_close.push_back(close);
      if (w.flags.param_error || w.flags.uncorrectable || w.flags.input_error) aborted_words++;
    endfunction

    // an event leaves once a single live outcome is complete
    protected function void retire(int index);
      int live = 0;
      bit done = 1'b0;
      foreach (pending[index].outcomes[o]) begin
        if (!pending[index].outcomes[o].alive) continue;
        live++;
        done = pending[index].outcomes[o].unseen() == 0;
      end
      if (live == 1 && done) pending.delete(index);
    endfunction

    // Missing words, each event taken under its live outcome that misses least
    function int missing(bit report);
      int total = 0;
      int shown = 0;
      foreach (pending[i]) begin
        int best = -1;
        int best_index = -1;
        foreach (pending[i].outcomes[o]) begin
          if (!pending[i].outcomes[o].alive) continue;
          if (best < 0 || pending[i].outcomes[o].unseen() < best) begin
            best       = pending[i].outcomes[o].unseen();
            best_index = o;
          end
        end
        if (best < 0) begin
          lul_log::error($sformatf(
                         "event of crossing %0d: its words fit no single view", pending[i].crossing
                         ));
          continue;
        end
        total += best;
        if (report && best > 0 && shown < 10) begin
          foreach (pending[i].outcomes[best_index].slots[s]) begin
            if (pending[i].outcomes[best_index].slots[s].seen) continue;
            lul_log::note($sformatf(
                          "no word for %s (closed at cycle %0d)",
                          word_text(
                              pending[i].outcomes[best_index].slots[s].options[0]
                          ),
                          pending[i].close_cycle
                          ));
            shown++;
          end
        end
      end
      return total;
    endfunction

    // Loss flag against the loss events. Each word with the flag needs a loss
    // before it that no earlier word reported, and a known loss is reported by
    // one of the next words that were queued after it.
    function void check_loss(int unsigned unknown_losses);
      int known;
      int flagged = 0;
      longint sorted[$];

      sorted = loss_cycle;
      sorted.sort();

      foreach (word_cycle[i]) begin
        if (!word_loss[i]) continue;
        flagged++;
        known = 0;
        foreach (sorted[k]) if (sorted[k] < word_cycle[i]) known++;
        if (flagged > known + int'(unknown_losses))
          lul_log::error(
              $sformatf(
              "loss flag without a loss: %s at cycle %0d", word_text(words[i]), word_cycle[i]));
      end

      foreach (loss_cycle[k]) begin
        int after = 0;
        bit seen = 1'b0;
        bit bound = 1'b0;
        if (!loss_required[k]) continue;
        foreach (word_cycle[i]) begin
          if (word_cycle[i] <= loss_cycle[k]) continue;
          after++;
          seen |= word_loss[i];
          if (word_close[i] >= loss_cycle[k] || after >= WordsInFlight) begin
            bound = 1'b1;
            break;
          end
        end
        if (bound && !seen)
          lul_log::error($sformatf(
                         "loss at cycle %0d not reported by the words after it", loss_cycle[k]));
      end
    endfunction
  endclass

  // ==========================================================================
  // Back door of the parameter load and the road table
  // ==========================================================================

  // Counter slots of the register file, address bits [7:1] of page 0x01
  localparam int LoadCounters = 56;

  // What a load, its passing check and the road writes leave in the block,
  // as the hooks of tb_faults read it. TMR registers show all three copies.
  typedef struct {
    logic [CodeBits-1:0] bank        [2][BankWords];
    logic [7:0]          check       [3];   // check state: checking, issue, word
    logic [1:0]          bank_state  [3];   // bank pointer: valid, active
    logic [15:0]         crc_expected;      // parameter store, taken at the reload
    logic [15:0]         crc;               // parameter store, CRC of the last check
    logic                check_double;
    logic [15:0]         reg_crc     [3];   // register file, CRC_HI and CRC_LO
    logic                reg_crc_parity[3];
    logic [7:0]          reg_crc_stage;
    logic [7:0]          status;
    logic [15:0]         counter     [LoadCounters];
    lul_road_t           road        [Roads][3];
  } lul_load_state_t;

  // The hooks are given by tb_faults, which a gate-level run leaves out, so
  // hook stays null there and the environment uses the front door. Each
  // write is a deposit of the registers that a front-door load sets, made at
  // the next falling edge.
  virtual class lul_backdoor;
    static lul_backdoor hook;

    // bank holds code, and a check of it against crc has just passed
    pure virtual function void load(bit bank, logic [CodeBits-1:0] code[BankWords],
                                    bit [15:0] crc);

    // entry index of the road table, committed by a write of its four bytes
    pure virtual function void road(int index, lul_road_t entry);

    // a load or road write is waiting for its falling edge
    pure virtual function bit busy();

    pure virtual function void peek(output lul_load_state_t state);
  endclass

  // Code word of one bank word, the Hsiao code of rtl/prim/lul_secded_enc.sv
  function automatic logic [CodeBits-1:0] param_code(logic [DataBits-1:0] data);
    logic [CodeBits-DataBits-1:0] check;
    for (int r = 0; r < CodeBits - DataBits; r++) check[r] = ^(data & SecdedRows64[r]);
    return {check, data};
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================

  class lul_env;
    virtual lul_tb_if       vif;
    string                  test_name;
    int                     copies;
    lul_i2c_master          i2c;
    lul_scoreboard          sb;
    lul_align_model         align;

    // cycles, the loop drives the inputs of cycle + 1
    longint                 cycle;
    longint                 max_cycles;
    bit                     in_reset;
    bit                     reset_seen;
    int                     reset_edges;
    bit                     synced;
    bit                     started;

    // committed settings as the testbench wrote them
    lul_view                view;
    lul_view                view_prev;
    longint                 ambiguous_until;
    int                     orbit;
    int                     window;
    int                     scrub;
    int                     alarm_mask;
    bit                     alarm_mask_failing;
    longint                 hold_from;
    longint                 hold_until;
    byte unsigned           bank_image         [     2] [ParamBytes];
    lul_model               params             [     2];
    bit                     active_bank;
    bit                     bank_valid;
    bit                     reload_open;
    bit                     param_error_mode;
    bit                     reload_failed_seen;
    bit                     write_refused_seen;
    bit               [7:0] status_cleared;

    // Parameters and road entries go in by the back door while the block is
    // disabled and idle, where tb_faults gives it. A test of the load path
    // sets front_door, and +FRONT_DOOR sets it for any test.
    bit                     front_door;
    int unsigned            backdoor_loads;
    int unsigned            backdoor_roads;

    // stimulus
    lul_hit_t               hit_queue          [Layers] [         $];
    longint                 hit_cycle          [Layers] [         $];
    longint                 bunch_cycles       [     $];
    longint                 promised_until     [     $];
    int                     promised_count     [     $];
    bit                     junk;
    bit                     steady_lines;
    int                     ready_percent;
    longint                 last_hit_cycle;
    bit                     stop_traffic;

    // stimulus of the first cycle after the internal reset
    longint                 reset_end_cycle;
    int                     first_cycle_layer;
    lul_hit_t               first_cycle_hit;
    bit                     first_cycle_start;

    // monitor
    bit                     prev_valid;
    bit                     prev_ready;
    lul_decision_t          prev_word;
    longint                 first_valid;
    longint                 word_first_valid   [     $];
    bit                     prev_scl;
    bit                     prev_sda_oe;

    // end-of-test checks
    bit                     overflow_allowed;
    bit                     align_exact;
    int unsigned            param_double_min;

    // faults a word may show, and limits of the fault counters by name
    bit                     allow_corrected;
    bit                     allow_uncorrectable;
    bit                     allow_input_error;
    int unsigned            count_min          [string];
    int unsigned            count_max          [string];

    localparam int ChangeMargin = 256;

    function new(virtual lul_tb_if vif, string test_name, int copies);
      this.vif          = vif;
      this.test_name    = test_name;
      this.copies       = copies;
      i2c               = new(vif, 7'h50 | 7'(I2cAddressSel));
      sb                = new();
      max_cycles        = 2_000_000;
      steady_lines      = $test$plusargs("STEADY_LINES");
      junk              = !steady_lines;
      ready_percent     = 100;
      align_exact       = 1'b1;
      first_cycle_layer = -1;
      front_door        = $test$plusargs("FRONT_DOOR");
      restart_state();
    endfunction

    // ------------------------------------------------------------------------
    // State after a reset of the block
    // ------------------------------------------------------------------------

    function void restart_state();
      lul_model road_table = new();
      align           = new();
      view            = new(road_table, 1'b0);
      view_prev       = null;
      ambiguous_until = -1;
      orbit           = DefaultOrbit;
      window          = ResetWindow;
      scrub           = ResetScrub;
      alarm_mask      = 0;
      alarm_mask_failing = 1'b0;
      hold_from       = -1;
      hold_until      = -1;
      foreach (bank_image[b, a]) bank_image[b][a] = 8'h00;
      params[0]          = new();
      params[1]          = new();
      active_bank        = 1'b0;
      bank_valid         = 1'b0;
      reload_open        = 1'b0;
      reload_failed_seen = 1'b0;
      write_refused_seen = 1'b0;
      status_cleared     = '0;
      synced             = 1'b0;
      sb.clear();
      word_first_valid.delete();
    endfunction

    function void drop_stimulus();
      foreach (hit_queue[l]) begin
        hit_queue[l].delete();
        hit_cycle[l].delete();
      end
      bunch_cycles.delete();
      promised_until.delete();
      promised_count.delete();
    endfunction

    // ------------------------------------------------------------------------
    // Clock loop
    // ------------------------------------------------------------------------

    task automatic start();
      vif.bunch_reset    <= 1'b0;
      vif.layer_valid    <= '0;
      vif.layer_hit      <= '0;
      vif.decision_ready <= 1'b0;
      vif.scl            <= 1'b1;
      vif.sda_low        <= 1'b0;
      vif.address_sel    <= 3'(I2cAddressSel);
      vif.inject_request <= 1'b0;
      vif.upset_request  <= 1'b0;
      in_reset = 1'b1;
      started  = 1'b1;
      fork
        clock_loop();
      join_none
    endtask

    task automatic clock_loop();
      forever begin
        @(posedge vif.clk);
        cycle++;
        lul_log::now = cycle;
        monitor();
        align_step();
        drive();
        if (cycle % 100_000 == 0)
          lul_log::debug($sformatf(
                         "words %0d, expected %0d, in flight %0d, stimulus %0b",
                         sb.words.size(),
                         sb.outstanding(),
                         in_flight(),
                         stimulus_pending()
                         ));
        if (cycle > max_cycles) begin
          lul_log::error($sformatf("watchdog: test still running after %0d cycles", max_cycles));
          void'(sb.missing(1'b1));
          finish();
        end
      end
    endtask

    function void finish();
      if (lul_log::errors == 0) begin
        $display("TEST %s PASSED", test_name);
        $finish;
        return;
      end
      $display("TEST %s FAILED with %0d errors, the first at cycle %0d", test_name,
               lul_log::errors, lul_log::first_error_cycle);
      $fatal(1, "test failed");
    endfunction

    task automatic wait_cycles(longint count);
      repeat (count) @(posedge vif.clk);
    endtask

    task automatic wait_until(longint target);
      while (cycle < target) @(posedge vif.clk);
    endtask

    // ------------------------------------------------------------------------
    // Monitor
    // ------------------------------------------------------------------------

    function void monitor();
      if (!vif.rst_n) reset_seen = 1'b1;
      if (!reset_seen) return;
      if (!vif.rst_n || in_reset) begin
        if (vif.decision_valid !== 1'b0) lul_log::error("decision_valid_o not low in reset");
        if (vif.sda_oe !== 1'b0) lul_log::error("sda_oe_o not low in reset");
        if (vif.alarm !== 1'b0) lul_log::error("alarm_o not low in reset");
        prev_valid  = 1'b0;
        prev_ready  = 1'b0;
        prev_scl    = vif.scl;
        prev_sda_oe = 1'b0;
        return;
      end

      if ($isunknown(vif.decision_valid)) lul_log::error("decision_valid_o unknown");
      if ($isunknown(vif.sda_oe)) lul_log::error("sda_oe_o unknown");
      if ($isunknown(vif.alarm)) lul_log::error("alarm_o unknown");

      // held while not taken
      if (prev_valid && !prev_ready) begin
        if (vif.decision_valid !== 1'b1)
          lul_log::error(
              $sformatf(
              "decision_valid_o dropped before the word was taken: %s", word_text(prev_word)));
        else if (vif.decision !== prev_word)
          lul_log::error($sformatf(
                         "decision_o changed while not taken: %s then %s",
                         word_text(
                             prev_word
                         ),
                         word_text(
                             vif.decision
                         )
                         ));
      end
      if (vif.decision_valid === 1'b1 && !(prev_valid && !prev_ready)) first_valid = cycle;

      if (vif.decision_valid === 1'b1 && vif.decision_ready === 1'b1) begin
        if ($isunknown(vif.decision)) lul_log::error("decision_o unknown while taken");
        else begin
          lul_log::debug($sformatf("word %s", word_text(vif.decision)));
          sb.take(vif.decision, cycle);
          word_first_valid.push_back(first_valid);
        end
      end
      prev_valid = vif.decision_valid === 1'b1;
      prev_ready = vif.decision_ready === 1'b1;
      prev_word  = vif.decision;

      // a target changes SDA only while SCL is low
      if (vif.scl && prev_scl && vif.sda_oe !== prev_sda_oe)
        lul_log::error("sda_oe_o changed while SCL was high");
      prev_scl    = vif.scl;
      prev_sda_oe = vif.sda_oe;
    endfunction

    // ------------------------------------------------------------------------
    // Aligner model in lock step, and expected words at every close
    // ------------------------------------------------------------------------

    function void align_step();
      lul_hit_t hits[Layers];

      if (!vif.rst_n) begin
        if (!in_reset) drop_stimulus();
        in_reset    = 1'b1;
        reset_edges = 0;
        synced      = 1'b0;
        return;
      end
      if (in_reset) begin
        reset_edges++;
        if (reset_edges == 2) begin
          in_reset        = 1'b0;
          reset_end_cycle = cycle;
          restart_state();
        end
        return;
      end

      foreach (hits[l]) hits[l] = vif.layer_hit[l];
      align.hold = cycle >= hold_from && cycle < hold_until;
      align.cycle(vif.bunch_reset, vif.layer_valid, hits);
      if (vif.bunch_reset) synced = 1'b1;
      // A bunch reset or an ORBIT change that flushes nothing drops nothing, so
      // its loss flag is allowed but not required
      if (align.loss)
        sb.note_loss(cycle,
                     (align.drop_late | align.drop_order | align.drop_overflow |
                             align.drop_discard | align.drop_flush) != '0);
      if (align.event_closed && align.event_mask != '0)
        make_event(align.event_crossing, align.event_mask, align.event_hits);
    endfunction

    function void make_event(int crossing, bit [31:0] mask, lul_hit_t hits[Layers]);
      lul_event_exp e;
      if (!sb.expect_words) return;
      e = new();
      e.crossing    = crossing;
      e.mask        = mask;
      e.hits        = hits;
      e.close_cycle = cycle;
      e.outcomes.push_back(make_outcome(e, view, reload_open));
      if (view_prev != null && cycle <= ambiguous_until)
        e.outcomes.push_back(make_outcome(e, view_prev, reload_open));
      sb.add(e);
    endfunction

    function lul_outcome make_outcome(lul_event_exp e, lul_view v, bit both_banks);
      lul_outcome    outcome = new(v);
      lul_decision_t list             [$];
      lul_slot       slot;

      if (!v.enable) return outcome;
      v.road_table.event_words(e.crossing, e.mask, e.hits, list);
      foreach (list[i]) begin
        slot      = new();
        slot.road = int'(list[i].road);
        slot.options.push_back(road_word(e, v, slot.road, int'(list[i].hit_count), active_bank));
        if (both_banks)
          slot.options.push_back(road_word(e, v, slot.road, int'(list[i].hit_count), !active_bank));
        widen(slot);
        outcome.slots.push_back(slot);
      end
      return outcome;
    endfunction

    // Score one road of an event with the parameters of a bank
    function lul_decision_t road_word(lul_event_exp e, lul_view v, int road, int count, bit bank);
      int            layers   [$];
      int            drift    [$];
      int            tot      [$];
      int            ht       [$];
      int            offset;
      int            score;
      bit            decision;
      lul_decision_t w;

      for (int l = 0; l < Layers; l++) begin
        if (!e.mask[l]) continue;
        offset = int'(e.hits[l].straw) * 16 - (v.road_table.road_base[road] * 16 + v.road_table.road_slope[road] * l);
        if (offset < 0) offset = -offset;
        if (offset > v.road_table.road_half_width[road] * 16) continue;
        layers.push_back(l);
        drift.push_back(int'(e.hits[l].drift));
        tot.push_back(int'(e.hits[l].tot));
        ht.push_back(int'(e.hits[l].ht));
      end
      if (layers.size() != count)
        lul_log::error(
            $sformatf(
            "testbench: road %0d matches %0d layers, the model says %0d", road, layers.size(), count
            ));
      params[bank].score(layers, drift, tot, ht, score, decision);

      w           = '0;
      w.crossing  = CrossingWidth'(e.crossing);
      w.road      = RoadWidth'(road);
      w.hit_count = CountWidth'(count);
      w.score     = ScoreWidth'(score);
      w.decision  = score >= v.road_table.threshold;
      w.bank      = bank;
      if (param_error_mode) begin
        w.score             = '0;
        w.decision          = 1'b0;
        w.flags.param_error = 1'b1;
      end
      return lul_model::with_parity(w);
    endfunction

    // ------------------------------------------------------------------------
    // Faults allowed in words
    // ------------------------------------------------------------------------

    // Words of roads not yet seen may also come corrected or aborted
    function void allow_faults(bit corrected, bit uncorrectable, bit input_error);
      allow_corrected     = corrected;
      allow_uncorrectable = uncorrectable;
      allow_input_error   = input_error;
      foreach (sb.pending[i])
      foreach (sb.pending[i].outcomes[o])
      foreach (sb.pending[i].outcomes[o].slots[k])
      if (!sb.pending[i].outcomes[o].slots[k].seen) widen(sb.pending[i].outcomes[o].slots[k]);
    endfunction

    function void widen(lul_slot slot);
      int base = slot.options.size();
      for (int k = 0; k < base; k++) begin
        lul_decision_t w = slot.options[k];
        lul_decision_t fixed = w;
        fixed.flags.corrected = 1'b1;
        if (allow_corrected) add_option(slot, fixed);
        if (allow_uncorrectable) begin
          add_option(slot, aborted(w, 1'b1, 1'b0));
          add_option(slot, aborted(fixed, 1'b1, 1'b0));
        end
        if (allow_input_error) add_option(slot, aborted(w, 1'b0, 1'b1));
      end
    endfunction

    static function lul_decision_t aborted(lul_decision_t w, bit uncorrectable, bit input_error);
      w.score                   = '0;
      w.decision                = 1'b0;
      w.flags.uncorrectable     = w.flags.uncorrectable | uncorrectable;
      w.flags.input_error       = w.flags.input_error | input_error;
      return lul_model::with_parity(w);
    endfunction

    static function void add_option(lul_slot slot, lul_decision_t w);
      foreach (slot.options[k]) if (same_word(slot.options[k], w)) return;
      slot.options.push_back(lul_model::with_parity(w));
    endfunction

    // Fault counters are zero unless a test gives limits
    function void expect_count(string name, int unsigned min, int unsigned max = 16'hFFFF);
      count_min[name] = min;
      count_max[name] = max;
    endfunction

    function void check_count(string name, int unsigned value);
      int unsigned min = count_min.exists(name) ? count_min[name] : 0;
      int unsigned max = count_max.exists(name) ? count_max[name] : 0;
      if (value < min || value > max)
        lul_log::error($sformatf("%s %0d, expected %0d to %0d", name, value, min, max));
    endfunction

    // ------------------------------------------------------------------------
    // Drivers
    // ------------------------------------------------------------------------

    function void drive();
      longint                next = cycle + 1;
      bit       [Layers-1:0] valid = '0;
      lul_hit_t              hits             [Layers];

      foreach (hits[l]) begin
        hits[l] = junk ? lul_hit_t'($urandom()) : '0;
        while (hit_cycle[l].size() > 0 && hit_cycle[l][0] < next) begin
          lul_log::error(
              $sformatf(
              "testbench: hit of layer %0d for cycle %0d not presented", l, hit_cycle[l][0]));
          void'(hit_cycle[l].pop_front());
          void'(hit_queue[l].pop_front());
        end
        if (hit_cycle[l].size() > 0 && hit_cycle[l][0] == next) begin
          void'(hit_cycle[l].pop_front());
          hits[l]        = hit_queue[l].pop_front();
          valid[l]       = 1'b1;
          last_hit_cycle = next;
        end
      end
      if (cycle == reset_end_cycle && first_cycle_layer >= 0) begin
        valid[first_cycle_layer] = 1'b1;
        hits[first_cycle_layer]  = first_cycle_hit;
        first_cycle_layer        = -1;
      end
      if (cycle == reset_end_cycle && first_cycle_start) begin
        vif.sda_low <= 1'b1;
        first_cycle_start = 1'b0;
      end
      vif.layer_valid <= valid;
      foreach (hits[l]) vif.layer_hit[l] <= hits[l];

      while (bunch_cycles.size() > 0 && bunch_cycles[0] < next) void'(bunch_cycles.pop_front());
      vif.bunch_reset <= bunch_cycles.size() > 0 && bunch_cycles[0] == next;

      vif.decision_ready <= $urandom_range(99) < ready_percent;
    endfunction

    // next cycle, at least lead cycles ahead, in which the counter holds the
    // crossing, in its first (phase 0) or second cycle
    function longint cycle_of(int crossing, int phase = 0, int lead = 3);
      longint ahead;
      if (!synced) lul_log::error("testbench: crossing asked before the counter was synced");
      ahead = 2 * align.distance(align.counter, crossing) - longint'(align.second) + phase;
      while (ahead < lead) ahead += 2 * orbit;
      return cycle + 1 + ahead;
    endfunction

    function int crossing_ahead(int count);
      return (align.counter + count) % orbit;
    endfunction

    // crossing the counter will hold in a future cycle
    function int crossing_at(longint at);
      return int'((align.counter + (at - cycle - 1 + longint'(align.second)) / 2) % orbit);
    endfunction

    function void schedule_hit(int layer, longint at, lul_hit_t hit);
      int index = hit_cycle[layer].size();
      if (at <= cycle + 1) begin
        lul_log::error($sformatf("testbench: hit of layer %0d scheduled in the past", layer));
        return;
      end
      while (index > 0 && hit_cycle[layer][index-1] > at) index--;
      if (index > 0 && hit_cycle[layer][index-1] == at) begin
        lul_log::error($sformatf("testbench: two hits of layer %0d in cycle %0d", layer, at));
        return;
      end
      hit_cycle[layer].insert(index, at);
      hit_queue[layer].insert(index, hit);
    endfunction

    // hits of one crossing, presented while the counter holds it
    function longint schedule_event(int crossing, bit [31:0] valid, lul_hit_t hits[Layers],
                                    int phase = 0);
      return schedule_event_at(crossing, valid, hits, cycle_of(crossing, phase));
    endfunction

    function longint schedule_event_at(int crossing, bit [31:0] valid, lul_hit_t hits[Layers],
                                       longint at);
      foreach (hits[l]) begin
        if (!valid[l]) continue;
        hits[l].crossing = CrossingWidth'(crossing);
        schedule_hit(l, at, hits[l]);
      end
      promised_until.push_back(at + 2 * window + 8);
      promised_count.push_back(candidates_of(valid, hits));
      return at;
    endfunction

    // candidates of an event, the most that a table still in use makes
    function int candidates_of(bit [31:0] valid, lul_hit_t hits[Layers]);
      lul_decision_t list      [$];
      int            count = 0;
      if (view.enable) begin
        view.road_table.event_words(0, valid, hits, list);
        count = list.size();
      end
      if (view_prev != null && view_prev.enable && cycle <= ambiguous_until) begin
        view_prev.road_table.event_words(0, valid, hits, list);
        if (list.size() > count) count = list.size();
      end
      return count;
    endfunction

    // words expected, and candidates of crossings not closed yet
    function int in_flight();
      int count = sb.outstanding();
      for (int i = promised_until.size() - 1; i >= 0; i--) begin
        if (promised_until[i] < cycle) begin
          promised_until.delete(i);
          promised_count.delete(i);
        end else count += promised_count[i];
      end
      return count;
    endfunction

    function void schedule_bunch_reset(longint at);
      bunch_cycles.push_back(at);
      bunch_cycles.sort();
    endfunction

    function bit stimulus_pending();
      foreach (hit_cycle[l]) if (hit_cycle[l].size() > 0) return 1'b1;
      return bunch_cycles.size() > 0;
    endfunction

    // ------------------------------------------------------------------------
    // Reset and bring-up
    // ------------------------------------------------------------------------

    task automatic apply_reset(int cycles = 8);
      @(negedge vif.clk);
      vif.rst_n <= 1'b0;
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n <= 1'b1;
      while (in_reset) @(posedge vif.clk);
    endtask

    // A reset that cuts a transfer: the bus is released while the block is in
    // reset, and a hit and the SDA edge of a START come in the first cycle
    // after it
    task automatic apply_reset_with_first_cycle(int layer, lul_hit_t hit);
      first_cycle_layer = layer;
      first_cycle_hit   = hit;
      first_cycle_start = 1'b1;
      @(negedge vif.clk);
      vif.rst_n   <= 1'b0;
      vif.scl     <= 1'b1;
      vif.sda_low <= 1'b0;
      repeat (8) @(negedge vif.clk);
      vif.rst_n <= 1'b1;
      while (in_reset) @(posedge vif.clk);
    endtask

    // flip bits of a stored parameter word
    task automatic inject(bit bank, int word, bit [CodeBits-1:0] mask);
      @(posedge vif.clk);
      vif.inject_bank    <= bank;
      vif.inject_word    <= WordAddrWidth'(word);
      vif.inject_mask    <= mask;
      vif.inject_request <= 1'b1;
      @(posedge vif.clk);
      vif.inject_request <= 1'b0;
    endtask

    // one synchronizer flop at its reset value for one cycle
    task automatic upset(int chain, int stage);
      @(posedge vif.clk);
      vif.upset_chain   <= chain;
      vif.upset_stage   <= stage;
      vif.upset_request <= 1'b1;
      @(posedge vif.clk);
      vif.upset_request <= 1'b0;
      @(posedge vif.clk);
    endtask

    // counter in step with the model, after an out-of-phase bunch reset
    task automatic sync_counter();
      schedule_bunch_reset(cycle + 4);
      while (!synced) @(posedge vif.clk);
      wait_cycles(2);
    endtask

    task automatic check_identity();
      byte unsigned data[$];
      read_regs(RegId, 3, data);
      lul_log::check(data[0] == 8'h4C, $sformatf("ID reads 0x%02x", data[0]));
      lul_log::check(data[1] == 8'h01, $sformatf("VERSION reads 0x%02x", data[1]));
      lul_log::check(data[2] == copies, $sformatf(
                     "BUILD reads %0d, the build has %0d copies", data[2], copies));
    endtask

    // ------------------------------------------------------------------------
    // Register access
    // ------------------------------------------------------------------------

    task automatic write_regs(bit [15:0] address, byte unsigned data[$], output bit acks[$]);
      bit address_ack;
      i2c.write(address, data, address_ack, acks);
      if (i2c.abort) return;
      if (!address_ack)
        lul_log::error($sformatf(
                       "I2C: address not acknowledged, write 0x%04x (ACK sampled at cycle %0d)",
                       address,
                       i2c.sample_cycle
                       ));
    endtask

    task automatic write_reg(bit [15:0] address, byte unsigned value, bit expect_ack = 1'b1);
      bit acks[$];
      write_regs(address, '{value}, acks);
      if (i2c.abort) return;
      if (acks.size() == 1 && acks[0] != expect_ack)
        lul_log::error(
            $sformatf(
            "write of 0x%02x to 0x%04x answered %s", value, address, acks[0] ? "ACK" : "NACK"));
    endtask

    task automatic read_regs(bit [15:0] address, int count, output byte unsigned data[$]);
      bit address_ack;
      i2c.read(address, count, address_ack, data);
      if (!address_ack && !i2c.abort) begin
        lul_log::error($sformatf(
                       "I2C: address not acknowledged, read 0x%04x (ACK sampled at cycle %0d)",
                       address,
                       i2c.sample_cycle
                       ));
        repeat (count) data.push_back(8'h00);
      end
    endtask

    task automatic read_reg(bit [15:0] address, output byte unsigned value);
      byte unsigned data[$];
      read_regs(address, 1, data);
      value = data[0];
    endtask

    // low byte first, which latches the high byte
    task automatic read_counter(bit [15:0] address, output int unsigned value);
      byte unsigned data[$];
      read_regs(address, 2, data);
      value = {data[1], data[0]};
    endtask

    task automatic read_counters(output lul_counters_t c);
      byte unsigned data[$];
      for (int l = 0; l < Layers; l++) read_counter(RegDropBase + 16'(2 * l), c.drop[l]);
      read_counter(RegLate, c.late);
      read_counter(RegOrder, c.order);
      read_counter(RegOverflow, c.overflow);
      read_counter(RegDiscard, c.discard);
      read_counter(RegFlush, c.flush);
      read_counter(RegFifoEcc, c.fifo_ecc);
      read_counter(RegCandidates, c.candidates);
      read_counter(RegCandOverflow, c.cand_overflow);
      read_counter(RegEventParity, c.event_parity);
      read_counter(RegRoadsDone, c.roads_done);
      read_counter(RegRoadsAborted, c.roads_aborted);
      read_counter(RegMismatch, c.mismatch);
      read_counter(RegParamDouble, c.param_double);
      read_counter(RegParamSingle, c.param_single);
      read_counter(RegInputError, c.input_error);
      read_counter(RegDecisions, c.decisions);
      read_counter(RegFifoCorrected, c.fifo_corrected);
      read_counter(RegLapped, c.lapped);
      read_counter(RegCorrectedFirst, c.corrected_first);
      read_counter(RegCorrectedSecond, c.corrected_second);
      read_counter(RegDoubleFault, c.double_fault);
      read_counter(RegScrubCorrected, c.scrub_corrected);
      read_counter(RegScrubDouble, c.scrub_double);
      read_counter(RegConfigParity, c.config_parity);
    endtask

    // ------------------------------------------------------------------------
    // Settings
    // ------------------------------------------------------------------------

    function lul_model table_copy();
      lul_model copy = new view.road_table;
      return copy;
    endfunction

    // THRESHOLD, MIN_HITS, MIN_HT and WINDOW in one transfer, while disabled
    task automatic configure(int threshold, int min_hits, int min_ht, int window);
      bit       acks                      [$];
      lul_model road_table = table_copy();
      write_regs(RegThreshold, '{8'(threshold), 8'(min_hits), 8'(min_ht), 8'(window)}, acks);
      foreach (acks[i]) if (!acks[i]) lul_log::error($sformatf("configure: byte %0d refused", i));
      road_table.set_config(threshold, min_hits, min_ht);
      view        = new(road_table, view.enable);
      this.window = window;
      align.set_window(window);
      align.min_hits = min_hits;
    endtask

    task automatic set_orbit(int value);
      bit acks[$];
      write_regs(RegOrbitLo, '{8'(value), 8'(value >> 8)}, acks);
      foreach (acks[i]) if (!acks[i]) lul_log::error("ORBIT write refused");
      orbit = value;
      align.set_orbit(value);
      synced = 1'b0;
    endtask

    task automatic set_alarm_mask(int mask);
      write_reg(RegAlarmMask, 8'(mask));
      alarm_mask         = mask;
      alarm_mask_failing = 1'b0;
    endtask

    // the mask in use, zero while ALARM_MASK fails its parity
    function bit [7:0] mask_in_use();
      return alarm_mask_failing ? 8'h00 : 8'(alarm_mask);
    endfunction

    // A live change may meet events in flight, which are then allowed to
    // follow either the old or the new table
    task automatic write_road(int road, int base, int slope, int half_width, bit enable,
                              bit live = 1'b0);
      bit       acks                      [$];
      lul_model road_table = table_copy();
      lul_view  next;
      road_table.set_road(road, base, slope, half_width, enable);
      next = new(road_table, view.enable);
      if (!live && backdoor_idle()) begin
        lul_road_t entry = '0;
        entry.base       = 8'(base);
        entry.slope      = 8'(slope);
        entry.half_width = 4'(half_width);
        entry.enable     = enable;
        entry.parity     = ^entry;
        lul_backdoor::hook.road(road, entry);
        do @(posedge vif.clk); while (lul_backdoor::hook.busy());
        view = next;
        backdoor_roads++;
        return;
      end
      if (live) begin_change(next);
      write_regs(RegRoadBase + 16'(4 * road), '{8'(base), 8'(slope), 8'(half_width), 8'(enable)},
                 acks);
      if (i2c.abort) return;
      foreach (acks[i])
        if (!acks[i]) lul_log::error($sformatf("road %0d byte %0d refused", road, i));
      if (live) end_change();
      else view = next;
    endtask

    task automatic set_enable(bit enable, bit live = 1'b0);
      lul_view next = new(view.road_table, enable);
      if (live) begin_change(next);
      else view = next;
      write_reg(RegControl, 8'(enable));
      if (live) end_change();
    endtask

    function void begin_change(lul_view next);
      view_prev       = view;
      view            = next;
      ambiguous_until = 64'h7FFF_FFFF_FFFF_FFFF;
      foreach (sb.pending[i]) begin
        if (sb.pending[i].close_cycle < cycle - ChangeMargin) continue;
        sb.pending[i].outcomes.push_back(make_outcome(sb.pending[i], next, reload_open));
      end
    endfunction

    function void end_change();
      ambiguous_until = cycle + ChangeMargin;
    endfunction

    // ------------------------------------------------------------------------
    // Parameters
    // ------------------------------------------------------------------------

    // Write an image into the shadow bank; refused bytes are tried again
    task automatic load_params(byte unsigned image[ParamBytes], int chunk = 116, int retries = 20,
                               output int unsigned refused);
      bit           shadow = !active_bank;
      int           todo                  [$];
      int           again                 [$];
      byte unsigned data                  [$];
      bit           acks                  [$];
      lul_model     model;

      refused = 0;
      for (int a = 0; a < ParamBytes; a++) todo.push_back(a);
      for (int attempt = 0; attempt <= retries && todo.size() > 0; attempt++) begin
        again.delete();
        if (attempt > 0) wait_cycles(400);
        // contiguous runs of the addresses left
        for (int i = 0; i < todo.size();) begin
          int first = todo[i];
          int count = 1;
          while (i + count < todo.size() && todo[i+count] == first + count && count < chunk)
          count++;
          data.delete();
          for (int k = 0; k < count; k++) data.push_back(image[first+k]);
          write_regs(RegParamBase + 16'(first), data, acks);
          foreach (acks[k]) begin
            if (acks[k]) bank_image[shadow][first+k] = image[first+k];
            else begin
              again.push_back(first + k);
              refused++;
              write_refused_seen = 1'b1;
            end
          end
          i += count;
        end
        todo = again;
      end
      if (todo.size() > 0) lul_log::note($sformatf("PARAM: %0d bytes still refused", todo.size()));
      model = new();
      model.set_params(bank_image[shadow]);
      params[shadow] = model;
    endtask

    static function bit [15:0] image_crc(byte unsigned image[ParamBytes]);
      byte unsigned data[$];
      foreach (image[a]) data.push_back(image[a]);
      return lul_model::crc16(data);
    endfunction

    task automatic set_crc(bit [15:0] crc);
      bit acks[$];
      write_regs(RegCrcLo, '{crc[7:0], crc[15:8]}, acks);
      foreach (acks[i]) if (!acks[i]) lul_log::error("CRC write refused");
    endtask

    // Request a reload and wait for the check. Until it ends, every road not
    // yet scored may run on either bank.
    task automatic reload(bit expect_pass = 1'b1);
      bit           next = !active_bank;
      byte unsigned bank;
      byte unsigned status;
      int           polls = 0;
      lul_slot      widened             [$];

      reload_open = 1'b1;
      foreach (sb.pending[i]) add_bank_option(sb.pending[i], next, widened);

      write_reg(RegControl, 8'((int'(view.enable) << CtrlEnable) | (1 << CtrlReload)));
      do begin
        read_reg(RegBank, bank);
        polls++;
      end while (bank[BankCheck] && polls < 20);
      if (bank[BankCheck]) lul_log::error("reload: BANK.CHECK still set after 20 reads");

      if (expect_pass) begin
        lul_log::check(bank[BankActive] == next && bank[BankValid], $sformatf(
                       "reload: BANK reads 0x%02x, expected bank %0d active and valid", bank, next
                       ));
        active_bank = next;
        bank_valid  = 1'b1;
      end else begin
        lul_log::check(
            bank[BankActive] == active_bank, $sformatf(
            "refused reload: BANK reads 0x%02x, bank %0d should stay active", bank, active_bank));
        read_reg(RegStatus, status);
        lul_log::check(status[StReloadFailed], "refused reload: STATUS.RELOAD_FAILED not set");
        reload_failed_seen = 1'b1;
        foreach (widened[i]) void'(widened[i].options.pop_back());
      end
      reload_open = 1'b0;
    endtask

    // a road not yet scored may also run on the bank a reload brings
    function void add_bank_option(lul_event_exp e, bit bank, ref lul_slot widened[$]);
      foreach (e.outcomes[o]) begin
        foreach (e.outcomes[o].slots[s]) begin
          lul_slot slot = e.outcomes[o].slots[s];
          bit      known = 1'b0;
          if (slot.seen) continue;
          foreach (slot.options[k]) known |= slot.options[k].bank == bank;
          if (known) continue;
          slot.options.push_back(
              road_word(e, e.outcomes[o].view, slot.road, int'(slot.options[0].hit_count), bank));
          widened.push_back(slot);
        end
      end
    endfunction

    // The back door is taken only while the block is disabled, nothing is in
    // flight and no reload is open, so that no scan, road or check meets it
    function bit backdoor_idle();
      return !front_door && lul_backdoor::hook != null && !in_reset && !view.enable &&
          !reload_open && in_flight() == 0 && !stimulus_pending();
    endfunction

    // What load_params, set_crc and a passing reload leave, in one deposit:
    // the shadow bank's code words, the CRC registers, the check state and
    // the bank pointer, and the model's view of them
    task automatic backdoor_params(byte unsigned image[ParamBytes]);
      bit                  shadow = !active_bank;
      logic [CodeBits-1:0] code                  [BankWords];
      lul_model            model = new();
      foreach (code[w]) begin
        logic [DataBits-1:0] data;
        for (int k = 0; k < DataBits / 8; k++) data[8*k+:8] = image[DataBits/8*w+k];
        code[w] = param_code(data);
      end
      lul_backdoor::hook.load(shadow, code, image_crc(image));
      do @(posedge vif.clk); while (lul_backdoor::hook.busy());
      foreach (image[a]) bank_image[shadow][a] = image[a];
      model.set_params(bank_image[shadow]);
      params[shadow] = model;
      active_bank    = shadow;
      bank_valid     = 1'b1;
      backdoor_loads++;
      lul_log::note($sformatf("PARAM: bank %0d loaded by the back door", shadow));
    endtask

    // image, CRC, reload
    task automatic install_params(byte unsigned image[ParamBytes]);
      int unsigned refused;
      if (backdoor_idle()) begin
        backdoor_params(image);
        return;
      end
      load_params(image, 116, 20, refused);
      lul_log::check(refused == 0, $sformatf("PARAM: %0d writes refused", refused));
      set_crc(image_crc(image));
      reload(1'b1);
    endtask

    // ------------------------------------------------------------------------
    // Waiting for words
    // ------------------------------------------------------------------------

    // Wait until every scheduled hit is in, its crossing closed and every
    // expected word out, or until no word has come for quiet cycles
    task automatic drain(int quiet = 4000);
      int     words;
      longint last_change;
      while (stimulus_pending()) @(posedge vif.clk);
      wait_cycles(2 * window + 8);
      words       = sb.words.size();
      last_change = cycle;
      while (sb.outstanding() > 0 && cycle - last_change < quiet) begin
        wait_cycles(16);
        if (sb.words.size() != words) begin
          words       = sb.words.size();
          last_change = cycle;
        end
      end
      // a word that nobody expects may still be on its way
      wait_cycles(600);
    endtask

    // room for more candidates, with at most limit in flight
    task automatic wait_credit(int limit, int need = 1);
      while (!stop_traffic && in_flight() + need > limit) wait_cycles(8);
    endtask

    // ------------------------------------------------------------------------
    // Checks at the end of a test
    // ------------------------------------------------------------------------

    function int unsigned sat(longint value);
      return (value > 65535) ? 65535 : int'(value);
    endfunction

    function int uncorrectable_words();
      int count = 0;
      foreach (sb.words[i]) count += int'(sb.words[i].flags.uncorrectable);
      return count;
    endfunction

    task automatic final_checks(output lul_counters_t c);
      int           missing;
      int unsigned  words;
      longint       drop_sum;
      longint       layer_sum;
      byte unsigned status;
      byte unsigned expected_status;

      missing = sb.missing(!overflow_allowed);
      words   = sb.words.size();
      read_counters(c);

      // words against candidates
      lul_log::check(c.decisions == sat(words), $sformatf(
                     "DECISIONS %0d, words taken %0d", c.decisions, words));
      lul_log::check(c.candidates == sat(words), $sformatf(
                     "CANDIDATES %0d, words taken %0d", c.candidates, words));
      if (align_exact)
        lul_log::check(
            c.cand_overflow == sat(missing), $sformatf(
            "CAND_OVERFLOW %0d, expected words that never came %0d", c.cand_overflow, missing));
      else
        lul_log::check(
            c.cand_overflow <= sat(missing), $sformatf(
            "CAND_OVERFLOW %0d, more than the %0d words that never came", c.cand_overflow, missing
            ));
      if (!overflow_allowed)
        lul_log::check(missing == 0, $sformatf("%0d expected words never came", missing));
      lul_log::check(
          c.roads_done + c.roads_aborted == sat(words), $sformatf(
          "ROADS_DONE %0d + ROADS_ABORTED %0d, words %0d", c.roads_done, c.roads_aborted, words));
      lul_log::check(c.roads_aborted == sat(sb.aborted_words), $sformatf(
                     "ROADS_ABORTED %0d, aborted words %0d", c.roads_aborted, sb.aborted_words));

      // fault counters
      if (param_double_min > 0) expect_count("PARAM_DOUBLE", param_double_min);
      check_count("FIFO_ECC", c.fifo_ecc);
      check_count("FIFO_CORRECTED", c.fifo_corrected);
      if (align_exact)
        lul_log::check(c.lapped == sat(align.lapped_total), $sformatf(
                       "LAPPED %0d, expected %0d", c.lapped, align.lapped_total));
      else check_count("LAPPED", c.lapped);
      check_count("EVENT_PARITY", c.event_parity);
      check_count("MISMATCH", c.mismatch);
      check_count("CORRECTED_FIRST", c.corrected_first);
      check_count("CORRECTED_SECOND", c.corrected_second);
      check_count("DOUBLE_FAULT", c.double_fault);
      check_count("INPUT_ERROR", c.input_error);
      check_count("PARAM_SINGLE", c.param_single);
      check_count("PARAM_DOUBLE", c.param_double);
      check_count("SCRUB_CORRECTED", c.scrub_corrected);
      check_count("SCRUB_DOUBLE", c.scrub_double);
      check_count("CONFIG_PARITY", c.config_parity);

      // every third pass is voted or a double fault
      if (c.param_double == 0)
        lul_log::check(
            c.corrected_first + c.corrected_second + c.double_fault == c.mismatch, $sformatf(
            "CORRECTED_FIRST %0d + CORRECTED_SECOND %0d + DOUBLE_FAULT %0d, MISMATCH %0d",
            c.corrected_first, c.corrected_second, c.double_fault, c.mismatch));

      // hit drops
      drop_sum  = longint'(c.late) + c.order + c.overflow + c.discard + c.flush + c.fifo_ecc;
      layer_sum = 0;
      foreach (c.drop[l]) layer_sum += c.drop[l];
      lul_log::check(layer_sum == drop_sum, $sformatf(
                     "DROP_L add up to %0d, the reasons to %0d", layer_sum, drop_sum));
      if (align_exact) begin
        lul_log::check(c.late == sat(align.late_total), $sformatf(
                       "LATE %0d, expected %0d", c.late, align.late_total));
        lul_log::check(c.order == sat(align.order_total), $sformatf(
                       "ORDER %0d, expected %0d", c.order, align.order_total));
        lul_log::check(c.overflow == sat(align.overflow_total), $sformatf(
                       "OVERFLOW %0d, expected %0d", c.overflow, align.overflow_total));
        lul_log::check(c.discard == sat(align.discard_total), $sformatf(
                       "DISCARD %0d, expected %0d", c.discard, align.discard_total));
        lul_log::check(c.flush == sat(align.flush_total), $sformatf(
                       "FLUSH %0d, expected %0d", c.flush, align.flush_total));
        foreach (c.drop[l])
        lul_log::check(c.drop[l] == sat(align.layer_total[l]), $sformatf(
                       "DROP_L[%0d] %0d, expected %0d", l, c.drop[l], align.layer_total[l]));
      end

      // loss flags
      sb.check_loss(c.cand_overflow + (align_exact ? 0 : int'(drop_sum)));
      if (c.cand_overflow > 0 && words > 0) begin
        bit any = 1'b0;
        foreach (sb.word_loss[i]) any |= sb.word_loss[i];
        lul_log::check(any, "candidates dropped but no word carries the loss flag");
      end

      begin
        int flagged = 0;
        foreach (sb.word_loss[i]) flagged += int'(sb.word_loss[i]);
        lul_log::note($sformatf(
                      {
                        "%0d words (%0d aborted, %0d with loss), %0d candidates dropped, ",
                        "%0d hits dropped"
                      },
                      words,
                      sb.aborted_words,
                      flagged,
                      c.cand_overflow,
                      drop_sum
                      ));
      end

      // sticky status and alarm
      expected_status                 = '0;
      expected_status[StReloadFailed] = reload_failed_seen;
      expected_status[StWriteRefused] = write_refused_seen;
      expected_status[StParamDouble]  = c.param_double > 0 || c.scrub_double > 0;
      expected_status[StUncorrect]    = uncorrectable_words() > 0;
      expected_status[StInputError]   = c.input_error > 0;
      expected_status[StConfigError]  = c.config_parity > 0;
      expected_status[StCandOverflow] = c.cand_overflow > 0;
      expected_status[StHitDropped]   = layer_sum > 0;
      expected_status &= ~status_cleared;
      read_reg(RegStatus, status);
      lul_log::check(status == expected_status, $sformatf(
                     "STATUS 0x%02x, expected 0x%02x", status, expected_status));
      lul_log::check(
          vif.alarm === |(status & ~mask_in_use()), $sformatf(
          "alarm_o %0b with STATUS 0x%02x and mask 0x%02x in use", vif.alarm, status, mask_in_use()));
    endtask
  endclass

endpackage
