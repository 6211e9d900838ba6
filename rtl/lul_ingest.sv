// ============================================================================
// lul_ingest.sv : hit ingest, crossing counter and event aligner
// ============================================================================

module lul_ingest #(
    parameter lul_pkg::lul_cfg_t Cfg     = lul_pkg::LulCfgBarrel,
    parameter type               event_t = lul_pkg::lul_event_t
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              refresh_i,
    input  logic                                              bunch_reset_i,
    input  logic                        [lul_pkg::Layers-1:0] layer_valid_i,
    input  lul_pkg::lul_hit_t           [lul_pkg::Layers-1:0] layer_hit_i,
    // threshold, min_ht and the parameter fields belong to other units
    // verilator lint_off UNUSEDSIGNAL
    input  lul_pkg::lul_config_t                              config_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                              event_valid_o,
    output event_t                                            event_o,
    input  logic                                              event_ready_i,
    output lul_pkg::lul_ingest_events_t                       events_o,
    output logic                                              loss_o
);

  localparam int unsigned Layers = lul_pkg::Layers;

  typedef lul_pkg::crossing_t crossing_t;
  typedef logic [lul_pkg::CountWidth-1:0] hit_count_t;

  // ==========================================================================
  // Roots
  // ==========================================================================

  // The ingest has one data root for the layer data and one root per TMR
  // copy for the voted state, each layer keeping its own gates behind them.
  // The crossing counter, its phase, the bunch-reset entry and the entry
  // registers of the layers stay on clk_i. The layer data loads a cycle after
  // the entry registers, so the data root waits for them. The copy roots
  // open on a hit at the ports directly, because the tracked closed pointer
  // must be in its register before the layer judges the hit.
  logic [Layers-1:0] entry_valid;
  logic [Layers-1:0] head_valid;
  logic              root_wake;
  logic              copy_wake;
  logic              root_clk;
  logic [       2:0] copy_root_clk;

  assign root_wake = (|entry_valid) || (|head_valid) || !rst_ni;

  lul_clock_gate u_root_gate (
      .clk_i        (clk_i),
      .enable_i     (root_wake),
      .test_enable_i(1'b0),
      .clk_o        (root_clk)
  );

  for (genvar copy = 0; copy < 3; copy++) begin : g_copy_root
    lul_clock_gate u_copy_root_gate (
        .clk_i        (clk_i),
        .enable_i     (copy_wake),
        .test_enable_i(1'b0),
        .clk_o        (copy_root_clk[copy])
    );
  end

  // ==========================================================================
  // Bunch-reset entry
  // ==========================================================================

  // The bunch reset takes the same entry stage as the hits. Its reset value
  // of one restarts the counter in the first cycle, so the block comes out
  // of reset as out of a bunch reset. Voted, because an upset would restart
  // the counter out of step and flush every FIFO.
  logic bunch_reset;

  lul_tmr_reg #(
      .T         (logic),
      .ResetValue(1'b1)
  ) u_bunch_entry (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (bunch_reset_i || bunch_reset),
      .refresh_i(refresh_i),
      .d_i      (bunch_reset_i),
      .q_o      (bunch_reset)
  );

  // ==========================================================================
  // Orbit length
  // ==========================================================================

  // The orbit length in use is held so that a change restarts the counter
  // with the old length still applied for that one cycle. A committed length
  // is held as the next one and marked pending, and the restart takes it a
  // cycle later, in step with the entry stage. A second commit in that cycle
  // is held the same way behind it. The first cycle after reset takes the
  // configured length directly without a restart. All of it is voted,
  // because an upset of the held length would restart the counter and flush
  // every FIFO.
  typedef struct packed {
    logic      pending;
    logic      started;
    crossing_t orbit;
    crossing_t next;
  } orbit_state_t;

  orbit_state_t orbit_state_q;
  orbit_state_t orbit_state_d;
  logic         orbit_load;
  logic         started;
  crossing_t    orbit;
  crossing_t    orbit_last;
  logic         orbit_changed;
  logic         restart;

  assign started       = orbit_state_q.started;
  assign restart       = orbit_state_q.pending;
  assign orbit_changed = restart ? (config_i.orbit_length != orbit_state_q.next) :
                                   (config_i.orbit_length != orbit_state_q.orbit);
  assign orbit         = started ? orbit_state_q.orbit : config_i.orbit_length;
  assign orbit_last    = orbit - 1'b1;

  assign orbit_load    = !started || restart || orbit_changed;

  always_comb begin
    orbit_state_d.pending = started && orbit_changed;
    orbit_state_d.started = 1'b1;
    orbit_state_d.orbit   = !started ? config_i.orbit_length :
                            restart ? orbit_state_q.next : orbit_state_q.orbit;
    orbit_state_d.next    = config_i.orbit_length;
  end

  lul_tmr_reg #(
      .T         (orbit_state_t),
      .ResetValue({2'b00, crossing_t'(lul_pkg::DefaultOrbit), crossing_t'(lul_pkg::DefaultOrbit)}),
      .CopyClocks(1'b1)
  ) u_orbit (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (orbit_load),
      .refresh_i (refresh_i),
      .d_i       (orbit_state_d),
      .q_o       (orbit_state_q)
  );

  // ==========================================================================
  // Crossing counter
  // ==========================================================================

  crossing_t counter_q;
  crossing_t counter_d;
  logic      phase_q;
  logic      phase_d;
  logic      counter_last;
  logic      counter_zero;
  logic      reset_flush;
  logic      flush;

  // An out-of-phase reset flushes with a pulse for every hit, and an orbit
  // change clears the buffers quietly. Both restart the counter and N.
  assign counter_last = (counter_q == orbit_last);
  assign counter_zero = bunch_reset || restart;
  assign reset_flush  = bunch_reset && !counter_last;
  assign flush        = restart || reset_flush;

  assign phase_d      = !counter_zero && !phase_q;
  assign counter_d    = (counter_zero || counter_last) ? '0 : counter_q + 1'b1;

  lul_tmr_reg #(
      .T         (logic),
      .ResetValue(1'b0)
  ) u_phase (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (1'b1),
      .refresh_i(refresh_i),
      .d_i      (phase_d),
      .q_o      (phase_q)
  );

  lul_tmr_reg #(
      .T         (crossing_t),
      .ResetValue(crossing_t'(0))
  ) u_counter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (counter_zero || phase_q),
      .refresh_i(refresh_i),
      .d_i      (counter_d),
      .q_o      (counter_q)
  );

  // ==========================================================================
  // Quiet crossings
  // ==========================================================================

  // While no layer holds or receives a hit, every crossing closes without an
  // event as soon as it is due, and the span settles to the window in the
  // cycle after a step of the counter and one less in the other. The
  // tracking bit then stands for the closed pointer and the span, which
  // stop at the values of the cycle the bit was set in. The span is their
  // frozen value less the phase, and N lies that far behind the counter.
  // The bit is cleared by the first cycle that leaves this pattern, and the
  // registers take the values that they would have held. A hit at the ports
  // clears it one cycle ahead, so that the layers never see the frozen N.
  // The bit is only set with a span below 8, so N and its successor are
  // formed by subtracting a small lag from the counter, side by side.
  typedef logic [3:0] lag_t;

  logic      track_q;
  logic      track_d;
  logic      quiet;
  logic      settled;
  crossing_t span_q;
  crossing_t span_track;
  crossing_t span_now;
  lag_t      lag_stay;
  lag_t      lag_move;
  crossing_t open_q;
  crossing_t open_stay;
  crossing_t open_move;
  crossing_t open_now;

  function automatic crossing_t behind(crossing_t counter, lag_t lag, crossing_t length);
    return (counter < crossing_t'(lag)) ? counter + (length - crossing_t'(lag)) :
                                          counter - crossing_t'(lag);
  endfunction

  // The compares of the close take the stopped span and the phase apart,
  // so the tracked span adds no subtraction to the close path.
  logic span_back;

  assign span_back  = track_q && phase_q;
  assign span_track = span_q - crossing_t'(phase_q);
  assign lag_stay   = lag_t'(span_track);
  assign lag_move   = lag_stay - 1'b1;
  assign open_stay  = behind(counter_q, lag_stay, orbit);
  assign open_move  = behind(counter_q, lag_move, orbit);
  assign span_now   = track_q ? span_track : span_q;
  assign open_now   = track_q ? open_stay : open_q;

  // ==========================================================================
  // Closed pointer
  // ==========================================================================

  // Held as N = P + 1, the oldest open crossing. Its reset and flush value 0
  // stands for P = L - 1 whatever the orbit length. The layers take the
  // register and its successor, which equal the tracked values whenever a
  // layer holds or receives a hit.
  crossing_t open_next;
  crossing_t open_d;
  logic      open_load;
  logic      counter_low;
  logic      close;
  logic      lap;
  logic      closing;

  assign open_next   = (flush || (open_q == orbit_last)) ? '0 : open_q + 1'b1;
  assign open_d      = flush ? '0 : !track_q ? (closing ? open_next : open_q) :
                       closing ? open_move : open_stay;
  assign counter_low = (counter_q < open_q);
  assign closing     = close || lap;

  lul_tmr_reg #(
      .T         (crossing_t),
      .ResetValue(crossing_t'(0)),
      .CopyClocks(1'b1)
  ) u_open (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (open_load),
      .refresh_i (refresh_i),
      .d_i       (open_d),
      .q_o       (open_q)
  );

  // ==========================================================================
  // Span
  // ==========================================================================

  // The distance from N to the counter is kept as a register that follows
  // both moves, so the close does not wait for a subtraction modulo L. An
  // in-phase bunch reset moves the counter from L - 1 to 0, which is a step
  // like any other.
  // Both neighbours of the span are formed ahead and the close only selects
  // one, so it never enters a carry chain.
  crossing_t span_d;
  crossing_t span_up;
  crossing_t span_down;
  logic      span_load;
  logic      advance;

  assign advance   = (counter_zero || phase_q) && !flush;
  assign span_up   = span_now + 1'b1;
  assign span_down = span_now - 1'b1;
  assign span_d    = flush ? '0 : (advance == closing) ? span_now : advance ? span_up : span_down;

  lul_tmr_reg #(
      .T         (crossing_t),
      .ResetValue(crossing_t'(0)),
      .CopyClocks(1'b1)
  ) u_span (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (span_load),
      .refresh_i (refresh_i),
      .d_i       (span_d),
      .q_o       (span_q)
  );

  // ==========================================================================
  // Tracking bit
  // ==========================================================================

  logic [2:0] window;
  crossing_t  lap_distance;
  logic       due;
  logic       due_down;
  logic       lap_down;

  // A window of 0 is out of range and acts as 1, so a crossing never
  // closes before the counter has passed it.
  assign window       = (config_i.window == '0) ? 3'd1 : config_i.window;
  assign lap_distance = orbit - crossing_t'(8);

  // The bit is set in a cycle with a close before the counter steps, so the
  // close of the next cycle would not be due.
  assign due_down = (span_down >= crossing_t'(window));
  assign lap_down = (span_down >= lap_distance);
  assign quiet    = !(|layer_valid_i) && !(|entry_valid) && !(|head_valid);
  assign settled  = track_q ? (closing == !phase_q) :
                    (!phase_q && closing && !due_down && !lap_down && (span_q < crossing_t'(8)));
  assign track_d  = quiet && !flush && settled;

  assign open_load = track_q ? !track_d : !track_d && (flush || closing);
  assign span_load = track_q ? !track_d : !track_d && (flush || (advance != closing));

  lul_tmr_reg #(
      .T         (logic),
      .ResetValue(1'b0),
      .CopyClocks(1'b1)
  ) u_track (
      .clk_i     (clk_i),
      .copy_clk_i(copy_root_clk),
      .rst_ni    (rst_ni),
      .enable_i  (track_d != track_q),
      .refresh_i (refresh_i),
      .d_i       (track_d),
      .q_o       (track_q)
  );

  // The copy roots stay open while the closed pointer is held in its
  // register, and while tracking only for a refresh, an orbit change or the
  // cycle that ends it.
  assign copy_wake = root_wake || (|layer_valid_i) || !track_q || !track_d || orbit_load ||
                     refresh_i;

  // ==========================================================================
  // Layers
  // ==========================================================================

  logic [Layers-1:0] match;
  logic [Layers-1:0] hit_valid;
  logic [Layers-1:0] draining;
  lul_pkg::lul_event_hit_t [Layers-1:0] hits;

  for (genvar l = 0; l < Layers; l++) begin : g_layer
    lul_ingest_layer #(
        .Depth(Cfg.elastic_depth)
    ) u_layer (
        .clk_i          (clk_i),
        .root_clk_i     (root_clk),
        .copy_root_clk_i(copy_root_clk),
        .rst_ni         (rst_ni),
        .refresh_i      (refresh_i),
        .valid_i        (layer_valid_i[l]),
        .hit_i          (layer_hit_i[l]),
        .orbit_i        (orbit),
        .open_i         (open_q),
        .open_next_i    (open_next),
        .open_move_i    (flush || closing),
        .counter_i      (counter_q),
        .counter_low_i  (counter_low),
        .close_i        (closing),
        .lap_i          (lap),
        .flush_i        (reset_flush),
        .clear_i        (restart),
        .entry_valid_o  (entry_valid[l]),
        .head_valid_o   (head_valid[l]),
        .match_o        (match[l]),
        .hit_valid_o    (hit_valid[l]),
        .hit_o          (hits[l]),
        .draining_o     (draining[l]),
        .late_o         (events_o.late[l]),
        .order_o        (events_o.order[l]),
        .overflow_o     (events_o.overflow[l]),
        .discard_o      (events_o.discard[l]),
        .flush_o        (events_o.flush[l]),
        .ecc_error_o    (events_o.ecc_error[l]),
        .corrected_o    (events_o.corrected[l])
    );
  end

  // ==========================================================================
  // Close
  // ==========================================================================

  hit_count_t       hit_count;
  hit_count_t       min_hits;
  logic             drop_event;

  // Matches are summed as a balanced tree of pairs, eight layers at the
  // leaves, to keep the count off a ripple chain.
  localparam int unsigned Groups = Layers / 8;

  logic [  Groups-1:0][3:0] group_count;
  logic [Groups/2-1:0][4:0] pair_count;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    assign group_count[g] = 4'($countones(match[8*g+:8]));
  end

  for (genvar g = 0; g < Groups / 2; g++) begin : g_pair
    assign pair_count[g] = 5'(group_count[2*g]) + 5'(group_count[2*g+1]);
  end

  always_comb begin
    hit_count = '0;
    for (int g = 0; g < Groups / 2; g++) begin
      hit_count = hit_count + hit_count_t'(pair_count[g]);
    end
  end

  assign min_hits = (config_i.min_hits == '0) ? hit_count_t'(1) : config_i.min_hits;
  assign due = span_back ? (span_q > crossing_t'(window)) : (span_q >= crossing_t'(window));
  assign drop_event = !config_i.enable || (hit_count < min_hits);

  // A close waits while any FIFO still drains a flush, because the drained
  // entries hide the heads that belong to the crossing. A flush in the cycle
  // of a close wins, so every hit it removes is counted as flushed alone.
  assign close = due && !(|draining) && (event_ready_i || drop_event) && !flush;

  assign event_valid_o = close && !drop_event;
  assign event_o = '{crossing: open_q, mask: hit_valid, hits: hits};

  // ==========================================================================
  // Lapped close
  // ==========================================================================

  // N is closed without an event once the counter is within 8 crossings of
  // lapping it, so the span stays below ORBIT - 8 and hits of the next orbit
  // never alias onto a pending crossing.
  assign lap             = (span_back ? (span_q > lap_distance) : (span_q >= lap_distance)) &&
                           !close && !(|draining) && !flush;
  assign events_o.lapped = lap;

  assign loss_o        = |{events_o.late, events_o.order, events_o.overflow, events_o.discard,
                           events_o.flush, events_o.ecc_error};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilator coverage_off
  // assertions, not design code
`ifndef SYNTHESIS
  // reset read as data in the disable condition, simulation only
  /* verilator lint_off SYNCASYNCNET */
  a_event_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_valid_o |-> event_ready_i)
  else $error("lul_ingest: event offered without ready");

  hit_count_t offered_hits;
  crossing_t  offered_q;

  // A head that turns uncorrectable in the cycle of its close still counts
  // towards the minimum, so it is added back here.
  assign offered_hits = hit_count_t'($countones(event_o.mask)) +
                        hit_count_t'($countones(events_o.ecc_error));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= '0;
    end else if (event_valid_o) begin
      offered_q <= event_o.crossing;
    end
  end

  a_event_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o |-> config_i.enable && (offered_hits >= min_hits))
  else $error("lul_ingest: event offered below the hit minimum or while disabled");

  a_event_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o && !flush |=> !event_valid_o || (event_o.crossing != offered_q))
  else $error("lul_ingest: crossing offered twice");

  a_flush_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |->
      !event_valid_o && !lap && !(|events_o.discard) && !(|events_o.ecc_error))
  else $error("lul_ingest: close or head drop in a flush cycle");

  crossing_t span_check;

  assign span_check = (counter_q < open_now) ? counter_q + (orbit - open_now) : counter_q - open_now;

  a_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni) span_now == span_check)
  else $error("lul_ingest: span disagrees with the counter and N");

  a_span_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) span_now <= lap_distance)
  else $error("lul_ingest: closed pointer fell behind the lap distance");

  a_orbit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (counter_q <= orbit_last) && (open_now <= orbit_last))
  else $error("lul_ingest: counter or closed pointer outside the orbit");

  // quiet crossings: the layers see the registers whenever they hold or
  // receive a hit
  a_track_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      track_q |-> !(|entry_valid) && !(|head_valid) && !event_valid_o)
  else $error("lul_ingest: closed pointer implicit while a layer holds a hit");

  a_track_registers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !track_q |-> (open_now == open_q) && (span_now == span_q))
  else $error("lul_ingest: closed pointer registers stale outside tracking");

  // entry stage: a bunch reset acts in the next cycle, with the hits of its
  // own cycle
  a_bunch_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bunch_reset_i |=> bunch_reset)
  else $error("lul_ingest: bunch reset missing from the entry stage");

  // roots: every load behind them finds its root open
  a_root_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|entry_valid) || (|head_valid) |-> root_wake)
  else $error("lul_ingest: layer data loads behind a closed root");

  a_copy_root_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_load || span_load || (track_d != track_q) || orbit_load || refresh_i || flush ||
      (|entry_valid) || (|head_valid) |-> copy_wake)
  else $error("lul_ingest: voted state loads behind a closed copy root");
  /* verilator lint_on SYNCASYNCNET */
`endif
  // verilator coverage_on

endmodule
