// ============================================================================
// tb_road.sv : road builder and candidate queue unit testbench
// ============================================================================

module tb_road;
  import lul_pkg::*;

  localparam int unsigned WordWidth = $clog2(RecordWords);
  localparam int unsigned TimeoutCycles = 400000;
  localparam int unsigned IdleLimit = 20000;

  typedef logic [EntryWidth-1:0] entry_t;

  typedef struct packed {
    logic                 first;
    logic                 last;
    logic [WordWidth-1:0] word;
    lul_record_word_t     records;
    lul_header_t          header;
  } expected_word_t;

  typedef struct packed {
    entry_t                 entry;
    logic [RecordWords-1:0] read_done;
  } held_t;

  // ==========================================================================
  // Clock, reset and ports
  // ==========================================================================

  logic                                        clk;
  logic                                        rst_n;
  int unsigned                                 cycle = 0;

  logic                                        event_valid;
  lul_event_t                                  event_data;
  logic                                        event_ready;
  lul_road_write_t                             road_write;
  logic                                        road_write_ready;
  logic             [           RoadWidth-1:0] road_read_index;
  lul_road_t                                   road_read;
  lul_config_t                                 config_value;
  logic                                        config_error;
  lul_cand_write_t                             cand_write;
  logic                                        event_parity;
  logic                                        road_parity;
  logic                                        road_error;
  logic                                        builder_loss;
  logic                                        builder_busy;

  lul_cand_head_t                              head;
  logic                                        pop;
  lul_record_read_t                            record_read;
  lul_record_word_t                            record_data;
  lul_release_t                                release_request;
  logic                                        overflow;
  logic                                        accepted;
  logic                                        queue_loss;
  logic             [$clog2(QueueDepth+1)-1:0] occupancy;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  lul_road_builder #(
      .Cfg(LulCfgBarrel)
  ) u_builder (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .refresh_i         (cycle % 64 == 63),
      .event_valid_i     (event_valid),
      .event_i           (event_data),
      .event_ready_o     (event_ready),
      .road_write_i      (road_write),
      .road_write_ready_o(road_write_ready),
      .road_read_index_i (road_read_index),
      .road_read_o       (road_read),
      .config_i          (config_value),
      .config_error_i    (config_error),
      .cand_write_o      (cand_write),
      .event_parity_o    (event_parity),
      .road_parity_o     (road_parity),
      .road_error_o      (road_error),
      .loss_o            (builder_loss)
  );

  // The gate enable of the builder tells when it is idle.
  assign builder_busy = u_builder.data_enable;

  lul_candidate_queue #(
      .Cfg(LulCfgBarrel)
  ) u_queue (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .refresh_i    (cycle % 64 == 63),
      .cand_write_i (cand_write),
      .head_o       (head),
      .pop_i        (pop),
      .record_read_i(record_read),
      .record_data_o(record_data),
      .release_i    (release_request),
      .overflow_o   (overflow),
      .accepted_o   (accepted),
      .loss_o       (queue_loss),
      .occupancy_o  (occupancy)
  );

  // ==========================================================================
  // Results
  // ==========================================================================

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("[cycle %0d] %s", cycle, what);
    end
  endfunction

  function automatic void check_count(string what, int seen, int expected);
    check(seen == expected, $sformatf("%s: %0d, expected %0d", what, seen, expected));
  endfunction

  // ==========================================================================
  // Reference model of the road builder
  // ==========================================================================

  lul_road_t       model_table           [Roads];  // table for the next event offered
  lul_road_t       committed_table       [Roads];  // table seen at road_read_o
  lul_event_t      send_queue            [    $];
  lul_event_t      scan_queue            [    $];  // taken, not yet scanned
  lul_road_write_t write_queue           [    $];
  expected_word_t  expected_words        [    $];

  int              expected_event_parity;
  int              expected_road_parity;
  int              expected_candidates;

  function automatic bit road_usable(lul_road_t road);
    return road.enable && !(^road);
  endfunction

  function automatic bit road_matches(lul_road_t road, int layer, logic [StrawWidth-1:0] straw);
    int slope;
    int distance;
    int width;
    slope    = $signed(road.slope);
    distance = int'(straw) * 16 - (int'(road.base) * 16 + slope * layer);
    width    = int'(road.half_width) * 16;
    return road_usable(road) && (distance <= width) && (distance >= -width);
  endfunction

  function automatic lul_record_t record_of(lul_event_hit_t hit);
    lul_record_t record;
    record.ht     = hit.ht;
    record.tot    = hit.tot;
    record.drift  = hit.drift;
    record.parity = ^{hit.ht, hit.tot, hit.drift};
    return record;
  endfunction

  // Expected candidate words of one event, from the table taken by the
  // builder and the cuts at its first compare.
  function automatic void model_event(lul_event_t event_in);
    bit                          parity_error;
    bit                          table_error;
    int                          min_hits;
    int                          hit_count;
    int                          ht_count;
    logic           [Layers-1:0] mask;
    lul_header_t                 header;
    expected_word_t              word;

    parity_error = 1'b0;
    table_error  = 1'b0;
    for (int l = 0; l < Layers; l++) begin
      if (event_in.mask[l] && (^event_in.hits[l])) parity_error = 1'b1;
    end
    for (int r = 0; r < Roads; r++) begin
      if (^committed_table[r]) table_error = 1'b1;
    end
    if (table_error) expected_road_parity++;
    if (parity_error) begin
      expected_event_parity++;
      return;
    end

    min_hits = (config_value.min_hits == 0) ? 1 : int'(config_value.min_hits);
    for (int r = 0; r < Roads; r++) begin
      hit_count = 0;
      ht_count  = 0;
      mask      = '0;
      for (int l = 0; l < Layers; l++) begin
        if (event_in.mask[l] && road_matches(committed_table[r], l, event_in.hits[l].straw)) begin
          mask[l] = 1'b1;
          hit_count++;
          if (event_in.hits[l].ht) ht_count++;
        end
      end
      if ((hit_count >= min_hits) && (ht_count >= int'(config_value.min_ht))) begin
        header              = '0;
        header.crossing     = event_in.crossing;
        header.road         = RoadWidth'(r);
        header.mask         = mask;
        header.hit_count    = CountWidth'(hit_count);
        header.config_error = config_error;
        header.parity       = ^{header.config_error, header.hit_count, header.mask, header.road,
                                header.crossing};
        for (int w = 0; w < RecordWords; w++) begin
          word        = '0;
          word.first  = (w == 0);
          word.last   = (w == RecordWords - 1);
          word.word   = WordWidth'(w);
          word.header = header;
          for (int k = 0; k < RecordsPerWord; k++) begin
            if (mask[w*RecordsPerWord+k])
              word.records[k] = record_of(event_in.hits[w*RecordsPerWord+k]);
          end
          expected_words.push_back(word);
        end
        expected_candidates++;
      end
    end
  endfunction

  // ==========================================================================
  // Reference model of the candidate queue
  // ==========================================================================

  logic             [QueueDepth-1:0] model_busy;
  entry_t                            model_waiting [         $];
  lul_header_t                       model_header  [QueueDepth];
  lul_record_word_t                  model_records [QueueDepth] [RecordWords];
  bit                                model_active;
  entry_t                            model_entry;
  bit                                read_pending;
  lul_record_word_t                  read_expected;
  entry_t                            accepted_log  [         $];

  function automatic int count_busy();
    int count;
    count = 0;
    for (int e = 0; e < QueueDepth; e++) count += int'(model_busy[e]);
    return count;
  endfunction

  // ==========================================================================
  // Observation
  // ==========================================================================

  int                            poisoned_road = -1;
  int                            poisoned_entry = -1;
  int                            head_fixes;
  logic             [CrossingWidth-1:0] poisoned_crossing;
  int                            poisoned_seen;
  int                            seen_event_parity;
  int                            seen_road_parity;
  int                            seen_builder_loss;
  int                            seen_overflow;
  int                            seen_queue_loss;
  int                            seen_accepted;
  int                            seen_candidates;
  int                            seen_config_headers;
  int                            stall_cycles;
  int                            gap_cycles;
  bit                            track_gaps;
  bit                            stream_started;
  bit                            previous_open;
  int                            first_word_cycles  [    $];
  int                            accept_cycles      [    $];
  int                            write_accept_cycle;
  int                            write_wait;
  int                            longest_write_wait;
  int                            first_word_cycle   [Roads];
  int                            last_word_cycle;
  logic             [Layers-1:0] seen_mask          [Roads];
  lul_record_word_t              seen_records       [Roads] [RecordWords];

  // Everything is sampled at the falling edge, half a cycle after the
  // drivers, and the handshakes seen here complete at the next rising edge.
  always @(negedge clk) begin
    if (rst_n) observe();
  end

  task automatic observe();
    expected_word_t                 expected;
    logic           [RoadWidth-1:0] road;
    entry_t                         alloc;

    // builder candidate words
    if (cand_write.valid) begin
      if (expected_words.size() == 0) begin
        check(1'b0, $sformatf("unexpected word %0d", cand_write.word));
      end else begin
        expected = expected_words.pop_front();
        road     = expected.header.road;
        check(
            (cand_write.first == expected.first) && (cand_write.last == expected.last) &&
              (cand_write.word == expected.word) && (cand_write.records == expected.records),
            $sformatf(
            "road %0d word %0d: %h, expected %h",
            road,
            expected.word,
            cand_write.records,
            expected.records
            ));
        seen_records[road][expected.word] = cand_write.records;
        // After an upset of the event crossing, the header must fail its
        // parity whatever crossing it carries.
        if (expected.last && (poisoned_road >= 0) && (int'(road) >= poisoned_road) &&
            (expected.header.crossing == poisoned_crossing)) begin
          check((^cand_write.header) && (cand_write.header.road == expected.header.road) &&
                (cand_write.header.mask == expected.header.mask) &&
                (cand_write.header.hit_count == expected.header.hit_count),
                $sformatf("road %0d header %h after a crossing upset", road, cand_write.header));
          poisoned_seen++;
          seen_mask[road] = cand_write.header.mask;
        end else if (expected.last) begin
          check(cand_write.header == expected.header, $sformatf(
                "road %0d header: %h, expected %h", road, cand_write.header, expected.header));
          seen_mask[road] = cand_write.header.mask;
        end
      end
      if (cand_write.first) begin
        first_word_cycles.push_back(cycle);
        first_word_cycle[road] = cycle;
      end
      if (cand_write.last) begin
        seen_candidates++;
        seen_config_headers += int'(cand_write.header.config_error);
        last_word_cycle = cycle;
      end
      stream_started = 1'b1;
    end else if (track_gaps && stream_started && (expected_words.size() != 0)) begin
      gap_cycles++;
    end
    if (previous_open) check(cand_write.valid, "idle cycle inside a candidate");
    previous_open = cand_write.valid && !cand_write.last;

    // queue outputs against the model, before this cycle's inputs
    if (model_waiting.size() == 0) begin
      check(!head.valid, "head valid with an empty waiting list");
    end else begin
      alloc = model_waiting[0];
      // a head with a single error waits for the cycle of its rewrite
      if (u_queue.head_fix) head_fixes++;
      else check(head.valid && (head.entry == alloc) &&
            ((head.header == model_header[alloc]) || (int'(alloc) == poisoned_entry)), $sformatf(
            "head %0b/%0d/%h, expected entry %0d", head.valid, head.entry, head.header, alloc));
    end
    check_count("occupancy", int'(occupancy), count_busy());
    if (read_pending) begin
      check(record_data == read_expected, $sformatf(
            "record read %h, expected %h", record_data, read_expected));
    end

    // queue inputs; a release in this cycle is not seen by an allocation
    if (cand_write.valid && cand_write.first) begin
      if (&model_busy) begin
        check(overflow && queue_loss && !accepted, "full pool: candidate not dropped");
        model_active = 1'b0;
      end else begin
        check(!overflow && !queue_loss, "overflow with a free entry");
        alloc = '0;
        for (int e = QueueDepth - 1; e >= 0; e--) if (!model_busy[e]) alloc = entry_t'(e);
        model_busy[alloc] = 1'b1;
        model_active      = 1'b1;
        model_entry       = alloc;
      end
    end else begin
      check(!overflow && !queue_loss, "overflow without a first word");
    end
    if (cand_write.valid && model_active)
      model_records[model_entry][cand_write.word] = cand_write.records;
    if (cand_write.valid && cand_write.last && model_active) begin
      check(accepted, "candidate not accepted");
      model_header[model_entry] = cand_write.header;
      model_waiting.push_back(model_entry);
      accepted_log.push_back(model_entry);
      model_active = 1'b0;
    end else begin
      check(!accepted, "accepted without a last word");
    end
    if (pop) begin
      if (model_waiting.size() == 0) check(1'b0, "testbench popped an empty list");
      else void'(model_waiting.pop_front());
    end
    if (release_request.valid) begin
      check(model_busy[release_request.entry], "testbench released a free entry");
      model_busy[release_request.entry] = 1'b0;
    end
    read_pending = record_read.valid;
    if (record_read.valid) read_expected = model_records[record_read.entry][record_read.word];

    // pulses
    seen_event_parity += int'(event_parity);
    seen_road_parity += int'(road_parity);
    seen_builder_loss += int'(builder_loss);
    seen_overflow += int'(overflow);
    seen_queue_loss += int'(queue_loss);
    seen_accepted += int'(accepted);
    if (event_valid && !event_ready) stall_cycles++;

    // road table port, then the handshakes of this cycle
    check(road_read == committed_table[road_read_index], $sformatf(
          "road_read_o of entry %0d: %h", road_read_index, road_read));
    if (event_valid && event_ready) begin
      scan_queue.push_back(send_queue.pop_front());
      accept_cycles.push_back(cycle);
    end
    if (road_write.valid && road_write_ready) begin
      committed_table[road_write.index] = road_write.entry;
      void'(write_queue.pop_front());
      write_accept_cycle = cycle;
      longest_write_wait = (write_wait > longest_write_wait) ? write_wait : longest_write_wait;
      write_wait         = 0;
    end else if (road_write.valid) begin
      write_wait++;
    end

    // the table is frozen from the start of a scan to the end of its write-out
    if (u_builder.compare_first) begin
      if (scan_queue.size() == 0) check(1'b0, "scan without an event taken");
      else model_event(scan_queue.pop_front());
    end
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================

  int                     pop_limit;
  int                     consumer_percent;
  logic  [QueueDepth-1:0] release_allowed;
  bit                     release_on_first;
  held_t                  held             [$];

  initial begin : producer
    event_valid = 1'b0;
    event_data  = '0;
    forever begin
      @(posedge clk);
      #1;
      event_valid = rst_n && (send_queue.size() != 0);
      if (event_valid) event_data = send_queue[0];
    end
  end

  initial begin : road_writer
    road_write = '0;
    forever begin
      @(posedge clk);
      #1;
      if (rst_n && (write_queue.size() != 0)) road_write = write_queue[0];
      else road_write = '0;
    end
  end

  int forced_read_index = -1;

  initial begin : road_reader
    road_read_index = '0;
    forever begin
      @(posedge clk);
      #1;
      if (forced_read_index >= 0) road_read_index = RoadWidth'(forced_read_index);
      else road_read_index = RoadWidth'($urandom);
    end
  end

  // Stands in for the sequencer: pops heads, reads their records in random
  // order and releases finished entries in random order.
  initial begin : consumer
    pop             = 1'b0;
    record_read     = '0;
    release_request = '0;
    forever begin
      @(posedge clk);
      #1;
      consumer_step();
    end
  end

  task automatic consumer_step();
    int    choices[$];
    int    pick;
    int    word;
    held_t item;

    pop             = 1'b0;
    record_read     = '0;
    release_request = '0;
    if (!rst_n) return;

    if (head.valid && (held.size() < pop_limit) && ($urandom_range(0, 99) < consumer_percent)) begin
      pop = 1'b1;
      held.push_back('{entry: head.entry, read_done: '0});
    end

    choices = {};
    for (int i = 0; i < held.size(); i++) if (held[i].read_done != '1) choices.push_back(i);
    if ((choices.size() != 0) && ($urandom_range(0, 99) < consumer_percent)) begin
      pick = choices[$urandom_range(0, choices.size()-1)];
      item = held[pick];
      do word = $urandom_range(0, RecordWords - 1); while (item.read_done[word]);
      item.read_done[word] = 1'b1;
      held[pick]           = item;
      record_read          = '{valid: 1'b1, entry: item.entry, word: WordWidth'(word)};
    end

    choices = {};
    for (int i = 0; i < held.size(); i++) begin
      if ((held[i].read_done == '1) && release_allowed[held[i].entry] &&
          !(record_read.valid && (record_read.entry == held[i].entry))) begin
        choices.push_back(i);
      end
    end
    if (release_on_first && !(cand_write.valid && cand_write.first)) choices = {};
    if ((choices.size() != 0) && ($urandom_range(0, 99) < consumer_percent)) begin
      pick            = choices[$urandom_range(0, choices.size()-1)];
      release_request = '{valid: 1'b1, entry: held[pick].entry};
      held.delete(pick);
    end
  endtask

  function automatic bit held_all_read();
    if (held.size() == 0) return 1'b0;
    foreach (held[i]) if (held[i].read_done != '1) return 1'b0;
    return 1'b1;
  endfunction

  task automatic consumer_run();
    pop_limit        = 2;
    consumer_percent = 80;
    release_allowed  = '1;
    release_on_first = 1'b0;
  endtask

  task automatic consumer_hold();
    pop_limit        = 0;
    consumer_percent = 100;
    release_allowed  = '0;
    release_on_first = 1'b0;
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  task automatic step(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #2;
    end
  endtask

  function automatic lul_road_t make_road(int base, int slope, int half_width, bit enable);
    lul_road_t road;
    road            = '0;
    road.base       = StrawWidth'(base);
    road.slope      = 8'(slope);
    road.half_width = 4'(half_width);
    road.enable     = enable;
    road.parity     = ^road;
    return road;
  endfunction

  function automatic lul_event_hit_t make_hit(int straw, bit ht);
    lul_event_hit_t hit;
    hit.straw  = StrawWidth'(straw);
    hit.drift  = DriftWidth'($urandom);
    hit.tot    = TotWidth'($urandom);
    hit.ht     = ht;
    hit.parity = 1'b0;
    hit.parity = ^hit;
    return hit;
  endfunction

  function automatic lul_event_t empty_event();
    lul_event_t event_out;
    event_out          = '0;
    event_out.crossing = CrossingWidth'($urandom);
    return event_out;
  endfunction

  function automatic void place_hit(ref lul_event_t event_out, input int layer, input int straw,
                                    input bit ht);
    event_out.mask[layer] = 1'b1;
    event_out.hits[layer] = make_hit(straw, ht);
  endfunction

  function automatic int floor16(int value);
    return (value >= 0) ? value / 16 : -((15 - value) / 16);
  endfunction

  // Offer a table write. The model applies it to the events scanned after the
  // builder takes it.
  task automatic write_road(int index, lul_road_t entry);
    write_queue.push_back('{valid: 1'b1, index: RoadWidth'(index), entry: entry});
    model_table[index] = entry;
  endtask

  task automatic write_table(lul_road_t entries[Roads]);
    for (int r = 0; r < Roads; r++) write_road(r, entries[r]);
  endtask

  task automatic set_cuts(int min_hits, int min_ht);
    config_value.min_hits = CountWidth'(min_hits);
    config_value.min_ht   = CountWidth'(min_ht);
  endtask

  // Wait until everything offered has been written out and checked. With
  // drain set the consumer must also have emptied the pool.
  task automatic wait_idle(string phase, bit drain);
    int waited;
    waited = 0;
    while (((send_queue.size() != 0) || (scan_queue.size() != 0) || (write_queue.size() != 0) ||
            builder_busy ||
            (expected_words.size() != 0) ||
            (drain && ((model_busy != '0) || (held.size() != 0)))) && (waited < IdleLimit)) begin
      step(1);
      waited++;
    end
    step(4);
    check(waited < IdleLimit, $sformatf("%s: not idle after %0d cycles", phase, waited));
    check_count({phase, ": event parity pulses"}, seen_event_parity, expected_event_parity);
    check_count({phase, ": builder loss pulses"}, seen_builder_loss, expected_event_parity);
    check_count({phase, ": road parity pulses"}, seen_road_parity, expected_road_parity);
    check_count({phase, ": candidates written"}, seen_candidates, expected_candidates);
    check_count({phase, ": accepted and dropped"}, seen_accepted + seen_overflow, seen_candidates);
    check_count({phase, ": queue loss pulses"}, seen_queue_loss, seen_overflow);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_reset();
    check(event_ready && road_write_ready && !builder_busy, "reset: builder not ready and idle");
    check(!head.valid && (occupancy == 0), "reset: queue not empty");
    for (int r = 0; r < Roads; r++) begin
      forced_read_index = r;
      step(1);
      check(road_read == '0, $sformatf("reset: road entry %0d not zero", r));
    end
    forced_read_index = -1;
  endtask

  // Roads 0..4 sit on separate straws so each layer's hit counts for one road.
  task automatic test_cuts();
    lul_road_t  entries  [Roads];
    lul_event_t event_in;
    int         baseline;

    for (int r = 0; r < Roads; r++) entries[r] = make_road(0, 0, 0, 1'b0);
    for (int r = 0; r < 5; r++) entries[r] = make_road(20 + 40 * r, 0, 0, 1'b1);
    write_table(entries);
    wait_idle("cuts table", 1'b1);

    // road 0: 4 hits 2 ht, road 1: 3 hits 3 ht, road 2: 5 hits 1 ht, road 3: 1 hit, road 4: none
    event_in = empty_event();
    for (int l = 0; l < 4; l++) place_hit(event_in, l, 20, l < 2);
    for (int l = 4; l < 7; l++) place_hit(event_in, l, 60, 1'b1);
    for (int l = 7; l < 12; l++) place_hit(event_in, l, 100, l == 7);
    place_hit(event_in, 12, 140, 1'b0);

    foreach (seen_mask[r]) seen_mask[r] = '0;
    set_cuts(4, 2);
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    wait_idle("cuts 4/2", 1'b1);
    check(seen_candidates - baseline == 1, "cuts 4/2: only road 0 expected");
    check(seen_mask[0] == 32'h0000_000F, "cuts 4/2: road 0 mask");

    set_cuts(5, 0);
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    wait_idle("cuts 5/0", 1'b1);
    check(seen_candidates - baseline == 1, "cuts 5/0: only road 2 expected");

    set_cuts(3, 1);
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    wait_idle("cuts 3/1", 1'b1);
    check(seen_candidates - baseline == 3, "cuts 3/1: roads 0, 1 and 2 expected");

    set_cuts(0, 0);
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    wait_idle("cuts 0/0", 1'b1);
    check(seen_candidates - baseline == 4, "cuts 0/0: four roads with a hit expected");

    set_cuts(1, 3);
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    wait_idle("cuts 1/3", 1'b1);
    check(seen_candidates - baseline == 1, "cuts 1/3: only road 1 expected");

    set_cuts(33, 0);
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    wait_idle("cuts 33/0", 1'b1);
    check(seen_candidates - baseline == 0, "cuts 33/0: no road expected");
  endtask

  // Window edges: a distance of exactly half_width x 16 matches, one more does not.
  task automatic test_window();
    lul_road_t  entries  [Roads];
    lul_event_t event_in;
    int         position;
    int         low;
    int         high;

    for (int r = 0; r < Roads; r++) entries[r] = make_road(0, 0, 0, 1'b0);
    entries[1] = make_road(50, 16, 2, 1'b1);
    entries[2] = make_road(200, -16, 0, 1'b1);
    entries[3] = make_road(30, 5, 1, 1'b1);
    entries[4] = make_road(10, 127, 15, 1'b1);
    entries[5] = make_road(250, -128, 15, 1'b1);
    write_table(entries);
    set_cuts(1, 0);
    wait_idle("window table", 1'b1);

    event_in = empty_event();
    for (int l = 0; l < 4; l++) place_hit(event_in, l, 50 + l + 2, 1'b0);
    for (int l = 4; l < 8; l++) place_hit(event_in, l, 50 + l - 2, 1'b0);
    for (int l = 8; l < 12; l++) place_hit(event_in, l, 50 + l + 3, 1'b0);
    for (int l = 12; l < 16; l++) place_hit(event_in, l, 50 + l - 3, 1'b0);
    for (int l = 16; l < 20; l++) place_hit(event_in, l, 200 - l, 1'b1);
    for (int l = 20; l < 24; l++) place_hit(event_in, l, 200 - l + 1, 1'b1);
    for (int l = 24; l < 32; l++) begin
      position = 30 * 16 + 5 * l;
      low      = -floor16(16 - position);  // lowest straw inside the window
      high     = floor16(position + 16);
      case (l % 4)
        0: place_hit(event_in, l, low, 1'b0);
        1: place_hit(event_in, l, high, 1'b0);
        2: place_hit(event_in, l, low - 1, 1'b0);
        default: place_hit(event_in, l, high + 1, 1'b0);
      endcase
    end
    foreach (seen_mask[r]) seen_mask[r] = '0;
    send_queue.push_back(event_in);
    wait_idle("window", 1'b1);
    check(seen_mask[1] == 32'h0000_00FF, $sformatf("window: road 1 mask %h", seen_mask[1]));
    check(seen_mask[2] == 32'h000F_0000, $sformatf("window: road 2 mask %h", seen_mask[2]));
    check(seen_mask[3] == 32'h3300_0000, $sformatf("window: road 3 mask %h", seen_mask[3]));

    // steepest slopes at the far layers, hits on the upper window edge
    event_in = empty_event();
    for (int l = 0; l < Layers; l++) begin
      position = (l % 2) ? 250 * 16 - 128 * l : 10 * 16 + 127 * l;
      high     = floor16(position + 15 * 16) + ((l % 4) >= 2);
      if (high < 256) place_hit(event_in, l, high, 1'b1);
    end
    send_queue.push_back(event_in);
    wait_idle("steep roads", 1'b1);
  endtask

  // A hit where roads cross is carried by every road that matches it.
  task automatic test_shared_hit();
    lul_road_t  entries  [Roads];
    lul_event_t event_in;

    for (int r = 0; r < Roads; r++) entries[r] = make_road(0, 0, 0, 1'b0);
    entries[10] = make_road(60, 16, 1, 1'b1);
    entries[40] = make_road(60, 16, 3, 1'b1);
    entries[41] = make_road(70, -16, 1, 1'b1);
    write_table(entries);
    set_cuts(3, 0);
    wait_idle("shared table", 1'b1);

    event_in = empty_event();
    for (int l = 0; l < 10; l++) place_hit(event_in, l, 60 + l, l % 2);
    for (int l = 11; l < 15; l++) place_hit(event_in, l, 70 - l, 1'b0);
    foreach (seen_mask[r]) seen_mask[r] = '0;
    send_queue.push_back(event_in);
    wait_idle("shared hit", 1'b1);
    check(seen_mask[10][5] && seen_mask[40][5] && seen_mask[41][5],
          "shared hit: layer 5 missing from a road");
    check(
        (seen_records[10][1][1] == seen_records[41][1][1]) &&
          (seen_records[40][1][1] == seen_records[41][1][1]) && (seen_records[41][1][1] != '0),
        "shared hit: records of layer 5 differ");
    check(seen_mask[41] == 32'h0000_7820, $sformatf("shared hit: road 41 mask %h", seen_mask[41]));
  endtask

  // Record parity: a bad hit discards the event, a bad unused layer does not.
  task automatic test_record_parity();
    lul_road_t  entries  [Roads];
    lul_event_t event_in;
    int         baseline;

    for (int r = 0; r < Roads; r++) entries[r] = make_road(0, 0, 0, 1'b0);
    entries[7] = make_road(90, 0, 1, 1'b1);
    write_table(entries);
    set_cuts(2, 0);
    wait_idle("parity table", 1'b1);

    event_in = empty_event();
    for (int l = 0; l < 32; l += 3) place_hit(event_in, l, 90, 1'b0);
    event_in.hits[30].parity = !event_in.hits[30].parity;
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    wait_idle("record parity", 1'b1);
    check(seen_candidates == baseline, "record parity: event not discarded");
    check(seen_event_parity == 1 && seen_builder_loss == 1,
          "record parity: one parity and one loss pulse expected");

    event_in.hits[30].parity = !event_in.hits[30].parity;
    event_in.hits[31]        = make_hit(90, 1'b0);
    event_in.hits[31].parity = !event_in.hits[31].parity;
    baseline                 = seen_candidates;
    send_queue.push_back(event_in);
    wait_idle("unused layer parity", 1'b1);
    check(seen_candidates == baseline + 1, "unused layer parity: candidate missing");
  endtask

  // ==========================================================================
  // Upsets
  // ==========================================================================

  // An upset is a bit flip forced into a flop and released at once, so the
  // flop keeps the wrong value until the design loads it again.
  logic [1023:0] upset_value;
  int            upsets_done;

  // The same bit of an entry is flipped in the first copies of its TMR
  // register, after a cycle without a load or refresh, because the register
  // checks that its copies agree right after one. One copy is outvoted, so
  // the models change only for two.
`define LUL_FLIP_ENTRY(path)                                                     \
  begin                                                                          \
    do @(negedge clk); while (path.enable_i || path.refresh_i);                  \
    @(posedge clk);                                                              \
    #2;                                                                          \
    upset_value = 1024'(path.copy_q);                                            \
    for (int c = 0; c < copies; c++) begin                                       \
      upset_value[c*$bits(lul_road_t)+bit_index] =                               \
          !upset_value[c*$bits(lul_road_t)+bit_index];                           \
    end                                                                          \
    force path.copy_q = upset_value[$bits(path.copy_q)-1:0];                     \
    #1 release path.copy_q;                                                      \
    value = path.q_o;                                                            \
  end

  task automatic flip_road(int road, int bit_index, int copies);
    lul_road_t value;
    case (road)
      8: `LUL_FLIP_ENTRY(u_builder.g_table[8].u_entry)
      20: `LUL_FLIP_ENTRY(u_builder.g_table[20].u_entry)
      default: check(1'b0, $sformatf("flip_road: road %0d has no upset path", road));
    endcase
    check((copies < 2) == (value == committed_table[road]),
          $sformatf("flip_road: voted entry of road %0d wrong after %0d copies", road, copies));
    model_table[road]     = value;
    committed_table[road] = value;
  endtask

  function automatic bit entry_copies_agree(int road);
    case (road)
      8: return (u_builder.g_table[8].u_entry.copy_q[0] == u_builder.g_table[8].u_entry.copy_q[1])
             && (u_builder.g_table[8].u_entry.copy_q[1] == u_builder.g_table[8].u_entry.copy_q[2]);
      20: return (u_builder.g_table[20].u_entry.copy_q[0] == u_builder.g_table[20].u_entry.copy_q[1])
             && (u_builder.g_table[20].u_entry.copy_q[1] == u_builder.g_table[20].u_entry.copy_q[2]);
      default: return 1'b0;
    endcase
  endfunction

  // Flip bits of an event buffer. Its code word keeps the event in its low
  // bits, so bit positions are those of lul_event_t. A second bit of -1 makes
  // a single flip.
  localparam int unsigned EventCodeBits = $bits(lul_event_t) + CodeBits - DataBits +
                                          Layers * (HitCodeBits - 32);
  localparam int unsigned HeaderCodeBits = $bits(lul_header_t) + CodeBits - DataBits;
  localparam int unsigned MaskBase = Layers * $bits(lul_event_hit_t);
  localparam int unsigned CrossingBase = MaskBase + Layers;

  task automatic flip_event_bits(int buffer, int bit_a, int bit_b);
    upset_value = (buffer == 0) ? 1024'(u_builder.event_q[0]) : 1024'(u_builder.event_q[1]);
    upset_value[bit_a] = !upset_value[bit_a];
    if (bit_b >= 0) upset_value[bit_b] = !upset_value[bit_b];
    if (buffer == 0) begin
      force u_builder.event_q[0] = upset_value[EventCodeBits-1:0];
      #1 release u_builder.event_q[0];
    end else begin
      force u_builder.event_q[1] = upset_value[EventCodeBits-1:0];
      #1 release u_builder.event_q[1];
    end
  endtask

  // Flip one or two bits of the crossing or the mask of an event buffer.
  task automatic flip_event(int buffer, bit in_mask, int bit_a, int bit_b = -1);
    int base;
    base = in_mask ? MaskBase : CrossingBase;
    flip_event_bits(buffer, base + bit_a, (bit_b >= 0) ? base + bit_b : -1);
  endtask

  // Flip one or two bits of the hit of a layer in an event buffer.
  task automatic flip_hit(int buffer, int layer, int bit_a, int bit_b = -1);
    int base;
    base = layer * $bits(lul_event_hit_t);
    flip_event_bits(buffer, base + bit_a, (bit_b >= 0) ? base + bit_b : -1);
  endtask

  // Flip one or two bits of the header code of pool entry 0.
  task automatic flip_header(int bit_a, int bit_b = -1);
    upset_value = 1024'(u_queue.header_q[0]);
    upset_value[bit_a] = !upset_value[bit_a];
    if (bit_b >= 0) upset_value[bit_b] = !upset_value[bit_b];
    force u_queue.header_q[0] = upset_value[HeaderCodeBits-1:0];
    #1 release u_queue.header_q[0];
  endtask

  // One copy of a TMR register is flipped only after a cycle without a load
  // or refresh, because the register checks that its copies agree right
  // after one.
`define LUL_FLIP_COPY(path)                                                      \
  begin                                                                          \
    int flip_bit;                                                                \
    do @(negedge clk); while (path.enable_i || path.refresh_i);                 \
    @(posedge clk);                                                              \
    #2;                                                                          \
    flip_bit    = $urandom_range(0, $bits(path.copy_q) - 1);                     \
    upset_value = 1024'(path.copy_q);                                            \
    upset_value[flip_bit] = !upset_value[flip_bit];                              \
    force path.copy_q = upset_value[$bits(path.copy_q)-1:0];                     \
    #1 release path.copy_q;                                                      \
    check((path.copy_q[0] != path.copy_q[1]) || (path.copy_q[1] != path.copy_q[2]), \
          "upset did not land in a copy");                                       \
    upsets_done++;                                                               \
  end

  task automatic flip_tmr_copy(int target);
    case (target)
      0: `LUL_FLIP_COPY(u_builder.u_buffers)
      1: `LUL_FLIP_COPY(u_builder.u_fetch)
      2: `LUL_FLIP_COPY(u_builder.u_compare)
      3: `LUL_FLIP_COPY(u_builder.u_scan)
      4: `LUL_FLIP_COPY(u_builder.u_tally)
      5: `LUL_FLIP_COPY(u_builder.u_result)
      6: `LUL_FLIP_COPY(u_builder.u_write)
      7: `LUL_FLIP_COPY(u_builder.u_emit)
      8: `LUL_FLIP_COPY(u_builder.u_cand)
      9: `LUL_FLIP_COPY(u_queue.u_busy)
      10: `LUL_FLIP_COPY(u_queue.u_fill)
      default: `LUL_FLIP_COPY(u_queue.u_waiting)
    endcase
  endtask

  localparam int unsigned TmrTargets = 12;

  bit upsets_on;

  // At most one flipped copy at a time: the next upset waits for a refresh.
  initial begin : upset_source
    upsets_on   = 1'b0;
    upsets_done = 0;
    forever begin
      @(posedge clk);
      if (upsets_on) begin
        repeat ($urandom_range(65, 160)) @(posedge clk);
        if (upsets_on) flip_tmr_copy($urandom_range(0, TmrTargets - 1));
      end
    end
  end

  // A gate latch is flipped while the clock is high and the latch holds, and
  // the latch takes its enable again when the clock falls. A flip from 0 gives
  // an extra edge and a flip from 1 a short pulse. A leaf gate behind a closed
  // root sees no rising clock and stays transparent, so an upset there is
  // overwritten at once. The simulator would keep the flipped value until
  // the enable changes, so such a latch is left alone.
  int gate_flips;
  int gate_extra_edges;
  int gate_transparent;
  bit gate_upsets_on;

`define LUL_FLIP_GATE(path)                                                      \
  begin                                                                          \
    logic value;                                                                 \
    value = path.enable_q;                                                       \
    if (path.clk_i) begin                                                        \
      gate_extra_edges += int'(!value);                                          \
      force path.enable_q = !value;                                              \
      #1 release path.enable_q;                                                  \
      gate_flips++;                                                              \
    end else begin                                                               \
      gate_transparent++;                                                        \
    end                                                                          \
  end

  localparam int unsigned GateTargets = 11;

  task automatic flip_gate(int target);
    case (target)
      0: `LUL_FLIP_GATE(u_builder.u_clock_gate)
      1: `LUL_FLIP_GATE(u_queue.u_clock_gate_header)
      2: `LUL_FLIP_GATE(u_queue.u_clock_gate_records)
      3: `LUL_FLIP_GATE(u_builder.u_root_gate)
      4: `LUL_FLIP_GATE(u_builder.g_copy_root[0].u_copy_root_gate)
      5: `LUL_FLIP_GATE(u_builder.g_copy_root[1].u_copy_root_gate)
      6: `LUL_FLIP_GATE(u_builder.g_copy_root[2].u_copy_root_gate)
      7: `LUL_FLIP_GATE(u_queue.u_root_gate)
      8: `LUL_FLIP_GATE(u_queue.g_copy_root[0].u_copy_root_gate)
      9: `LUL_FLIP_GATE(u_queue.g_copy_root[1].u_copy_root_gate)
      default: `LUL_FLIP_GATE(u_queue.g_copy_root[2].u_copy_root_gate)
    endcase
  endtask

  initial begin : gate_upset_source
    gate_upsets_on = 1'b0;
    forever begin
      @(posedge clk);
      if (gate_upsets_on && ($urandom_range(0, 5) == 0)) begin
        #2;
        flip_gate($urandom_range(0, GateTargets - 1));
      end
    end
  end

  // Road entry parity: the road drops out and road_parity_o pulses per scan.
  task automatic test_road_parity();
    lul_road_t  corrupt;
    lul_event_t event_in;
    int         baseline;

    event_in = empty_event();
    for (int l = 0; l < 8; l++) place_hit(event_in, l, 90, 1'b0);
    for (int l = 8; l < 16; l++) place_hit(event_in, l, 150, 1'b0);
    write_road(8, make_road(150, 0, 0, 1'b1));
    corrupt        = make_road(90, 0, 1, 1'b1);
    corrupt.parity = !corrupt.parity;
    write_road(7, corrupt);
    set_cuts(2, 0);
    wait_idle("road parity table", 1'b1);

    baseline = seen_candidates;
    send_queue.push_back(event_in);
    send_queue.push_back(event_in);
    wait_idle("road parity", 1'b1);
    check(seen_candidates == baseline + 2, "road parity: road 8 only expected, twice");
    check(seen_road_parity == 2, "road parity: one pulse per scan expected");

    check(road_error, "road parity: road_error_o low with a corrupt entry");

    write_road(7, make_road(90, 0, 1, 1'b1));
    wait_idle("road parity repaired", 1'b1);
    check(!road_error, "road parity repaired: road_error_o still high");
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    wait_idle("road parity repaired", 1'b1);
    check(seen_candidates == baseline + 2, "road parity repaired: roads 7 and 8 expected");
    check(seen_road_parity == 2, "road parity repaired: no further pulse expected");
  endtask

  // Removes the expected words of one event, of one road or of all (-1).
  function automatic int drop_expected(logic [CrossingWidth-1:0] crossing, int road);
    expected_word_t kept[$];
    int             removed;
    removed = 0;
    foreach (expected_words[i]) begin
      if ((expected_words[i].header.crossing == crossing) &&
          ((road < 0) || (int'(expected_words[i].header.road) == road))) begin
        removed++;
      end else begin
        kept.push_back(expected_words[i]);
      end
    end
    expected_words = kept;
    return removed;
  endfunction

  // road_error_o follows the table within two cycles, and an entry that fails
  // its parity is never matched until it is written again.
  int road_error_rise;
  int road_error_fall;

  always @(posedge clk) begin
    if (rst_n && road_error && (road_error_rise < 0)) road_error_rise = cycle;
    if (rst_n && !road_error && (road_error_fall < 0)) road_error_fall = cycle;
  end

  task automatic test_road_error();
    lul_road_t  entries  [Roads];
    lul_event_t event_in;
    lul_road_t  corrupt;
    int         baseline;
    int         start;
    int         crossing;
    int         removed;

    for (int r = 0; r < Roads; r++) entries[r] = make_road(0, 0, 0, 1'b0);
    entries[8]  = make_road(100, 0, 1, 1'b1);
    entries[20] = make_road(100, 0, 2, 1'b1);
    write_table(entries);
    set_cuts(2, 0);
    wait_idle("road error table", 1'b1);
    check(!road_error, "road error: road_error_o high with a clean table");

    event_in = empty_event();
    for (int l = 0; l < 12; l++) place_hit(event_in, l, 100, 1'b0);

    // a corrupt write raises the error until the entry is written again
    corrupt        = make_road(100, 0, 1, 1'b1);
    corrupt.parity = !corrupt.parity;
    road_error_rise = -1;
    write_road(8, corrupt);
    while (write_queue.size() != 0) step(1);
    start = write_accept_cycle;
    step(3);
    check((road_error_rise >= 0) && (road_error_rise - start <= 2),
          $sformatf("road error: rise %0d cycles after the write", road_error_rise - start));
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    wait_idle("road error write", 1'b1);
    check(seen_candidates == baseline + 1, "road error write: road 20 only expected");
    step(200);
    check(road_error, "road error write: road_error_o fell without a write");
    road_error_fall = -1;
    write_road(8, make_road(100, 0, 1, 1'b1));
    while (write_queue.size() != 0) step(1);
    start = write_accept_cycle;
    step(3);
    check((road_error_fall >= 0) && (road_error_fall - start <= 2),
          $sformatf("road error: fall %0d cycles after the rewrite", road_error_fall - start));

    // one upset copy while the builder is idle is outvoted and rewritten by
    // the next refresh
    step(20);
    check(!builder_busy, "road copy upset: builder not idle");
    road_error_rise = -1;
    flip_road(8, 3, 1);
    check(!entry_copies_agree(8), "road copy upset: copies agree after the upset");
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    wait_idle("road copy upset", 1'b1);
    check(seen_candidates == baseline + 2, "road copy upset: roads 8 and 20 expected");
    check(road_error_rise < 0, "road copy upset: road_error_o rose");
    step(70);
    check(entry_copies_agree(8), "road copy upset: copies differ after a refresh");
    check(road_error_rise < 0, "road copy upset refreshed: road_error_o rose");

    // the same bit upset in two copies while the builder is idle, with its
    // clock gate closed
    step(20);
    check(!builder_busy, "road error upset: builder not idle");
    road_error_rise = -1;
    flip_road(8, 3, 2);
    start = cycle;
    step(3);
    check((road_error_rise >= 0) && (road_error_rise - start <= 2),
          $sformatf("road error upset: rise %0d cycles after the upset", road_error_rise - start));
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    wait_idle("road error upset", 1'b1);
    check(seen_candidates == baseline + 1, "road error upset: road 20 only expected");
    check(road_error, "road error upset: road_error_o fell without a write");
    write_road(8, make_road(100, 0, 1, 1'b1));
    wait_idle("road error upset repaired", 1'b1);
    check(!road_error, "road error upset repaired: road_error_o still high");

    // one upset copy of road 20 while road 8 of the same event is written
    // out leaves both words
    baseline = seen_candidates;
    road_error_rise = -1;
    send_queue.push_back(event_in);
    while (!(u_builder.write_q.active && (u_builder.write_q.road == 8) &&
             (u_builder.write_q.word == 2))) begin
      step(1);
    end
    flip_road(20, 12, 1);
    wait_idle("road copy mid write-out", 1'b1);
    check(seen_candidates == baseline + 2, "road copy mid write-out: roads 8 and 20 expected");
    check(road_error_rise < 0, "road copy mid write-out: road_error_o rose");
    step(70);
    check(entry_copies_agree(20), "road copy mid write-out: copies differ after a refresh");

    // two upset copies of road 20 while road 8 of the same event is written out
    crossing = int'(event_in.crossing);
    send_queue.push_back(event_in);
    while (!(u_builder.write_q.active && (u_builder.write_q.road == 8) &&
             (u_builder.write_q.word == 2))) begin
      step(1);
    end
    flip_road(20, 12, 2);
    removed = drop_expected(CrossingWidth'(crossing), 20);
    check(removed == RecordWords, $sformatf("road error: %0d words removed", removed));
    expected_candidates--;
    baseline = seen_candidates;
    wait_idle("road error mid write-out", 1'b1);
    check(seen_candidates == baseline + 1, "road error mid write-out: road 8 only expected");
    write_road(20, make_road(100, 0, 2, 1'b1));
    wait_idle("road error mid write-out repaired", 1'b1);
    check(!road_error, "road error mid write-out repaired: road_error_o still high");
  endtask

  // The crossing and mask of a buffered event share a SECDED code. A single
  // flip is corrected wherever it lands. A double flip found by the scan
  // discards the event, one found by the write-out poisons the header parity
  // of the candidates still to be written.
  task automatic test_event_header();
    lul_road_t  entries  [Roads];
    lul_event_t event_in;
    int         baseline;
    int         removed;

    for (int r = 0; r < Roads; r++) entries[r] = make_road(0, 0, 0, 1'b0);
    entries[8]  = make_road(100, 0, 1, 1'b1);
    entries[20] = make_road(100, 0, 2, 1'b1);
    entries[33] = make_road(101, 0, 1, 1'b1);
    write_table(entries);
    set_cuts(2, 0);
    wait_idle("event header table", 1'b1);

    event_in = empty_event();
    for (int l = 0; l < 12; l++) place_hit(event_in, l, 100, 1'b0);

    // one mask bit flipped during the scan, corrected
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    while (!(u_builder.fetch_q.active && (u_builder.fetch_q.cycle == 3))) step(1);
    flip_event(u_builder.fetch_q.buffer, 1'b1, 30);
    wait_idle("event header single scan", 1'b1);
    check(seen_candidates == baseline + 3, "event header single scan: three candidates expected");

    // two mask bits flipped during the scan
    event_in.crossing = event_in.crossing + 1'b1;
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    while (!(u_builder.fetch_q.active && (u_builder.fetch_q.cycle == 3))) step(1);
    flip_event(u_builder.fetch_q.buffer, 1'b1, 30, 2);
    removed = drop_expected(event_in.crossing, -1);
    check(removed == 3 * RecordWords, $sformatf("event header: %0d words removed", removed));
    expected_candidates -= 3;
    expected_event_parity++;
    wait_idle("event header scan", 1'b1);
    check(seen_candidates == baseline, "event header scan: event not discarded");

    // one crossing bit flipped while road 20, the second candidate, is
    // written, corrected
    event_in.crossing = event_in.crossing + 1'b1;
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    while (!(u_builder.write_q.active && (u_builder.write_q.road == 20) &&
             (u_builder.write_q.word == 5))) begin
      step(1);
    end
    flip_event(u_builder.write_q.buffer, 1'b0, 7);
    wait_idle("event header single write-out", 1'b1);
    check(seen_candidates == baseline + 3,
          "event header single write-out: three candidates expected");

    // two crossing bits flipped at the same point
    event_in.crossing = event_in.crossing + 1'b1;
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    while (!(u_builder.write_q.active && (u_builder.write_q.road == 20) &&
             (u_builder.write_q.word == 5))) begin
      step(1);
    end
    flip_event(u_builder.write_q.buffer, 1'b0, 7, 0);
    poisoned_crossing = event_in.crossing;
    poisoned_road     = 20;
    poisoned_seen     = 0;
    wait_idle("event header write-out", 1'b1);
    poisoned_road = -1;
    check(seen_candidates == baseline + 3, "event header write-out: three candidates expected");
    check(poisoned_seen == 2, $sformatf("event header write-out: %0d poisoned headers, 2 expected",
                                        poisoned_seen));

    // the check bits of the code, one flipped, corrected
    event_in.crossing = event_in.crossing + 1'b1;
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    while (!(u_builder.fetch_q.active && (u_builder.fetch_q.cycle == 1))) step(1);
    flip_event_bits(u_builder.fetch_q.buffer, $bits(lul_event_t) + 3, -1);
    wait_idle("event header check bit", 1'b1);
    check(seen_candidates == baseline + 3, "event header check bit: three candidates expected");
  endtask

  // Every hit of an event buffer has a SECDED code of its own. A single flip
  // of a hit is corrected for the scan and the write-out, and a double flip
  // of a hit in the mask discards the event.
  task automatic test_event_hits();
    lul_road_t  entries  [Roads];
    lul_event_t event_in;
    int         baseline;
    int         removed;

    for (int r = 0; r < Roads; r++) entries[r] = make_road(0, 0, 0, 1'b0);
    entries[5]  = make_road(80, 0, 1, 1'b1);
    entries[40] = make_road(81, 0, 1, 1'b1);
    write_table(entries);
    set_cuts(2, 0);
    wait_idle("event hits table", 1'b1);

    event_in = empty_event();
    for (int l = 0; l < 16; l++) place_hit(event_in, l, 80, l % 2);

    // a straw bit of layer 14 a cycle before its group is fetched, corrected
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    while (!(u_builder.fetch_q.active && (u_builder.fetch_q.cycle == 2))) step(1);
    flip_hit(u_builder.fetch_q.buffer, 14, 12 + 6);
    wait_idle("event hit single scan", 1'b1);
    check(seen_candidates == baseline + 2, "event hit single scan: two candidates expected");

    // the drift of layer 9 and the parity of layer 6 during the write-out,
    // corrected
    event_in.crossing = event_in.crossing + 1'b1;
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    while (!(u_builder.write_q.active && (u_builder.write_q.word == 1))) step(1);
    flip_hit(u_builder.write_q.buffer, 9, 8);
    flip_hit(u_builder.write_q.buffer, 6, $bits(lul_event_hit_t) - 1);
    wait_idle("event hit single write-out", 1'b1);
    check(seen_candidates == baseline + 2, "event hit single write-out: two candidates expected");

    // a check bit of layer 3, corrected
    event_in.crossing = event_in.crossing + 1'b1;
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    while (!(u_builder.fetch_q.active && (u_builder.fetch_q.cycle == 0))) step(1);
    flip_event_bits(u_builder.fetch_q.buffer,
                    $bits(lul_event_t) + 8 + 3 * 7 + 2, -1);
    wait_idle("event hit check bit", 1'b1);
    check(seen_candidates == baseline + 2, "event hit check bit: two candidates expected");

    // two bits of layer 14 before its group is fetched
    event_in.crossing = event_in.crossing + 1'b1;
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    while (!(u_builder.fetch_q.active && (u_builder.fetch_q.cycle == 2))) step(1);
    flip_hit(u_builder.fetch_q.buffer, 14, 12 + 6, 2);
    removed = drop_expected(event_in.crossing, -1);
    check(removed == 2 * RecordWords, $sformatf("event hits: %0d words removed", removed));
    expected_candidates -= 2;
    expected_event_parity++;
    wait_idle("event hit double scan", 1'b1);
    check(seen_candidates == baseline, "event hit double scan: event not discarded");

    // two bits of an unused layer change nothing
    event_in.crossing = event_in.crossing + 1'b1;
    baseline = seen_candidates;
    send_queue.push_back(event_in);
    while (!(u_builder.fetch_q.active && (u_builder.fetch_q.cycle == 0))) step(1);
    flip_hit(u_builder.fetch_q.buffer, 20, 12, 13);
    wait_idle("event hit double unused", 1'b1);
    check(seen_candidates == baseline + 2, "event hit double unused: two candidates expected");
  endtask

  // The pool headers are kept in a SECDED code. A single flip of a waiting
  // header is corrected at the head, and a double flip gives a header that
  // fails its parity.
  task automatic test_pool_header();
    lul_road_t  entries     [Roads];
    lul_event_t event_in;
    int         single_bits [3];

    single_bits = '{18 + 31, 4, $bits(lul_header_t) + 5};

    consumer_hold();
    for (int r = 0; r < Roads; r++) entries[r] = make_road(0, 0, 0, 1'b0);
    entries[11] = make_road(60, 0, 1, 1'b1);
    write_table(entries);
    set_cuts(2, 0);
    wait_idle("pool header table", 1'b1);

    event_in = empty_event();
    for (int l = 0; l < 10; l++) place_hit(event_in, l, 60, 1'b1);
    send_queue.push_back(event_in);
    wait_idle("pool header fill", 1'b0);
    check(head.valid && (head.entry == 0), "pool header: candidate not waiting in entry 0");

    // a mask bit, a crossing bit and a check bit, one at a time, each
    // rewritten corrected in one cycle
    head_fixes = 0;
    foreach (single_bits[i]) begin
      flip_header(single_bits[i]);
      step(3);
      check(head.valid && (head.header == model_header[0]), $sformatf(
            "pool header: flip of bit %0d not corrected", single_bits[i]));
    end
    check(head_fixes == 3, $sformatf("pool header: %0d rewrites for three flips", head_fixes));

    // two flips, the parity bit among them
    flip_header($bits(lul_header_t) - 1, 20);
    poisoned_entry = 0;
    step(3);
    check(^head.header, "pool header: header with two flips passes its parity");
    check(head.header.crossing == model_header[0].crossing &&
          head.header.road == model_header[0].road,
          "pool header: crossing and road changed by a flip elsewhere");
    consumer_run();
    wait_idle("pool header drain", 1'b1);
    poisoned_entry = -1;
  endtask

  // One flipped copy of any control register of the builder or the pool is
  // outvoted and changes nothing at the outputs.
  task automatic test_tmr_upsets(int batches, int events_per_batch);
    upsets_done = 0;
    upsets_on   = 1'b1;
    test_random(batches, events_per_batch);
    upsets_on = 1'b0;
    step(200);
    $display("tmr upsets: %0d copies flipped", upsets_done);
    check(upsets_done >= 20, $sformatf("tmr upsets: only %0d upsets made", upsets_done));
  endtask

  // Every gated register keeps its hold multiplexer, so flipped gate latches
  // change no word.
  task automatic test_gate_upsets(int batches, int events_per_batch);
    gate_flips       = 0;
    gate_extra_edges = 0;
    gate_upsets_on   = 1'b1;
    test_random(batches, events_per_batch);
    gate_upsets_on = 1'b0;
    step(20);
    $display("gate upsets: %0d latches flipped, %0d extra edges, %0d left transparent", gate_flips,
             gate_extra_edges, gate_transparent);
    check(gate_extra_edges >= 100, $sformatf("gate upsets: only %0d extra edges made",
                                             gate_extra_edges));
  endtask

  // A table write offered during a scan waits until that event is written out.
  task automatic test_write_during_scan();
    lul_road_t  entries  [Roads];
    lul_event_t event_in;
    int         baseline;
    int         waited;

    for (int r = 0; r < Roads; r++) entries[r] = make_road(0, 0, 0, 1'b0);
    entries[5] = make_road(120, 0, 1, 1'b1);
    entries[6] = make_road(121, 0, 0, 1'b1);
    write_table(entries);
    set_cuts(2, 0);
    wait_idle("write during scan table", 1'b1);

    event_in = empty_event();
    for (int l = 0; l < 8; l++) place_hit(event_in, l, 121, 1'b0);
    baseline = seen_candidates;
    first_word_cycles.delete();
    forced_read_index = 5;
    send_queue.push_back(event_in);
    waited = 0;
    while ((send_queue.size() != 0) && (waited < 100)) begin
      step(1);
      waited++;
    end
    step(2);
    check(builder_busy && !road_write_ready, "write during scan: table writable during a scan");
    write_road(5, make_road(120, 0, 1, 1'b0));
    event_in.crossing = event_in.crossing + 1'b1;
    send_queue.push_back(event_in);
    step(4);
    check(road_read.enable && !road_write_ready && (write_queue.size() == 1),
          "write during scan: write taken during the scan");
    wait_idle("write during scan", 1'b1);
    forced_read_index = -1;
    check(seen_candidates == baseline + 3, "write during scan: roads 5, 6 then 6 expected");
    check(
        (first_word_cycles.size() == 3) && (write_accept_cycle > first_word_cycles[0]) &&
          (write_accept_cycle < first_word_cycles[2]),
        "write during scan: write not applied between the two events");
  endtask

  // A road that passed a scan is rewritten only after that event has written
  // it out, and never waits for more than the write-out of the two events in
  // the builder and the rest of a scan.
  localparam int unsigned WriteWaitLimit = 2 * Roads * RecordWords + 11;

  task automatic test_write_during_writeout();
    lul_road_t  entries  [Roads];
    lul_event_t event_in;
    int         road;
    int         waited;

    for (int r = 0; r < Roads; r++) entries[r] = make_road(100, 0, 1, 1'b1);
    write_table(entries);
    set_cuts(4, 0);
    wait_idle("write-out table", 1'b1);

    event_in = empty_event();
    for (int l = 0; l < Layers; l++) place_hit(event_in, l, 99 + (l % 3), l % 2);

    // road 9 rewritten while road 3 of the same event is written out
    foreach (first_word_cycle[r]) first_word_cycle[r] = -1;
    send_queue.push_back(event_in);
    while (!(u_builder.write_q.active && (u_builder.write_q.road == 3))) step(1);
    write_road(9, make_road(140, 0, 1, 1'b1));
    while (write_queue.size() != 0) step(1);
    wait_idle("write-out road 9", 1'b1);
    check((first_word_cycle[9] >= 0) && (write_accept_cycle > first_word_cycle[9]) &&
          (write_accept_cycle < last_word_cycle),
          $sformatf("write-out: road 9 taken in cycle %0d, its first word in %0d, last word in %0d",
                    write_accept_cycle, first_word_cycle[9], last_word_cycle));
    event_in.crossing = event_in.crossing + 1'b1;
    send_queue.push_back(event_in);
    wait_idle("write-out after road 9", 1'b1);

    // Back-to-back events in which every road passes. Writes are offered in
    // the first cycle of a scan, the latest road first, and at random.
    consumer_run();
    pop_limit          = 4;
    consumer_percent   = 100;
    longest_write_wait = 0;
    write_wait         = 0;
    for (int w = 0; w < 24; w++) begin
      while (send_queue.size() < 3) begin
        event_in.crossing = event_in.crossing + 1'b1;
        send_queue.push_back(event_in);
      end
      if (w < 12) begin
        waited = 0;
        while (!u_builder.scan_start && (waited < 2000)) begin
          @(negedge clk);
          waited++;
        end
        road = (w % 2) ? 63 : $urandom_range(0, Roads - 1);
      end else begin
        step($urandom_range(1, 600));
        road = $urandom_range(0, Roads - 1);
      end
      write_road(road, make_road(98 + $urandom_range(0, 4), $urandom_range(0, 1), 1, 1'b1));
      while (write_queue.size() != 0) step(1);
    end
    wait_idle("write-out stream", 1'b1);
    $display("write-out stream: longest held road write %0d cycles", longest_write_wait);
    check(longest_write_wait <= WriteWaitLimit, $sformatf(
          "write-out stream: a road write was held %0d cycles, limit %0d", longest_write_wait,
          WriteWaitLimit));
    check(longest_write_wait > Roads * RecordWords, $sformatf(
          "write-out stream: longest hold %0d cycles, no write waited for two events",
          longest_write_wait));
    consumer_run();
  endtask

  // The configuration error at the first compare of a scan is carried in the
  // header of every candidate of that event, whatever its level afterwards.
  task automatic test_config_error();
    lul_road_t  entries  [Roads];
    lul_event_t event_in;
    int         baseline;

    for (int r = 0; r < Roads; r++) entries[r] = make_road(0, 0, 0, 1'b0);
    for (int r = 0; r < 4; r++) entries[r] = make_road(60, 0, 1, 1'b1);
    write_table(entries);
    set_cuts(3, 0);
    wait_idle("config error table", 1'b1);

    event_in = empty_event();
    for (int l = 0; l < 12; l++) place_hit(event_in, l, 60, l % 3 == 0);

    // raised at the scan, cleared during the write-out
    baseline     = seen_config_headers;
    config_error = 1'b1;
    send_queue.push_back(event_in);
    while (!u_builder.write_q.active) step(1);
    config_error = 1'b0;
    wait_idle("config error at the scan", 1'b1);
    check(seen_config_headers - baseline == 4,
          $sformatf("config error at the scan: %0d of 4 headers flagged",
                    seen_config_headers - baseline));

    // raised only during the write-out
    baseline = seen_config_headers;
    event_in.crossing = event_in.crossing + 1'b1;
    send_queue.push_back(event_in);
    while (!u_builder.write_q.active) step(1);
    config_error = 1'b1;
    wait_idle("config error after the scan", 1'b1);
    config_error = 1'b0;
    check(seen_config_headers == baseline, "config error after the scan: a header flagged");
  endtask

  // Enabled and without events, the coarse gate and the pool gates stay
  // closed, and a TMR copy sees only the refresh.
  localparam int unsigned IdleCycles = 640;

  int idle_data_edges;
  int idle_header_edges;
  int idle_records_edges;
  int idle_copy_edges;
  bit idle_counting;

  always @(posedge u_builder.data_clk) idle_data_edges += int'(idle_counting);
  always @(posedge u_queue.header_clk) idle_header_edges += int'(idle_counting);
  always @(posedge u_queue.records_clk) idle_records_edges += int'(idle_counting);
  always @(posedge u_builder.u_write.copy_clk[1]) idle_copy_edges += int'(idle_counting);

  task automatic test_idle_clocks();
    wait_idle("idle clocks", 1'b1);
    idle_data_edges    = 0;
    idle_header_edges  = 0;
    idle_records_edges = 0;
    idle_copy_edges    = 0;
    idle_counting      = 1'b1;
    step(IdleCycles);
    idle_counting = 1'b0;
    check(idle_data_edges == 0, $sformatf("idle: %0d edges of the builder's gated clock",
                                          idle_data_edges));
    check(idle_header_edges == 0, $sformatf("idle: %0d edges of the header clock",
                                            idle_header_edges));
    check(idle_records_edges == 0, $sformatf("idle: %0d edges of the record clock",
                                             idle_records_edges));
    check(idle_copy_edges == IdleCycles / 64, $sformatf(
          "idle: %0d edges of a TMR copy clock, %0d refreshes expected", idle_copy_edges,
          IdleCycles / 64));
  endtask

  // Events offered every cycle: both buffers fill and the write-out of one
  // event hides the scan of the next.
  task automatic test_back_to_back();
    lul_road_t  entries  [Roads];
    lul_event_t event_in;

    for (int r = 0; r < Roads; r++) entries[r] = make_road(0, 0, 0, 1'b0);
    for (int r = 0; r < 8; r++) entries[8*r] = make_road(16 + 28 * r, 0, 1, 1'b1);
    write_table(entries);
    set_cuts(3, 0);
    wait_idle("back-to-back table", 1'b1);

    consumer_run();
    pop_limit        = 4;
    consumer_percent = 100;
    stall_cycles     = 0;
    gap_cycles       = 0;
    stream_started   = 1'b0;
    track_gaps       = 1'b1;
    for (int e = 0; e < 12; e++) begin
      event_in = empty_event();
      for (int l = 0; l < Layers; l++) begin
        place_hit(event_in, l, 16 + 28 * ((l + e) % 3 + (e % 2) * 3), l % 2);
      end
      send_queue.push_back(event_in);
    end
    wait_idle("back-to-back", 1'b1);
    track_gaps = 1'b0;
    check(stall_cycles > 0, "back-to-back: event_ready_o never low");
    check(gap_cycles == 0, $sformatf("back-to-back: %0d idle cycles in the stream", gap_cycles));
    consumer_run();

    // events without candidates are taken at the scan rate, one per 8 cycles
    accept_cycles.delete();
    for (int e = 0; e < 20; e++) begin
      event_in = empty_event();
      for (int l = 0; l < Layers; l++) place_hit(event_in, l, 2 + 28 * (l % 8), 1'b0);
      send_queue.push_back(event_in);
    end
    wait_idle("scan rate", 1'b1);
    check(
        (accept_cycles.size() == 20) && (accept_cycles[19] - accept_cycles[2] <= 17 * RecordWords),
        $sformatf("scan rate: 17 events took %0d cycles", accept_cycles[19] - accept_cycles[2]));
  endtask

  // Pool: fill to 16, drop the rest, same-cycle release, holes re-used in order.
  task automatic test_pool();
    lul_road_t  entries         [Roads];
    lul_event_t event_in;
    int         overflow_before;
    int         waited;

    consumer_hold();
    for (int r = 0; r < Roads; r++) entries[r] = make_road(0, 0, 0, 1'b0);
    for (int r = 0; r < 20; r++) entries[r] = make_road(100, 0, r % 4, 1'b1);
    entries[20] = make_road(200, 0, 0, 1'b1);
    for (int r = 21; r < 24; r++) entries[r] = make_road(220, 0, 0, 1'b1);
    write_table(entries);
    set_cuts(1, 0);
    wait_idle("pool table", 1'b1);

    // 20 candidates into an empty pool
    event_in = empty_event();
    for (int l = 0; l < 6; l++) place_hit(event_in, l, 100, 1'b1);
    overflow_before = seen_overflow;
    accepted_log.delete();
    send_queue.push_back(event_in);
    wait_idle("pool fill", 1'b0);
    check(occupancy == 16, $sformatf("pool fill: occupancy %0d", occupancy));
    check(seen_overflow - overflow_before == 4, "pool fill: four candidates dropped expected");
    check(accepted_log.size() == 16, "pool fill: 16 acceptances expected");
    for (int i = 0; i < accepted_log.size(); i++) begin
      check(accepted_log[i] == entry_t'(i), "pool fill: entries not allocated lowest first");
    end

    // pop and read every entry, release none
    pop_limit = QueueDepth;
    waited    = 0;
    while (((held.size() != QueueDepth) || (head.valid)) && (waited < 1000)) begin
      step(1);
      waited++;
    end
    waited = 0;
    while (!held_all_read() && (waited < 1000)) begin
      step(1);
      waited++;
    end
    check(held.size() == QueueDepth, "pool fill: not every entry popped and read");

    // a release in the cycle of the first word does not make room for it
    release_allowed  = 16'h0020;
    release_on_first = 1'b1;
    event_in         = empty_event();
    for (int l = 0; l < 3; l++) place_hit(event_in, l, 200, 1'b0);
    overflow_before = seen_overflow;
    send_queue.push_back(event_in);
    wait_idle("same-cycle release", 1'b0);
    check(seen_overflow - overflow_before == 1, "same-cycle release: candidate not dropped");
    check(occupancy == 15, $sformatf("same-cycle release: occupancy %0d", occupancy));
    release_on_first = 1'b0;

    // holes at 3, 9 and 12 released out of order, re-used lowest first
    release_allowed  = 16'h1208;
    step(100);
    check(occupancy == 12, $sformatf("holes: occupancy %0d", occupancy));
    release_allowed = '0;
    event_in        = empty_event();
    for (int l = 0; l < 3; l++) place_hit(event_in, l, 220, 1'b0);
    accepted_log.delete();
    overflow_before = seen_overflow;
    send_queue.push_back(event_in);
    wait_idle("holes", 1'b0);
    check(seen_overflow == overflow_before, "holes: unexpected drop");
    check(
        (accepted_log.size() == 3) && (accepted_log[0] == 3) && (accepted_log[1] == 5) &&
          (accepted_log[2] == 9),
        "holes: entries 3, 5 and 9 expected in road order");

    // drain in random order
    release_allowed = '1;
    pop_limit       = QueueDepth;
    wait_idle("pool drain", 1'b1);
    check(occupancy == 0, "pool drain: occupancy not zero");
    consumer_run();
  endtask

  // Random tables, cuts and events with the consumer running.
  task automatic test_random(int batches, int events_per_batch);
    lul_road_t  entries    [Roads];
    lul_event_t event_in;
    int         tracks     [    3];
    int         track;
    int         position;
    int         straw;
    int         low;
    int         high;
    int         base;
    int         slope;
    int         half_width;
    int         corrupt;

    for (int batch = 0; batch < batches; batch++) begin
      for (int r = 0; r < Roads; r++) begin
        base       = $urandom_range(20, 235);
        slope      = int'($urandom_range(0, 80)) - 40;
        half_width = $urandom_range(0, 4);
        entries[r] = make_road(base, slope, half_width, $urandom_range(0, 99) < 85);
      end
      if (batch % 4 == 3) begin
        corrupt = $urandom_range(0, Roads - 1);
        entries[corrupt].parity ^= 1'b1;
      end
      write_table(entries);
      set_cuts($urandom_range(0, 6), ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0);
      wait_idle("random table", 1'b1);
      pop_limit        = (batch % 3 == 2) ? 2 : 4;
      consumer_percent = (batch % 3 == 2) ? 30 : 100;

      for (int e = 0; e < events_per_batch; e++) begin
        event_in = empty_event();
        foreach (tracks[t]) tracks[t] = $urandom_range(0, Roads - 1);
        for (int l = 0; l < Layers; l++) begin
          if ($urandom_range(0, 99) < 70) begin
            if ($urandom_range(0, 99) < 75) begin
              track = tracks[$urandom_range(0, 2)];
              position = int'(model_table[track].base) * 16 + $signed(model_table[track].slope) * l;
              low = -floor16(int'(model_table[track].half_width) * 16 - position);
              high = floor16(position + int'(model_table[track].half_width) * 16);
              straw = $urandom_range(0, high - low + 2) + low - 1;
              if (straw < 0) straw = 0;
              if (straw > 255) straw = 255;
            end else begin
              straw = $urandom_range(0, 255);
            end
            place_hit(event_in, l, straw, $urandom_range(0, 99) < 40);
            if ($urandom_range(0, 199) == 0) event_in.hits[l].parity ^= 1'b1;
          end else begin
            event_in.hits[l] = lul_event_hit_t'($urandom);
          end
        end
        send_queue.push_back(event_in);
        if ($urandom_range(0, 7) == 0) config_error = !config_error;
        if ($urandom_range(0, 3) == 0) step($urandom_range(1, 40));
        while (send_queue.size() > 2) step(1);
      end
      wait_idle("random", 1'b1);
    end
    config_error = 1'b0;
    consumer_run();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin : watchdog
    repeat (TimeoutCycles) @(posedge clk);
    check(1'b0, "simulation timeout");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin : main
    rst_n        = 1'b0;
    config_value = '0;
    config_error = 1'b0;
    model_busy   = '0;
    model_active = 1'b0;
    read_pending = 1'b0;
    for (int r = 0; r < Roads; r++) begin
      model_table[r]     = '0;
      committed_table[r] = '0;
      seen_mask[r]       = '0;
    end
    consumer_run();
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
    step(2);

    test_reset();
    test_cuts();
    test_window();
    test_shared_hit();
    test_record_parity();
    test_road_parity();
    test_road_error();
    test_event_header();
    test_event_hits();
    test_pool_header();
    test_write_during_scan();
    test_write_during_writeout();
    test_config_error();
    test_idle_clocks();
    test_back_to_back();
    test_pool();
    test_random(12, 40);
    test_tmr_upsets(6, 40);
    test_gate_upsets(4, 40);

    check(expected_words.size() == 0, "expected words left over");
    $display("candidates %0d, overflows %0d, stalls %0d, flagged headers %0d", seen_candidates,
             seen_overflow, stall_cycles, seen_config_headers);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
