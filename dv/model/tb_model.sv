// ============================================================================
// tb_model.sv : self-checks and score dump of the reference models
// ============================================================================

module tb_model;

  import lul_pkg::*;
  import lul_model_pkg::*;

  int failures = 0;
  int checks = 0;

  task automatic expect_equal(string what, longint actual, longint expected);
    checks++;
    if (actual !== expected) begin
      failures++;
      $error("%s: got %0d, expected %0d", what, actual, expected);
    end
  endtask

  // ==========================================================================
  // Arithmetic
  // ==========================================================================

  task automatic check_arithmetic();
    string check_string = "123456789";
    byte unsigned text[$];
    lul_decision_t word;

    expect_equal("rhe 5/2", lul_model::rhe(5, 1), 2);
    expect_equal("rhe 7/2", lul_model::rhe(7, 1), 4);
    expect_equal("rhe -5/2", lul_model::rhe(-5, 1), -2);
    expect_equal("rhe -7/2", lul_model::rhe(-7, 1), -4);
    expect_equal("rhe 6/4", lul_model::rhe(6, 2), 2);
    expect_equal("rhe 10/4", lul_model::rhe(10, 2), 2);
    expect_equal("rhe -2/4", lul_model::rhe(-2, 2), 0);
    expect_equal("rhe -6/4", lul_model::rhe(-6, 2), -2);
    expect_equal("rhe -3/4", lul_model::rhe(-3, 2), -1);
    expect_equal("rhe 2^20+2^19", lul_model::rhe(longint'(3) <<< 19, 20), 2);

    foreach (check_string[i]) text.push_back(check_string[i]);
    expect_equal("crc16 check value", lul_model::crc16(text), 16'h29B1);

    word = '0;
    word.score = 8'h01;
    word = lul_model::with_parity(word);
    expect_equal("parity bit", word.parity, 1);
    expect_equal("parity of word", ^word, 0);
  endtask

  // ==========================================================================
  // Alignment
  // ==========================================================================

  lul_align_model align;
  bit [31:0] valid;
  lul_hit_t hits[32];
  int cycle_index;

  task automatic put(int layer, int crossing);
    valid[layer] = 1'b1;
    hits[layer] = '0;
    hits[layer].crossing = CrossingWidth'(crossing);
    hits[layer].straw = StrawWidth'(layer);
  endtask

  task automatic tick(bit bunch_reset = 1'b0);
    align.cycle(bunch_reset, valid, hits);
    valid = '0;
    cycle_index++;
  endtask

  task automatic expect_event(string what, bit valid_expected, int crossing, bit [31:0] mask);
    expect_equal({what, " closed"}, align.event_closed, 1);
    expect_equal({what, " valid"}, align.event_valid, valid_expected);
    expect_equal({what, " crossing"}, align.event_crossing, crossing);
    expect_equal({what, " mask"}, align.event_mask, mask);
  endtask

  task automatic check_align();
    align = new(16, 1);
    align.set_enable(1'b1);
    align.min_hits = 2;
    valid = '0;
    cycle_index = 0;

    // cycle 0, counter 0, closed 15
    put(0, 0);
    put(1, 0);
    put(2, 1);
    tick();
    expect_equal("c0 closed", align.event_closed, 0);
    expect_equal("c0 late", align.drop_late, 32'h4);
    expect_equal("c0 loss", align.loss, 1);

    // cycle 1, second hit of crossing 0
    put(0, 0);
    tick();
    expect_equal("c1 order", align.drop_order, 32'h1);
    expect_equal("c1 counter next", align.counter, 1);

    // cycle 2, counter 1, crossing 0 closes
    put(3, 0);
    put(4, 1);
    tick();
    expect_event("c2", 1, 0, 32'h3);
    expect_equal("c2 late", align.drop_late, 32'h8);
    expect_equal("c2 hit straw", align.event_hits[1].straw, 1);

    put(5, 1);
    tick();
    expect_equal("c3 closed", align.event_closed, 0);
    expect_equal("c3 loss", align.loss, 0);

    // cycle 4, counter 2
    align.min_hits = 3;
    put(6, 2);
    tick();
    expect_event("c4", 0, 1, 32'h30);

    tick();

    // cycle 6, counter 3, crossing 2 has one hit
    tick();
    expect_event("c6", 0, 2, 32'h40);

    // cycle 7, out-of-phase bunch reset flushes this cycle's hits
    align.min_hits = 1;
    put(7, 3);
    put(8, 3);
    tick(1'b1);
    expect_equal("c7 flush", align.drop_flush, 32'h180);
    expect_equal("c7 flush count", align.flush_count[7], 1);
    expect_equal("c7 counter next", align.counter, 0);
    expect_equal("c7 closed next", align.closed, 15);

    // cycle 8, counter 0 again
    put(9, 0);
    tick();
    expect_equal("c8 closed", align.event_closed, 0);
    expect_equal("c8 drops", align.drop_late | align.drop_order, 0);
    tick();
    tick();
    expect_event("c10", 1, 0, 32'h200);

    // counter 15 from cycle 38, in-phase reset there
    while (cycle_index < 37) tick();
    expect_event("c36", 0, 13, 32'h0);
    tick();
    expect_equal("c37 closed", align.event_closed, 0);
    put(10, 15);
    tick(1'b1);
    expect_event("c38", 0, 14, 32'h0);
    expect_equal("c38 flush", align.drop_flush, 0);
    expect_equal("c38 loss", align.loss, 0);
    tick();
    expect_event("c39", 1, 15, 32'h400);
    tick();
    expect_equal("c40 closed", align.event_closed, 0);
    tick();
    expect_event("c41", 0, 0, 32'h0);

    expect_equal("late total", align.late_total, 2);
    expect_equal("order total", align.order_total, 1);
    expect_equal("flush total", align.flush_total, 2);
    expect_equal("layer 0 total", align.layer_total[0], 1);

    // window 3, crossing N closes once the counter reads N + 3
    align = new(16, 3);
    align.set_enable(1'b1);
    align.min_hits = 1;
    cycle_index = 0;
    put(0, 1);
    tick();
    expect_equal("w3 early hit", align.drop_late, 32'h1);
    while (cycle_index < 6) tick();
    put(1, 3);
    put(2, 1);
    put(3, 4);
    tick();
    expect_event("w3 cycle 6", 0, 0, 32'h0);
    expect_equal("w3 accepted", align.drop_late, 32'h8);
    put(2, 1);
    tick();
    expect_equal("w3 order", align.drop_order, 32'h4);
    tick();
    expect_event("w3 cycle 8", 1, 1, 32'h4);
  endtask

  // ==========================================================================
  // Road matching
  // ==========================================================================

  task automatic check_roads();
    lul_model model = new();
    lul_decision_t words[$];
    lul_hit_t event_hits[32];
    bit [31:0] mask;

    foreach (event_hits[l]) event_hits[l] = '0;
    event_hits[0].straw  = 10;
    event_hits[4].straw  = 14;
    event_hits[6].straw  = 12;
    event_hits[6].ht     = 1'b1;
    event_hits[31].straw = 41;
    mask = 32'h8000_0051;

    model.set_road(0, 10, 16, 0, 1'b1);
    model.set_road(1, 10, 8, 1, 1'b1);
    model.set_road(2, 10, 16, 0, 1'b0);
    model.set_road(5, 200, -16, 2, 1'b1);
    model.set_config(128, 2, 0);
    model.event_words(12'h123, mask, event_hits, words);
    expect_equal("roads words", words.size(), 2);
    if (words.size() == 2) begin
      expect_equal("road 0 index", words[0].road, 0);
      expect_equal("road 0 hits", words[0].hit_count, 3);
      expect_equal("road 0 crossing", words[0].crossing, 12'h123);
      expect_equal("road 0 score", words[0].score, 128);
      expect_equal("road 0 decision", words[0].decision, 1);
      expect_equal("road 0 parity", ^words[0], 0);
      expect_equal("road 1 index", words[1].road, 1);
      expect_equal("road 1 hits", words[1].hit_count, 2);
    end

    model.set_config(129, 3, 0);
    model.event_words(0, mask, event_hits, words);
    expect_equal("min hits words", words.size(), 1);
    if (words.size() == 1) expect_equal("min hits decision", words[0].decision, 0);

    model.set_config(128, 2, 1);
    model.event_words(0, mask, event_hits, words);
    expect_equal("min ht words", words.size(), 1);
    if (words.size() == 1) expect_equal("min ht road", words[0].road, 1);
  endtask

  // ==========================================================================
  // Track generator
  // ==========================================================================

  task automatic check_tracks();
    lul_track_gen generator = new(11);
    lul_model model = new();
    lul_decision_t words[$];
    bit [31:0] valid_out;
    lul_hit_t hits_out[32];
    int high[2];
    int tot_sum[2];
    int count[2];

    model.set_road(3, 40, 24, 1, 1'b1);
    model.set_config(0, 1, 0);
    high = '{0, 0};
    tot_sum = '{0, 0};
    count = '{0, 0};
    for (int n = 0; n < 400; n++) begin
      generator.crossing(40, 24, 1, n[0], 77, valid_out, hits_out);
      model.event_words(77, generator.track_layers, hits_out, words);
      expect_equal("track road", (words.size() == 1) ? words[0].hit_count : 0,
                   $countones(generator.track_layers));
      for (int l = 0; l < Layers; l++) begin
        if (!generator.track_layers[l]) continue;
        count[n[0]]++;
        high[n[0]] += hits_out[l].ht;
        tot_sum[n[0]] += hits_out[l].tot;
      end
    end
    expect_equal("electrons have more ht", high[1] > 2 * high[0], 1);
    expect_equal("electrons have more tot", tot_sum[1] * count[0] > tot_sum[0] * count[1], 1);
  endtask

  // ==========================================================================
  // Scores for the comparison with lul_fixed.py
  // ==========================================================================

  task automatic dump_scores(string directory, int sets);
    lul_model model = new();
    logic [7:0] memory[ImageBytes];
    byte unsigned image[ImageBytes];
    int roads;
    int input_file, output_file, threshold_file;
    int word;
    int layers[$], drift[$], tot[$], ht[$];
    int road_score;
    bit road_decision;
    int threshold;

    for (int k = 0; k < sets; k++) begin
      $readmemh($sformatf("%s/weights_%0d.hex", directory, k), memory);
      foreach (image[a]) image[a] = memory[a];
      model.set_params(image);
      threshold_file = $fopen($sformatf("%s/threshold_%0d.txt", directory, k), "r");
      if (threshold_file == 0 || $fscanf(threshold_file, "%d", threshold) != 1)
        $fatal(1, "no threshold for set %0d", k);
      $fclose(threshold_file);
      model.set_config(threshold, 1, 0);

      input_file = $fopen({directory, "/roads.txt"}, "r");
      output_file = $fopen($sformatf("%s/scores_%0d.txt", directory, k), "w");
      if (input_file == 0 || output_file == 0) $fatal(1, "cannot open the files in %s", directory);
      roads = 0;
      while (!$feof(input_file)) begin
        layers.delete();
        drift.delete();
        tot.delete();
        ht.delete();
        for (int l = 0; l < Layers; l++) begin
          if ($fscanf(input_file, "%h", word) != 1) break;
          if (!word[15]) continue;
          layers.push_back(l);
          drift.push_back(word & 31);
          tot.push_back((word >> 5) & 63);
          ht.push_back((word >> 11) & 1);
        end
        if ($feof(input_file) && layers.size() == 0) break;
        model.score(layers, drift, tot, ht, road_score, road_decision);
        $fdisplay(output_file, "%0d %0d %0d", roads, road_score, road_decision);
        roads++;
      end
      $fclose(input_file);
      $fclose(output_file);
      $display("set %0d: %0d roads scored", k, roads);
    end
  endtask

  initial begin
    string directory;
    int sets;

    check_arithmetic();
    check_align();
    check_roads();
    check_tracks();

    if ($value$plusargs("dir=%s", directory)) begin
      if (!$value$plusargs("sets=%d", sets)) sets = 1;
      dump_scores(directory, sets);
    end

    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $fatal(1, "model self-check failed");
    $finish;
  end

endmodule
