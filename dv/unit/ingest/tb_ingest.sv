// ============================================================================
// tb_ingest.sv : lul_ingest against a behavioural model
// ============================================================================

module tb_ingest;

  import lul_pkg::*;

  localparam lul_cfg_t Cfg = LulCfgBarrel;
  localparam int Depth = int'(Cfg.elastic_depth);
  localparam int PrintLimit = 20;
  localparam int EccLayer = 5;
  localparam int Cycles = 4000;
  // refresh strobe period of this test, shorter than the top level's
  localparam int RefreshPeriod = 64;

  // ==========================================================================
  // Model types
  // ==========================================================================

  typedef enum int {
    Late,
    Order,
    Overflow,
    Discard,
    Flush,
    EccError,
    Corrected,
    Lapped,
    Reasons
  } reason_e;

  typedef enum logic [1:0] {
    Clean,
    Single,
    Double
  } error_e;

  typedef struct packed {
    lul_hit_t hit;
    error_e   error;
    logic     flushed;
  } entry_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                            clk;
  logic                            rst_n;
  logic                            refresh;
  logic                            bunch_reset;
  logic               [Layers-1:0] layer_valid;
  lul_hit_t           [Layers-1:0] layer_hit;
  lul_config_t                     cfg;
  logic                            event_valid;
  lul_event_t                      event_data;
  logic                            ready;
  lul_ingest_events_t              events;
  logic                            loss;

  always #5 clk = !clk;

  // The aligner runs one cycle behind the ports, after the entry stage. The
  // road builder's ready and the configuration reach it without that stage,
  // so they are delayed here to meet the cycle they belong to in the model.
  // A committed orbit length is delayed inside the block.
  logic        ready_q;
  lul_config_t cfg_q;
  lul_config_t cfg_dut;

  always @(posedge clk) begin
    ready_q <= ready;
    cfg_q   <= cfg;
  end

  always_comb begin
    cfg_dut              = cfg_q;
    cfg_dut.orbit_length = cfg.orbit_length;
  end

  lul_ingest #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .refresh_i    (refresh),
      .bunch_reset_i(bunch_reset),
      .layer_valid_i(layer_valid),
      .layer_hit_i  (layer_hit),
      .config_i     (cfg_dut),
      .event_valid_o(event_valid),
      .event_o      (event_data),
      .event_ready_i(ready_q),
      .events_o     (events),
      .loss_o       (loss)
  );

  // corrupted storage words
  logic     [HitCodeBits-1:0] corrupt_code;
  lul_hit_t                   forged_hit;
  logic     [HitCodeBits-1:0] forged_code;

  lul_secded_enc #(
      .DataWidth(32)
  ) u_forge (
      .data_i(forged_hit),
      .code_o(forged_code)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================

  int                 m_counter;
  int                 m_phase;
  int                 m_closed;
  int                 m_orbit;
  bit                 m_started;
  entry_t             m_fifo        [       Layers] [     $];

  logic               exp_valid;
  lul_event_t         exp_event;
  lul_ingest_events_t exp_events;
  logic               exp_loss;

  // the outputs the block gives one cycle later
  logic               due_valid;
  lul_event_t         due_event;
  lul_ingest_events_t due_events;
  logic               due_loss;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  string              test_name;
  int                 passed;
  int                 failed;
  int                 mismatches;
  int                 cycle_count;
  int                 tally         [int'(Reasons)] [Layers];
  lul_event_t         seen          [            $];
  int                 seen_disabled;
  int                 loss_seen;
  int                 track_cycles;
  int                 root_edges;
  int                 copy_root_edges;

  always @(posedge dut.root_clk) root_edges++;
  always @(posedge dut.copy_root_clk[0]) copy_root_edges++;

  function automatic void fail(string message);
    mismatches++;
    if (mismatches <= PrintLimit) $error("%s: %s", test_name, message);
  endfunction

  function automatic void expect_true(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  function automatic int total(reason_e reason);
    int sum = 0;
    for (int l = 0; l < Layers; l++) sum += tally[reason][l];
    return sum;
  endfunction

  function automatic int drops();
    return total(Late) + total(Order) + total(Overflow) + total(Discard) + total(Flush) +
        total(EccError);
  endfunction

  function automatic bit seen_event(int crossing, logic [Layers-1:0] mask);
    foreach (seen[i]) if (int'(seen[i].crossing) == crossing && seen[i].mask == mask) return 1;
    return 0;
  endfunction

  task automatic begin_test(string name);
    test_name  = name;
    mismatches = 0;
    seen.delete();
    seen_disabled = 0;
    loss_seen     = 0;
    track_cycles  = 0;
    for (int r = 0; r < Reasons; r++) for (int l = 0; l < Layers; l++) tally[r][l] = 0;
  endtask

  task automatic end_test();
    if (mismatches == 0) begin
      passed++;
      $display("PASS  %s", test_name);
    end else begin
      failed++;
      if (mismatches > PrintLimit)
        $error("%s: %0d further mismatches not shown", test_name, mismatches - PrintLimit);
      $display("FAIL  %s (%0d mismatches)", test_name, mismatches);
    end
  endtask

  // ==========================================================================
  // Hit balance per layer
  // ==========================================================================

  // The hits of a layer that arrive or are held, and neither stay held nor
  // leave in an event, make up the DROP_L increment of the cycle. It must
  // equal the sum of the layer's reason pulses, so no hit is lost uncounted
  // or counted twice. The occupancy is read from the design, and the
  // comparison runs from the second cycle after reset.
  for (genvar l = 0; l < Layers; l++) begin : g_balance
    int  held_before;
    int  arrived;
    int  to_event;
    int  reasons;
    bit  armed;
    bit  cleared;
    int  kept;
    int  dropped;

    // An orbit change drops every hit that is not already being flushed
    // without a pulse, so its cycle checks the hits kept instead.
    always @(posedge clk) begin
      if (!rst_n) begin
        armed <= 1'b0;
      end else begin
        if (armed) begin
          dropped = held_before + arrived - to_event - int'(dut.g_layer[l].u_layer.count);
          if (cleared && (int'(dut.g_layer[l].u_layer.count) != kept || dropped < reasons)) begin
            fail($sformatf("cycle %0d: layer %0d kept %0d hits at the orbit change, expected %0d",
                           cycle_count - 1, l, int'(dut.g_layer[l].u_layer.count), kept));
          end else if (!cleared && dropped != reasons) begin
            fail($sformatf("cycle %0d: layer %0d dropped %0d hits with %0d reason pulses",
                           cycle_count - 1, l, dropped, reasons));
          end
        end
        held_before <= int'(dut.g_layer[l].u_layer.count);
        arrived     <= int'(dut.g_layer[l].u_layer.entry_valid_q);
        to_event    <= int'(dut.close && dut.hit_valid[l]);
        reasons     <= int'(events.late[l]) + int'(events.order[l]) +
            int'(events.overflow[l]) + int'(events.discard[l]) + int'(events.flush[l]) +
            int'(events.ecc_error[l]);
        cleared     <= dut.restart && !dut.reset_flush;
        kept        <= int'(dut.g_layer[l].u_layer.kept);
        armed       <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Model
  // ==========================================================================

  function automatic int distance(int from, int to, int orbit);
    int d = (to - from) % orbit;
    return (d < 0) ? d + orbit : d;
  endfunction

  function automatic int model_orbit();
    return m_started ? m_orbit : int'(cfg.orbit_length);
  endfunction

  function automatic int model_open();
    return (m_closed == model_orbit() - 1) ? 0 : m_closed + 1;
  endfunction

  // c in (from, counter], a crossing of this orbit
  function automatic bit in_span(int from, int crossing, int orbit);
    int d = distance(from, crossing, orbit);
    return (crossing < orbit) && (d >= 1) && (d <= distance(from, m_counter, orbit));
  endfunction

  function automatic bit model_draining();
    foreach (m_fifo[l]) if (m_fifo[l].size() != 0 && m_fifo[l][0].flushed) return 1;
    return 0;
  endfunction

  function automatic bit head_matches(int l, int open);
    return (m_fifo[l].size() != 0) && !m_fifo[l][0].flushed && (m_fifo[l][0].error != Double) &&
        (int'(m_fifo[l][0].hit.crossing) == open);
  endfunction

  function automatic lul_event_hit_t event_hit(lul_hit_t hit);
    lul_event_hit_t result;
    result.straw  = hit.straw;
    result.drift  = hit.drift;
    result.tot    = hit.tot;
    result.ht     = hit.ht;
    result.parity = ^{hit.straw, hit.drift, hit.tot, hit.ht};
    return result;
  endfunction

  // out-of-phase bunch reset or orbit change in this cycle
  function automatic bit model_flush();
    bit restart = m_started && (int'(cfg.orbit_length) != m_orbit);
    return restart || (bunch_reset && (m_counter != model_orbit() - 1));
  endfunction

  // close decision of this cycle, no state change
  function automatic void model_close(bit ready_now, output bit close, output bit offer,
                                      output bit lap);
    int open = model_open();
    int window = (cfg.window == 0) ? 1 : int'(cfg.window);
    int min_hits = (cfg.min_hits == 0) ? 1 : int'(cfg.min_hits);
    int span = distance(open, m_counter, model_orbit());
    int count = 0;
    bit due, drop, flush;
    for (int l = 0; l < Layers; l++) count += head_matches(l, open);
    due   = span >= window;
    drop  = !cfg.enable || (count < min_hits);
    flush = model_flush();
    close = due && !model_draining() && (ready_now || drop) && !flush;
    offer = close && !drop;
    lap   = !close && !model_draining() && (span >= model_orbit() - 8) && !flush;
  endfunction

  function automatic bit close_now();
    bit close, offer, lap;
    model_close(ready, close, offer, lap);
    return close;
  endfunction

  function automatic bit lap_now();
    bit close, offer, lap;
    model_close(ready, close, offer, lap);
    return lap;
  endfunction

  function automatic void model_reset();
    m_counter = 0;
    m_phase   = 0;
    m_started = 0;
    m_orbit   = int'(cfg.orbit_length);
    m_closed  = m_orbit - 1;
    foreach (m_fifo[l]) m_fifo[l].delete();
    due_valid  = 1'b0;
    due_event  = '0;
    due_events = '0;
    due_loss   = 1'b0;
  endfunction

  function automatic void model_step();
    int orbit = model_orbit();
    int open = model_open();
    int closed;
    bit flush = model_flush();
    bit close, offer, lap;
    entry_t head;

    exp_event  = '0;
    exp_events = '0;
    model_close(ready, close, offer, lap);
    exp_valid = offer;
    exp_events.lapped = lap;
    exp_event.crossing = crossing_t'(open);

    // event
    for (int l = 0; l < Layers; l++) begin
      if (head_matches(l, open)) begin
        exp_event.mask[l] = 1'b1;
        exp_event.hits[l] = event_hit(m_fifo[l][0].hit);
      end
    end

    // heads
    for (int l = 0; l < Layers; l++) begin
      bit pop = 0;
      if (m_fifo[l].size() == 0) continue;
      head = m_fifo[l][0];
      if (head.flushed) begin
        exp_events.flush[l] = 1'b1;
        pop = 1;
      end else if (close || lap) begin
        if (head.error == Double) begin
          exp_events.ecc_error[l] = 1'b1;
          pop = 1;
        end else if (int'(head.hit.crossing) == open) begin
          exp_events.discard[l] = lap;
          pop = 1;
        end else if (!in_span(open, head.hit.crossing, orbit)) begin
          exp_events.discard[l] = 1'b1;
          pop = 1;
        end
      end
      if (pop) begin
        if (head.error == Single) exp_events.corrected[l] = 1'b1;
        void'(m_fifo[l].pop_front());
      end else if (head.error == Single && !layer_valid[l]) begin
        // a waiting head takes its corrected word in a cycle without a hit
        exp_events.corrected[l] = 1'b1;
        m_fifo[l][0].error = Clean;
      end
    end

    // acceptance
    closed = (close || lap) ? open : m_closed;
    for (int l = 0; l < Layers; l++) begin
      int crossing = int'(layer_hit[l].crossing);
      int position;
      int newest;
      bit live;
      if (!layer_valid[l]) continue;
      live     = (m_fifo[l].size() != 0) && !m_fifo[l][$].flushed;
      position = distance(closed, crossing, orbit);
      newest   = live ? distance(closed, m_fifo[l][$].hit.crossing, orbit) : 0;
      if (!in_span(closed, crossing, orbit)) begin
        exp_events.late[l] = 1'b1;
      end else if (live && position <= newest) begin
        exp_events.order[l] = 1'b1;
      end else if (m_fifo[l].size() == Depth) begin
        exp_events.overflow[l] = 1'b1;
      end else begin
        m_fifo[l].push_back('{hit: layer_hit[l], error: Clean, flushed: 1'b0});
      end
    end

    exp_loss = |{exp_events.late, exp_events.order, exp_events.overflow, exp_events.discard,
                 exp_events.flush, exp_events.ecc_error};

    // flush, counted for an out-of-phase reset and quiet for an orbit change
    if (flush && bunch_reset && (m_counter != orbit - 1)) begin
      for (int l = 0; l < Layers; l++) begin
        for (int i = 0; i < m_fifo[l].size(); i++) m_fifo[l][i].flushed = 1'b1;
      end
    end else if (flush) begin
      for (int l = 0; l < Layers; l++) begin
        while (m_fifo[l].size() != 0 && !m_fifo[l][$].flushed) void'(m_fifo[l].pop_back());
      end
    end

    // counter
    if (bunch_reset || (m_started && (int'(cfg.orbit_length) != m_orbit))) begin
      m_counter = 0;
      m_phase   = 0;
    end else begin
      if (m_phase == 1) m_counter = (m_counter == orbit - 1) ? 0 : m_counter + 1;
      m_phase = 1 - m_phase;
    end

    // closed pointer
    if (flush) m_closed = int'(cfg.orbit_length) - 1;
    else if (close || lap) m_closed = open;

    m_orbit   = int'(cfg.orbit_length);
    m_started = 1;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  function automatic void compare(string name, logic [Layers-1:0] actual,
                                  logic [Layers-1:0] expected);
    if (actual !== expected) begin
      fail($sformatf("cycle %0d: %s %h, expected %h", cycle_count, name, actual, expected));
    end
  endfunction

  function automatic void check_outputs();
    string message;
    if (event_valid !== due_valid) begin
      message = $sformatf("event_valid %b, expected %b", event_valid, due_valid);
      fail($sformatf("cycle %0d: %s (crossing %0d)", cycle_count, message, due_event.crossing));
    end else if (due_valid && (event_data !== due_event)) begin
      message = $sformatf("event %0d mask %h", event_data.crossing, event_data.mask);
      fail($sformatf(
           "cycle %0d: %s, expected %0d mask %h",
           cycle_count,
           message,
           due_event.crossing,
           due_event.mask
           ));
    end
    compare("late", events.late, due_events.late);
    compare("order", events.order, due_events.order);
    compare("overflow", events.overflow, due_events.overflow);
    compare("discard", events.discard, due_events.discard);
    compare("flush", events.flush, due_events.flush);
    compare("ecc_error", events.ecc_error, due_events.ecc_error);
    compare("corrected", events.corrected, due_events.corrected);
    compare("lapped", Layers'(events.lapped), Layers'(due_events.lapped));
    compare("loss", Layers'(loss), Layers'(due_loss));
  endfunction

  function automatic void count_outputs();
    for (int l = 0; l < Layers; l++) begin
      tally[Late][l] += int'(events.late[l] === 1'b1);
      tally[Order][l] += int'(events.order[l] === 1'b1);
      tally[Overflow][l] += int'(events.overflow[l] === 1'b1);
      tally[Discard][l] += int'(events.discard[l] === 1'b1);
      tally[Flush][l] += int'(events.flush[l] === 1'b1);
      tally[EccError][l] += int'(events.ecc_error[l] === 1'b1);
      tally[Corrected][l] += int'(events.corrected[l] === 1'b1);
    end
    tally[Lapped][0] += int'(events.lapped === 1'b1);
    loss_seen += int'(loss === 1'b1);
    track_cycles += int'(dut.track_q === 1'b1);
    if (event_valid === 1'b1) begin
      seen.push_back(event_data);
      if (!cfg_q.enable) seen_disabled++;
    end
  endfunction

  // Inputs change just after a rising edge. At the falling edge the model
  // takes them, and the outputs are checked against the model's outputs of
  // the cycle before.
  task automatic step();
    refresh = (cycle_count % RefreshPeriod) == 0;
    @(negedge clk);
    check_outputs();
    count_outputs();
    model_step();
    due_valid  = exp_valid;
    due_event  = exp_event;
    due_events = exp_events;
    due_loss   = exp_loss;
    @(posedge clk);
    #1;
    cycle_count++;
    layer_valid = '0;
    bunch_reset = 1'b0;
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  task automatic run_to(int crossing, int phase);
    int guard = 0;
    while (!(m_counter == crossing && m_phase == phase)) begin
      step();
      guard++;
      if (guard > 20000) begin
        fail($sformatf("counter never reached %0d", crossing));
        return;
      end
    end
  endtask

  task automatic drive_hit(int layer, int crossing);
    layer_valid[layer] = 1'b1;
    layer_hit[layer] = '{
        crossing: crossing_t'(crossing),
        straw: StrawWidth'($urandom),
        drift: DriftWidth'($urandom),
        tot: TotWidth'($urandom),
        ht: 1'($urandom)
    };
  endtask

  task automatic start(int orbit, int window, int min_hits, bit enable);
    rst_n              = 1'b0;
    layer_valid        = '0;
    layer_hit          = '0;
    bunch_reset        = 1'b0;
    refresh            = 1'b0;
    ready              = 1'b1;
    cfg                = '0;
    cfg.enable         = enable;
    cfg.window         = 3'(window);
    cfg.min_hits       = CountWidth'(min_hits);
    cfg.orbit_length   = crossing_t'(orbit);
    cfg.threshold      = 8'($urandom);
    cfg.min_ht         = CountWidth'($urandom);
    cfg.crc_expected   = 16'($urandom);
    cfg.alarm_mask     = 8'($urandom);
    cfg.scrub_interval = 8'($urandom);
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle_count = 0;
    model_reset();
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  // A hit of crossing N in the cycle that closes N comes too late, one a
  // cycle earlier is taken.
  task automatic test_late_at_close(int window);
    begin_test($sformatf("hit in the close cycle of its crossing, window %0d", window));
    start(3564, window, 1, 1);
    run_to(30, 0);
    drive_hit(4, 30);
    step();
    run_to(29 + window, 1);
    expect_true(!close_now(), "crossing 30 closes a cycle early");
    drive_hit(2, 30);
    step();
    expect_true(close_now() && model_open() == 30, "crossing 30 does not close");
    drive_hit(3, 30);
    step();
    steps(20);
    expect_true(tally[Late][3] == 1, "hit in the close cycle not late");
    expect_true(drops() == 1, "unexpected drops");
    expect_true(seen_event(30, (1 << 2) | (1 << 4)), "event 30 missing or wrong mask");
    end_test();
  endtask

  task automatic test_after_counter();
    int closed;
    begin_test("hit outside (P, counter]");
    start(3564, 3, 1, 1);
    run_to(100, 0);
    closed = close_now() ? model_open() : m_closed;
    drive_hit(1, 101);
    drive_hit(2, 100);
    drive_hit(3, 105);
    drive_hit(4, 4000);
    drive_hit(6, closed);
    drive_hit(7, closed + 1);
    step();
    steps(20);
    expect_true(
        tally[Late][1] == 1 && tally[Late][3] == 1 && tally[Late][4] == 1 && tally[Late][6] == 1,
        "late hits not dropped");
    expect_true(drops() == 4, "unexpected drops");
    expect_true(seen_event(100, 1 << 2), "event 100 missing");
    expect_true(seen_event(closed + 1, 1 << 7), "event after the closed pointer missing");
    end_test();
  endtask

  task automatic test_order();
    begin_test("same crossing twice on a layer");
    start(3564, 4, 1, 1);
    run_to(50, 0);
    drive_hit(6, 50);
    drive_hit(8, 50);
    step();
    drive_hit(6, 50);
    step();
    drive_hit(6, 49);
    step();
    drive_hit(6, 51);
    step();
    steps(20);
    expect_true(tally[Order][6] == 2, "repeated or older crossing not dropped as order");
    expect_true(drops() == 2, "unexpected drops");
    expect_true(seen_event(50, (1 << 6) | (1 << 8)), "event 50 missing");
    expect_true(seen_event(51, 1 << 6), "event 51 missing");
    end_test();
  endtask

  task automatic test_overflow();
    begin_test("FIFO overflow with event_ready_i low");
    start(3564, 2, 1, 1);
    ready = 1'b0;
    run_to(10, 0);
    for (int i = 0; i < Depth + 2; i++) begin
      drive_hit(7, 10 + i);
      steps(2);
    end
    expect_true(tally[Overflow][7] == 2, "full FIFO took a hit");
    expect_true(seen.size() == 0, "event offered without ready");

    // full, but the head leaves in the same cycle
    ready = 1'b1;
    drive_hit(7, m_counter);
    step();
    steps(40);
    expect_true(tally[Overflow][7] == 2, "hit refused although the head left");
    expect_true(seen.size() == Depth + 1, "wrong number of events");
    for (int i = 0; i < Depth; i++) begin
      expect_true(seen_event(10 + i, 1 << 7), $sformatf("event %0d missing", 10 + i));
    end
    expect_true(drops() == 2, "unexpected drops");
    end_test();
  endtask

  task automatic test_orbit_wraps();
    int orbit_number = 0;
    int expected = 0;
    int previous = 0;
    begin_test("sparse hits across orbit wraps");
    start(16, 3, 1, 1);
    while (orbit_number < 5) begin
      if (m_phase == 0) begin
        case (m_counter)
          0: begin
            drive_hit(2, 0);
            drive_hit(10, 16);
            drive_hit(11, 17);
          end
          5: drive_hit(0, 5);
          9: if (orbit_number % 2 == 1) drive_hit(3, 9);
          15: drive_hit(1, 15);
          default: ;
        endcase
        if (m_counter == 0 || m_counter == 5 || m_counter == 15 ||
            (m_counter == 9 && orbit_number % 2 == 1))
          expected++;
      end
      previous = m_counter;
      step();
      if (m_counter == 0 && previous != 0) orbit_number++;
    end
    steps(20);
    expect_true(total(Late) == 10 && tally[Late][10] == 5 && tally[Late][11] == 5,
                "crossings beyond the orbit taken");
    expect_true(drops() == 10, "hits dropped across the wrap");
    expect_true(seen.size() == expected, $sformatf("%0d events, expected %0d", seen.size(), expected
                ));
    expect_true(seen_event(15, 1 << 1) && seen_event(0, 1 << 2), "wrap events missing");
    end_test();
  endtask

  task automatic test_bunch_reset();
    begin_test("out-of-phase bunch reset");
    start(3564, 4, 1, 1);
    ready = 1'b0;
    run_to(40, 0);
    drive_hit(0, 40);
    step();
    run_to(41, 0);
    drive_hit(0, 41);
    drive_hit(1, 41);
    drive_hit(3, 41);
    step();
    run_to(42, 0);
    drive_hit(0, 42);
    drive_hit(3, 42);
    step();
    run_to(43, 1);
    bunch_reset = 1'b1;
    step();
    expect_true(m_counter == 0 && m_phase == 0, "model counter not cleared");

    // new hits queue behind the entries still leaving
    ready = 1'b1;
    drive_hit(0, 0);
    drive_hit(5, 0);
    step();
    run_to(1, 0);
    drive_hit(0, 1);
    step();
    steps(30);
    expect_true(tally[Flush][0] == 3 && tally[Flush][1] == 1 && tally[Flush][3] == 2,
                "flush pulses differ from the entries held");
    expect_true(drops() == 6, "unexpected drops");
    expect_true(seen_event(0, (1 << 0) | (1 << 5)), "event 0 after the reset missing");
    expect_true(seen_event(1, 1 << 0), "event 1 after the reset missing");
    expect_true(seen.size() == 2, "events from before the reset offered");
    end_test();

    begin_test("in-phase bunch reset");
    start(50, 4, 1, 1);
    run_to(48, 0);
    drive_hit(0, 48);
    step();
    run_to(49, 1);
    drive_hit(1, 49);
    bunch_reset = 1'b1;
    step();
    steps(20);
    expect_true(drops() == 0, "in-phase reset dropped hits");
    expect_true(seen_event(48, 1 << 0) && seen_event(49, 1 << 1), "events across the reset");
    end_test();
  endtask

  task automatic test_enable();
    int enabled_at = -1;
    begin_test("disable and enable");
    start(40, 2, 1, 1);
    for (int i = 0; i < 180; i++) begin
      if (m_phase == 0) drive_hit(9, m_counter);
      if (i == 41) cfg.enable = 1'b0;
      if (i == 100) cfg.enable = 1'b1;
      if (i == 100) enabled_at = seen.size();
      step();
    end
    expect_true(drops() == 0, "hits dropped");
    expect_true(seen_disabled == 0, "event offered while disabled");
    expect_true(enabled_at > 0 && seen.size() > enabled_at, "no events after enabling");
    for (int i = 1; i < seen.size(); i++) begin
      if (i != enabled_at)
        expect_true(int'(seen[i].crossing) == (int'(seen[i-1].crossing) + 1) % 40,
                    "events not consecutive");
    end
    end_test();
  endtask

  // Errors are deposited in place. A variable that is forced and released
  // keeps the forced value until its flop loads again. The block runs a
  // cycle behind the model, so a deposit waits for the next edge, where the
  // block holds the state that the model holds at the call. The bits are
  // taken at the call. Force and release run without a delay between them,
  // so deposits of one edge cannot mix their words.
`define LUL_FLIP_NOW(target, bits) \
    begin \
      corrupt_code = (target) ^ (bits); \
      force target = corrupt_code; \
      release target; \
    end

`define LUL_FLIP(target, bits) \
    begin \
      automatic logic [HitCodeBits-1:0] flip_bits = (bits); \
      fork \
        begin \
          @(posedge clk); \
          #2; \
          `LUL_FLIP_NOW(target, flip_bits) \
        end \
      join_none \
    end

  // entry k of the store of the error layer, k = 0 being next behind the head
  task automatic flip_store(int entry, logic [HitCodeBits-1:0] bits);
    fork
      begin
        int slot;
        @(posedge clk);
        #2;
        slot = (int'(dut.g_layer[EccLayer].u_layer.control_q.read_ptr) + entry) % Depth;
        case (slot)
          0: `LUL_FLIP_NOW(dut.g_layer[EccLayer].u_layer.storage_q[0], bits)
          1: `LUL_FLIP_NOW(dut.g_layer[EccLayer].u_layer.storage_q[1], bits)
          2: `LUL_FLIP_NOW(dut.g_layer[EccLayer].u_layer.storage_q[2], bits)
          3: `LUL_FLIP_NOW(dut.g_layer[EccLayer].u_layer.storage_q[3], bits)
          4: `LUL_FLIP_NOW(dut.g_layer[EccLayer].u_layer.storage_q[4], bits)
          5: `LUL_FLIP_NOW(dut.g_layer[EccLayer].u_layer.storage_q[5], bits)
          6: `LUL_FLIP_NOW(dut.g_layer[EccLayer].u_layer.storage_q[6], bits)
          default: `LUL_FLIP_NOW(dut.g_layer[EccLayer].u_layer.storage_q[7], bits)
        endcase
      end
    join_none
  endtask

  task automatic test_single_error();
    begin_test("single-bit error in a FIFO entry");
    start(3564, 5, 1, 1);
    run_to(60, 0);
    drive_hit(EccLayer, 60);
    step();
    run_to(61, 0);
    drive_hit(EccLayer, 61);
    step();
    flip_store(0, HitCodeBits'(1) << 35);
    m_fifo[EccLayer][1].error = Single;
    run_to(62, 0);
    drive_hit(EccLayer, 62);
    step();
    flip_store(1, HitCodeBits'(1) << 27);
    m_fifo[EccLayer][2].error = Single;
    steps(30);
    expect_true(tally[Corrected][EccLayer] == 2, "corrections not reported");
    expect_true(seen_event(60, 1 << EccLayer) && seen_event(61, 1 << EccLayer) &&
                seen_event(62, 1 << EccLayer), "corrected hits missing from the events");
    expect_true(drops() == 0, "unexpected drops");

    // a corrected entry that leaves through a flush
    run_to(90, 0);
    drive_hit(EccLayer, 90);
    step();
    run_to(91, 0);
    drive_hit(EccLayer, 91);
    step();
    flip_store(0, HitCodeBits'(1));
    m_fifo[EccLayer][1].error = Single;
    bunch_reset = 1'b1;
    step();
    steps(5);
    expect_true(tally[Corrected][EccLayer] == 3 && tally[Flush][EccLayer] == 2,
                "flushed entry not reported as corrected");
    end_test();
  endtask

  task automatic test_double_error();
    begin_test("double-bit error in a FIFO entry");
    start(3564, 5, 1, 1);
    run_to(70, 0);
    drive_hit(EccLayer, 70);
    drive_hit(EccLayer + 1, 70);
    step();
    run_to(71, 0);
    drive_hit(EccLayer, 71);
    step();
    flip_store(0, (HitCodeBits'(1) << 3) | (HitCodeBits'(1) << 20));
    m_fifo[EccLayer][1].error = Double;
    steps(30);
    expect_true(tally[EccError][EccLayer] == 1, "uncorrectable entry not reported");
    expect_true(seen_event(70, 3 << EccLayer), "event 70 wrong");
    expect_true(!seen_event(71, 1 << EccLayer), "uncorrectable hit offered");
    expect_true(drops() == 1, "unexpected drops");
    end_test();
  endtask

  // Errors deposited in heads that wait in their registers. The head of the
  // error layer is N and matches when it turns uncorrectable, so it must
  // leave the match at once. A waiting head with a single-bit error takes
  // its corrected word back and counts it then, so a second upset of the
  // same word is again corrected and counted, and the head leaves without a
  // further count.
  task automatic test_head_errors();
    logic [HitCodeBits-1:0] clean_word;
    begin_test("single- and double-bit errors in waiting heads");
    start(3564, 2, 1, 1);
    ready = 1'b0;
    run_to(80, 0);
    drive_hit(EccLayer, 80);
    drive_hit(EccLayer + 1, 80);
    drive_hit(EccLayer + 2, 80);
    step();
    run_to(81, 0);
    drive_hit(EccLayer + 1, 81);
    drive_hit(EccLayer + 3, 81);
    step();
    steps(8);
    expect_true(!close_now() && model_open() == 80, "crossing 80 not waiting");

    `LUL_FLIP(dut.g_layer[EccLayer].u_layer.head_code_q, HitCodeBits'(3) << 30)
    m_fifo[EccLayer][0].error = Double;
    `LUL_FLIP(dut.g_layer[EccLayer+1].u_layer.head_code_q, HitCodeBits'(1) << 24)
    m_fifo[EccLayer+1][0].error = Single;
    `LUL_FLIP(dut.g_layer[EccLayer+3].u_layer.head_code_q, HitCodeBits'(1) << 37)
    m_fifo[EccLayer+3][0].error = Single;
    clean_word = dut.g_layer[EccLayer+3].u_layer.head_code_q;
    steps(12);
    expect_true(dut.g_layer[EccLayer+3].u_layer.head_code_q == clean_word,
                "corrected head not written back");
    expect_true(tally[Corrected][EccLayer+3] == 1, "write-back not counted once");

    // a second upset of the written-back word, another bit
    `LUL_FLIP(dut.g_layer[EccLayer+3].u_layer.head_code_q, HitCodeBits'(1) << 4)
    m_fifo[EccLayer+3][0].error = Single;
    steps(6);
    expect_true(dut.g_layer[EccLayer+3].u_layer.head_code_q == clean_word,
                "second upset not written back");

    ready = 1'b1;
    steps(20);
    expect_true(seen_event(80, 6 << EccLayer), "event 80 wrong");
    expect_true(seen_event(81, 10 << EccLayer), "event 81 wrong");
    expect_true(tally[EccError][EccLayer] == 1, "uncorrectable head not reported");
    expect_true(tally[Corrected][EccLayer+1] == 1 && tally[Corrected][EccLayer+3] == 2,
                "corrected heads not reported once per upset");
    expect_true(drops() == 1, "unexpected drops");
    end_test();
  endtask

  // The forged heads hold crossings other than N, so their registered match
  // stays true. A stale head is marked a cycle after it appears, so the
  // close waits one cycle after the forge. Crossing 101 lies beyond the
  // orbit but within the span when counted from 98.
  task automatic test_impossible_head();
    begin_test("valid codewords of impossible crossings at the heads");
    start(100, 3, 1, 1);
    run_to(98, 0);
    drive_hit(EccLayer + 1, 98);
    step();
    run_to(99, 0);
    drive_hit(EccLayer, 99);
    drive_hit(EccLayer + 2, 99);
    ready = 1'b0;
    step();
    steps(10);
    forged_hit = '{crossing: crossing_t'(50), straw: 8'h5a, drift: 5'h3, tot: 6'h11, ht: 1'b1};
    #1;
    `LUL_FLIP(dut.g_layer[EccLayer+2].u_layer.head_code_q,
              dut.g_layer[EccLayer+2].u_layer.head_code_q ^ forged_code)
    m_fifo[EccLayer+2][0].hit = forged_hit;
    step();
    forged_hit.crossing = 101;
    #1;
    `LUL_FLIP(dut.g_layer[EccLayer].u_layer.head_code_q,
              dut.g_layer[EccLayer].u_layer.head_code_q ^ forged_code)
    m_fifo[EccLayer][0].hit = forged_hit;
    step();
    ready = 1'b1;
    steps(30);
    expect_true(tally[Discard][EccLayer] == 1 && tally[Discard][EccLayer+2] == 1,
                "impossible heads not discarded");
    expect_true(seen_event(98, 1 << (EccLayer + 1)), "event 98 wrong");
    expect_true(drops() == 2, "unexpected drops");
    end_test();
  endtask

  // A stall of two and a half orbits. Layer 0 carries a hit every fifth
  // crossing, so its FIFO never fills. The crossings between the hits close
  // without an event, and each hit crossing waits for the lap distance and
  // is closed by it, so every lap discards exactly one hit.
  task automatic test_lap();
    int first;
    int last;
    int pending;
    begin_test("stall of more than one orbit under traffic");
    start(40, 1, 1, 1);
    run_to(3, 0);
    ready = 1'b0;
    for (int i = 0; i < 200; i++) begin
      if (m_phase == 0 && m_counter % 5 == 0) drive_hit(0, m_counter);
      step();
    end
    pending = m_fifo[0].size();
    expect_true(seen.size() == 0, "event offered during the stall");
    expect_true(tally[Lapped][0] >= 12, $sformatf("%0d crossings lapped", tally[Lapped][0]));
    expect_true(tally[Discard][0] == tally[Lapped][0], "laps and discarded hits differ");
    expect_true(drops() == tally[Discard][0], "hits dropped other than by a lap");
    expect_true(pending >= 6 && distance(m_closed, m_counter, 40) <= 32,
                "pointer not held at the lap distance");

    // the held hits leave as events, then layer 1 joins every crossing
    ready = 1'b1;
    first = -1;
    for (int i = 0; i < 160; i++) begin
      if (m_phase == 0 && m_counter % 5 == 0) drive_hit(0, m_counter);
      if (first < 0 && distance(m_closed, m_counter, 40) <= 1) first = (m_counter + 1) % 40;
      if (first >= 0 && m_phase == 0) drive_hit(1, m_counter);
      step();
    end
    last = m_closed;
    steps(10);
    expect_true(seen.size() >= pending, "held hits not offered after the stall");
    for (int i = 0; i < pending; i++) begin
      expect_true(int'(seen[i].crossing) % 5 == 0 && seen[i].mask == 1, "held hit offered wrongly");
    end
    expect_true(first >= 0, "pointer never caught up");
    for (int c = first; c != last; c = (c + 1) % 40) begin
      expect_true(seen_event(c, (c % 5 == 0) ? 3 : 2), $sformatf("event %0d missing", c));
    end
    expect_true(drops() == tally[Discard][0] && total(Lapped) == tally[Lapped][0],
                "hits dropped after the stall");
    end_test();
  endtask

  // One copy of the head flags is flipped in the cycle that closes crossing
  // 50: the match of a head that holds 53, and the uncorrectable flag of a
  // head that holds 50. The vote hides both, so event 50 is unchanged.
  task automatic test_head_flag_upset();
    logic [5:0] flags;
    int guard = 0;
    begin_test("upset of one copy of the head flags at a close");
    start(3564, 7, 1, 1);
    run_to(50, 0);
    drive_hit(1, 50);
    step();
    run_to(53, 0);
    drive_hit(EccLayer, 53);
    step();
    while (!(close_now() && model_open() == 50) && guard < 20) begin
      step();
      guard++;
    end
    expect_true(close_now() && model_open() == 50, "crossing 50 does not come to close");

    // The flags load in every cycle with a head, so the copy check of the
    // register would see the deposited copy at the next edge. The block
    // reaches the close a cycle after the model.
    $assertkill(0, dut.g_layer[EccLayer].u_layer.u_head_flags, dut.g_layer[1].u_layer.u_head_flags);
    fork
      begin
        @(posedge clk);
        #2;
        flags = dut.g_layer[EccLayer].u_layer.u_head_flags.copy_q ^ 6'b000001;
        force dut.g_layer[EccLayer].u_layer.u_head_flags.copy_q = flags;
        #1 release dut.g_layer[EccLayer].u_layer.u_head_flags.copy_q;
        flags = dut.g_layer[1].u_layer.u_head_flags.copy_q ^ 6'b100000;
        force dut.g_layer[1].u_layer.u_head_flags.copy_q = flags;
        #1 release dut.g_layer[1].u_layer.u_head_flags.copy_q;
      end
    join_none
    step();
    step();
    step();
    $asserton(0, dut.g_layer[EccLayer].u_layer.u_head_flags, dut.g_layer[1].u_layer.u_head_flags);
    steps(20);
    expect_true(seen.size() == 2 && seen_event(50, 1 << 1) && seen_event(53, 1 << EccLayer),
                "events changed by one flag copy");
    expect_true(drops() == 0, "unexpected drops");
    end_test();
  endtask

  // An out-of-phase bunch reset in the cycle of a normal close. Crossing 40
  // is not closed, and every held hit is flushed, the uncorrectable head and
  // a hit taken in the reset cycle included.
  task automatic test_reset_at_close();
    int guard = 0;
    begin_test("out-of-phase bunch reset in the cycle of a close");
    start(3564, 4, 1, 1);
    run_to(40, 0);
    drive_hit(0, 40);
    drive_hit(2, 40);
    drive_hit(EccLayer, 40);
    step();
    run_to(41, 0);
    drive_hit(0, 41);
    step();

    // every close discards an uncorrectable head, so it turns bad once 39 closed
    while (model_open() != 40 && guard < 20) begin
      step();
      guard++;
    end
    `LUL_FLIP(dut.g_layer[EccLayer].u_layer.head_code_q, HitCodeBits'(5) << 9)
    m_fifo[EccLayer][0].error = Double;
    while (!close_now() && guard < 20) begin
      step();
      guard++;
    end
    expect_true(close_now() && model_open() == 40, "crossing 40 does not come to close");
    expect_true(m_counter != model_orbit() - 1, "reset would be in phase");
    bunch_reset = 1'b1;
    drive_hit(3, m_counter);
    step();
    steps(20);
    expect_true(seen.size() == 0, "crossing 40 closed despite the reset");
    expect_true(tally[Flush][0] == 2 && tally[Flush][2] == 1 && tally[Flush][EccLayer] == 1 &&
                tally[Flush][3] == 1, "held hits not all flushed");
    expect_true(total(Discard) == 0 && total(EccError) == 0 && total(Lapped) == 0,
                "hit of the reset cycle counted under a second reason");
    expect_true(drops() == 5, "unexpected drops");
    end_test();
  endtask

  // The same in the cycle of a lapped close. Layer 0 fills its FIFO while
  // the road builder stalls, so its head holds N when the lap comes.
  task automatic test_reset_at_lap();
    int guard = 0;
    int held;
    int overflow;
    begin_test("out-of-phase bunch reset in the cycle of a lapped close");
    start(40, 1, 1, 1);
    run_to(3, 0);
    ready = 1'b0;
    drive_hit(EccLayer, 3);
    while (!lap_now() && guard < 200) begin
      if (m_phase == 0) drive_hit(0, m_counter);
      step();
      guard++;
      if (guard == 20) begin
        `LUL_FLIP(dut.g_layer[EccLayer].u_layer.head_code_q, HitCodeBits'(3) << 12)
        m_fifo[EccLayer][0].error = Double;
      end
    end
    expect_true(lap_now() && head_matches(0, model_open()), "no lap with a matching head");
    expect_true(total(Lapped) == 0, "lapped before the reset");
    expect_true(m_counter != model_orbit() - 1, "reset would be in phase");
    held = m_fifo[0].size();
    overflow = total(Overflow);
    bunch_reset = 1'b1;
    step();
    ready = 1'b1;
    steps(30);
    expect_true(seen.size() == 0, "event offered after the reset");
    expect_true(tally[Flush][0] == held && tally[Flush][EccLayer] == 1,
                "held hits not all flushed");
    expect_true(total(Discard) == 0 && total(EccError) == 0 && total(Lapped) == 0,
                "lap counted beside the reset");
    expect_true(drops() == overflow + held + 1, "unexpected drops");
    end_test();
  endtask

  task automatic test_orbit_change();
    begin_test("orbit length change while disabled");
    start(3564, 7, 1, 0);
    run_to(30, 0);
    drive_hit(0, 30);
    drive_hit(1, 30);
    step();
    run_to(31, 0);
    drive_hit(0, 31);
    step();
    cfg.orbit_length = 100;
    step();
    expect_true(m_counter == 0, "model counter not restarted");
    steps(4);
    cfg.enable = 1'b1;
    for (int i = 0; i < 420; i++) begin
      if (m_phase == 0 && (m_counter == 99 || m_counter == 0 || m_counter == 50))
        drive_hit(4, m_counter);
      step();
    end
    steps(20);
    expect_true(total(Flush) == 0, "entries counted at the orbit change");
    expect_true(drops() == 0, "unexpected drops");
    expect_true(seen_event(99, 1 << 4) && seen_event(0, 1 << 4), "no events at the new wrap");
    foreach (seen[i]) expect_true(seen[i].crossing < 100, "crossing beyond the new orbit");
    end_test();
  endtask

  // An orbit change two cycles after an out-of-phase reset. The hits the
  // reset removed are still draining and keep their count, while the hits
  // taken after the reset and in the cycle of the change leave quietly.
  task automatic test_orbit_change_in_flush();
    int held;
    begin_test("orbit length change while a reset flush drains");
    start(3564, 7, 1, 0);
    run_to(30, 0);
    for (int l = 0; l < 3; l++) drive_hit(l, 30);
    step();
    run_to(31, 0);
    for (int l = 0; l < 3; l++) drive_hit(l, 31);
    step();
    run_to(32, 0);
    for (int l = 0; l < 3; l++) drive_hit(l, 32);
    drive_hit(5, 32);
    step();
    held = m_fifo[0].size();
    expect_true(held == 3 && m_counter != model_orbit() - 1, "setup of the reset missed");
    bunch_reset = 1'b1;
    step();
    drive_hit(0, 0);
    drive_hit(6, 0);
    step();
    cfg.orbit_length = 200;
    drive_hit(1, 0);
    drive_hit(7, 0);
    step();
    steps(20);
    expect_true(tally[Flush][0] == held && tally[Flush][1] == held && tally[Flush][2] == held &&
                tally[Flush][5] == 1, "hits of the reset not all counted");
    expect_true(tally[Flush][6] == 0 && tally[Flush][7] == 0, "hits after the reset counted");
    expect_true(drops() == 3 * held + 1, "unexpected drops");
    expect_true(m_fifo[0].size() == 0 && m_fifo[6].size() == 0, "model buffers not empty");
    end_test();
  endtask

  // ==========================================================================
  // Entry stage and quiet crossings
  // ==========================================================================

  // Every layer is hit in the first cycle after reset, in the first cycle
  // after 10,000 idle cycles and in the cycle of an in-phase bunch reset.
  // While idle, the data root stays closed, the copy roots open only for
  // the refresh strobe, and the closed pointer is tracked by the counter.
  task automatic test_first_cycles();
    int crossing;
    int edges;
    int copy_edges;
    logic [Layers-1:0] all = '1;
    begin_test("hits on every layer after reset, after an idle spell and at a bunch reset");
    start(3564, 2, 1, 1);
    for (int l = 0; l < Layers; l++) drive_hit(l, 0);
    step();
    steps(10);
    expect_true(seen_event(0, all), "event 0 after reset missing");

    steps(20);
    edges = root_edges;
    copy_edges = copy_root_edges;
    steps(10000);
    expect_true(dut.track_q === 1'b1, "closed pointer not tracked while idle");
    expect_true(root_edges == edges, $sformatf("data root opened %0d times while idle",
                                               root_edges - edges));
    expect_true(copy_root_edges - copy_edges <= 10000 / RefreshPeriod + 1, $sformatf(
                "copy roots opened %0d times in 10,000 idle cycles", copy_root_edges - copy_edges));
    crossing = m_counter;
    for (int l = 0; l < Layers; l++) drive_hit(l, crossing);
    step();
    steps(10);
    expect_true(seen_event(crossing, all), "event after the idle spell missing");

    steps(100);
    run_to(3563, 1);
    for (int l = 0; l < Layers; l++) drive_hit(l, 3563);
    bunch_reset = 1'b1;
    step();
    steps(10);
    expect_true(seen_event(3563, all), "event in the bunch-reset cycle missing");
    expect_true(drops() == 0 && loss_seen == 0, "hits dropped");
    expect_true(seen.size() == 3, "events other than the three offered");
    end_test();
  endtask

  // With WINDOW = 1 a crossing closes in the first cycle of the next one. A
  // hit presented in the second cycle of its crossing is taken, and a hit of
  // the next crossing presented in the cycle after it is stored for that one.
  task automatic test_second_cycle();
    begin_test("window 1, hits in the second cycle of a crossing and the first of the next");
    start(3564, 1, 1, 1);
    steps(300);
    run_to(40, 1);
    drive_hit(3, 40);
    drive_hit(4, 40);
    step();
    expect_true(m_counter == 41 && m_phase == 0, "model counter not at 41");
    drive_hit(3, 41);
    step();
    steps(10);
    expect_true(drops() == 0 && loss_seen == 0, "hits dropped");
    expect_true(seen_event(40, (1 << 3) | (1 << 4)), "event 40 missing or wrong");
    expect_true(seen_event(41, 1 << 3), "event 41 missing or wrong");
    end_test();
  endtask

  // Hits in the cycle of an out-of-phase bunch reset, one at a layer that
  // holds a hit and one at an empty layer, are flushed with the held hit.
  task automatic test_hit_at_reset();
    begin_test("hits in the cycle of an out-of-phase bunch reset");
    start(3564, 4, 1, 1);
    steps(300);
    run_to(50, 0);
    drive_hit(1, 50);
    step();
    run_to(51, 0);
    drive_hit(1, 51);
    drive_hit(2, 51);
    bunch_reset = 1'b1;
    step();
    steps(10);
    expect_true(tally[Flush][1] == 2 && tally[Flush][2] == 1, "hits of the reset cycle not flushed");
    expect_true(total(Late) == 0, "hits of the reset cycle counted late");
    expect_true(drops() == 3 && seen.size() == 0, "unexpected drops or events");
    end_test();
  endtask

  // A hit that fits in the cycle in which ORBIT is committed is dropped with
  // the held hits, quietly, and a hit of crossing 0 in the next cycle is
  // taken under the new length.
  task automatic test_hit_at_orbit_commit();
    begin_test("hits in the cycle of an ORBIT commit");
    start(3564, 3, 1, 0);
    steps(300);
    run_to(60, 0);
    drive_hit(1, 60);
    step();
    run_to(61, 0);
    cfg.orbit_length = 200;
    drive_hit(1, 61);
    drive_hit(2, 61);
    step();
    expect_true(m_counter == 0 && m_phase == 0, "model counter not restarted");
    drive_hit(3, 0);
    step();
    cfg.enable = 1'b1;
    steps(20);
    expect_true(drops() == 0 && loss_seen == 0, "hits of the commit cycle counted or flagged");
    expect_true(seen_event(0, 1 << 3) && seen.size() == 1, "event 0 under the new length wrong");
    end_test();

    // commits in two cycles in a row, each clearing the hits of the other
    begin_test("ORBIT committed in two cycles in a row");
    start(3564, 3, 1, 0);
    steps(300);
    run_to(60, 0);
    drive_hit(1, 60);
    step();
    cfg.orbit_length = 200;
    drive_hit(2, 60);
    step();
    cfg.orbit_length = 150;
    drive_hit(3, 0);
    step();
    drive_hit(4, 0);
    step();
    cfg.enable = 1'b1;
    steps(20);
    expect_true(m_orbit == 150, "model orbit not at the second length");
    expect_true(drops() == 0 && loss_seen == 0, "hits of the commit cycles counted or flagged");
    expect_true(seen_event(0, 1 << 4) && seen.size() == 1, "event 0 under the second length wrong");
    end_test();
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  function automatic int pick_crossing(int window);
    int orbit = model_orbit();
    int choice = $urandom_range(99);
    if (choice < 80) return (m_counter - int'($urandom_range(window + 2)) + 2 * orbit) % orbit;
    if (choice < 85) return (m_counter + 1 + $urandom_range(2)) % orbit;
    if (choice < 95) return $urandom_range(orbit - 1);
    return $urandom_range(4095);
  endfunction

  task automatic test_random(int orbit, int hit_percent, int ready_percent, bit long_stalls = 0,
                            bit sparse = 0);
    int window = $urandom_range(7, 1);
    int hold = 0;
    bit burst;
    int target;
    begin_test($sformatf("random traffic, orbit %0d, hits %0d%%, ready %0d%%%s%s", orbit,
                         hit_percent, ready_percent, long_stalls ? ", stalls over an orbit" : "",
                         sparse ? ", hits in one cycle of 40" : ""));
    start(orbit, window, $urandom_range(3), 1);
    for (int i = 0; i < Cycles; i++) begin
      // back-pressure in bursts, some of them longer than an orbit
      if (hold > 0) hold--;
      else if ($urandom_range(99) >= ready_percent) hold = $urandom_range(12);
      else if (long_stalls && $urandom_range(99) == 0) hold = $urandom_range(6 * orbit, orbit);
      ready = (hold == 0);

      target = pick_crossing(window);
      // the hit lines of layers without a hit carry noise
      burst = !sparse || ($urandom_range(39) == 0);
      for (int l = 0; l < Layers; l++) begin
        if (burst && $urandom_range(99) < hit_percent)
          drive_hit(l, ($urandom_range(3) == 0) ? pick_crossing(window) : target);
        else layer_hit[l] = lul_hit_t'($urandom);
      end

      // rare resets and configuration changes
      if ($urandom_range(999) == 0) bunch_reset = 1'b1;
      if (m_counter == model_orbit() - 1 && $urandom_range(3) == 0) bunch_reset = 1'b1;
      if ($urandom_range(499) == 0) cfg.min_hits = CountWidth'($urandom_range(4));
      if ($urandom_range(499) == 0) cfg.window = 3'($urandom_range(7, 1));
      if ($urandom_range(299) == 0) cfg.enable = !cfg.enable;
      if (!cfg.enable && orbit < 1000 && $urandom_range(199) == 0)
        cfg.orbit_length = crossing_t'($urandom_range(80, 24));
      step();
    end
    ready = 1'b1;
    steps(60);
    expect_true(total(Late) > 0 && (sparse || total(Order) > 0) && seen.size() > 0,
                "random traffic too thin");
    if (long_stalls && !sparse) expect_true(total(Lapped) > 0, "no crossing lapped");
    if (sparse) expect_true(track_cycles > Cycles / 8, "closed pointer rarely tracked");
    end_test();
    $display("      %0d events, %0d late, %0d order, %0d overflow, %0d flushed, %0d discarded, %0d lapped",
             seen.size(), total(Late), total(Order), total(Overflow), total(Flush), total(Discard),
             total(Lapped));
    $display("      %0d of %0d cycles with the closed pointer tracked", track_cycles, Cycles + 60);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    clk         = 1'b0;
    rst_n       = 1'b0;
    passed      = 0;
    failed      = 0;
    cycle_count = 0;
    forged_hit  = '0;
    ready       = 1'b1;
    cfg         = '0;

    test_late_at_close(1);
    test_late_at_close(7);
    test_after_counter();
    test_order();
    test_overflow();
    test_orbit_wraps();
    test_bunch_reset();
    test_enable();
    test_single_error();
    test_double_error();
    test_head_errors();
    test_impossible_head();
    test_lap();
    test_head_flag_upset();
    test_reset_at_close();
    test_reset_at_lap();
    test_orbit_change();
    test_orbit_change_in_flush();
    test_first_cycles();
    test_second_cycle();
    test_hit_at_reset();
    test_hit_at_orbit_commit();
    test_random(37, 10, 80);
    test_random(24, 30, 60);
    test_random(64, 5, 95);
    test_random(3564, 20, 70);
    test_random(3564, 50, 40);
    test_random(37, 20, 80, 1);
    test_random(120, 40, 70, 1);
    test_random(40, 30, 80, 0, 1);
    test_random(3564, 20, 90, 0, 1);
    test_random(24, 40, 60, 1, 1);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
