// ============================================================================
// lul_power_window.sv : activity windows of the gate-level power run
// ============================================================================

`timescale 1ns / 1ps

module lul_power_window (
    input logic        clk,
    input logic        decision_valid,
    input logic        decision_ready,
    input logic [31:0] layer_valid,
    input logic        scl
);

  // The idle window opens IDLE_DELAY cycles after word IDLE_AFTER (or after
  // the start, for 0) and lasts IDLE_CYCLES cycles, with no hit and no I2C
  // edge in it unless it follows reset. The roads window runs from the
  // handshake of word ROADS_FROM to that of word ROADS_FROM + ROADS, so it
  // holds whole road periods. Both go into the dump POWER_VCD, idle first, and
  // the run ends with the last window.

  int      roads_from;
  int      roads;
  int      idle_after;
  int      idle_delay;
  int      idle_cycles;
  string   vcd;

  longint  word_count = 0;
  longint  cycle_count = 0;
  longint  idle_open_cycle = -1;
  longint  roads_open_cycle = -1;
  int      idle_faults = 0;
  bit      idle_done = 1'b0;
  bit      prev_scl;
  realtime roads_start;
  realtime idle_start;

  initial begin
    if (!$value$plusargs("POWER_ROADS_FROM=%d", roads_from)) roads_from = 0;
    if (!$value$plusargs("POWER_ROADS=%d", roads)) roads = 0;
    if (!$value$plusargs("POWER_IDLE_AFTER=%d", idle_after)) idle_after = 0;
    if (!$value$plusargs("POWER_IDLE_DELAY=%d", idle_delay)) idle_delay = 0;
    if (!$value$plusargs("POWER_IDLE_CYCLES=%d", idle_cycles)) idle_cycles = 0;
    if (!$value$plusargs("POWER_VCD=%s", vcd)) vcd = "";
  end

  // The dump is opened with the idle window. Recording from the start slowed
  // the whole gate-level run about fourfold, also while the dump was off.
  function automatic void open_dump();
    if (vcd == "") return;
    $dumpfile(vcd);
    $dumpvars(0, tb_top.dut);
  endfunction

  // Roads window
  always @(posedge clk) begin
    cycle_count++;
    // Words are counted also without a roads window, because the idle window
    // of the run with random lines opens after a word count.
    if (decision_valid === 1'b1 && decision_ready === 1'b1) begin
      word_count++;
      if (roads > 0 && word_count == roads_from) begin
        roads_start      = $realtime;
        roads_open_cycle = cycle_count;
        $display("POWER roads window opens at %0t", $realtime);
        if (!idle_done) $fatal(1, "POWER roads window opens before the idle window closed");
        if (vcd != "") $dumpon;
      end else if (roads > 0 && word_count == roads_from + roads) begin
        if (vcd != "") $dumpoff;
        $display("POWER roads window closes at %0t after %0.3f ns, %0d cycles, %0d roads",
                 $realtime, $realtime - roads_start, cycle_count - roads_open_cycle, roads);
        if (lul_tb_pkg::lul_log::errors != 0)
          $fatal(1, "POWER window closed after %0d testbench errors", lul_tb_pkg::lul_log::errors);
        $finish;
      end
    end
  end

  // Idle window
  always @(posedge clk) begin
    if (idle_cycles > 0 && !idle_done) begin
      if (idle_open_cycle < 0 && word_count >= idle_after)
        idle_open_cycle = cycle_count + idle_delay;
      if (cycle_count == idle_open_cycle) begin
        idle_start = $realtime;
        $display("POWER idle window opens at %0t", $realtime);
        open_dump();
      end else if (idle_open_cycle >= 0 && cycle_count > idle_open_cycle) begin
        if (idle_after > 0 && (layer_valid !== '0 || scl !== prev_scl)) idle_faults++;
        if (cycle_count == idle_open_cycle + idle_cycles) begin
          idle_done = 1'b1;
          if (vcd != "") $dumpoff;
          $display("POWER idle window closes at %0t after %0.3f ns, %0d cycles", $realtime,
                   $realtime - idle_start, idle_cycles);
          if (idle_faults != 0) $fatal(1, "POWER idle window saw %0d hits or I2C edges", idle_faults);
          if (roads == 0) $finish;
        end
      end
    end
    prev_scl = scl;
  end

endmodule
