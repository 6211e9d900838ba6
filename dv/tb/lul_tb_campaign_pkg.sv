// ============================================================================
// lul_tb_campaign_pkg.sv : single-bit upset campaign under traffic
// ============================================================================

package lul_tb_campaign_pkg;
  import lul_pkg::*;
  import lul_model_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;

  // ==========================================================================
  // Requests to the flip hook in tb_top
  // ==========================================================================

  bit upset_pending = 1'b0;
  bit upset_refused = 1'b0;
  int upset_site;
  int upset_bit;

  // widths of the sites as compiled in
  bit sites_ready = 1'b0;
  int site_count  = 0;
  int site_width [$];

  // ==========================================================================
  // Outcomes
  // ==========================================================================

  typedef enum int {
    OutCorrect,
    OutFlagged,
    OutMissing,
    OutHang,
    OutSilent
  } lul_outcome_e;

  function automatic string outcome_name(lul_outcome_e outcome);
    case (outcome)
      OutCorrect: return "correct";
      OutFlagged: return "flagged";
      OutMissing: return "missing";
      OutHang:    return "hang";
      default:    return "silent";
    endcase
  endfunction

  // Counts of the words of one window. A word that matches no pending road
  // is counted in extra, and also in silent when it carries no flag.
  class lul_window_tally;
    int    words;
    int    correct;
    int    flagged;
    int    silent;
    int    decision_flips;
    int    missing;
    int    extra;
    int    extra_flagged;
    string details        [$];

    // A word whose crossing or road was upset cannot be matched to its slot,
    // so it stands for one of the missing words
    function int missing_unexplained();
      return (missing > extra) ? missing - extra : 0;
    endfunction

    function lul_outcome_e outcome();
      if (silent > 0) return OutSilent;
      if (missing_unexplained() > 0) return OutMissing;
      if (flagged > 0 || extra_flagged > 0) return OutFlagged;
      return OutCorrect;
    endfunction

    function bit clean();
      return outcome() == OutCorrect;
    endfunction

    function void add(lul_window_tally other, string prefix);
      words += other.words;
      correct += other.correct;
      flagged += other.flagged;
      silent += other.silent;
      decision_flips += other.decision_flips;
      missing += other.missing;
      extra += other.extra;
      extra_flagged += other.extra_flagged;
      foreach (other.details[i]) details.push_back({prefix, other.details[i]});
    endfunction
  endclass

  // ==========================================================================
  // Scoreboard that judges the words the base scoreboard did not take
  // ==========================================================================

  class lul_campaign_scoreboard extends lul_scoreboard;

    static function bit any_flag(lul_decision_t w);
      return w.flags.corrected || w.flags.uncorrectable || w.flags.param_error ||
          w.flags.input_error || w.flags.loss || w.flags.config_error;
    endfunction

    // word without flags and parity
    static function lul_decision_t content(lul_decision_t w);
      w.flags  = '0;
      w.parity = 1'b0;
      return w;
    endfunction

    // Words from index first on. The base scoreboard has taken every word
    // equal to its expectation. Any other word is matched here by crossing
    // and road, and its slot is taken.
    function void judge(int first, lul_window_tally tally);
      for (int i = first; i < words.size(); i++) begin
        lul_decision_t w = words[i];
        bit parity_bad = ^w !== 1'b0;
        tally.words++;

        // The base scoreboard matches a word while ignoring its loss and
        // config_error flags, so a taken word is counted flagged when it
        // carries any flag.
        if (word_close[i] >= 0) begin
          if (parity_bad || any_flag(w)) begin
            tally.flagged++;
            tally.details.push_back($sformatf("flagged%s seen %s", parity_bad ? " (parity)" : "",
                                              word_text(w)));
          end else tally.correct++;
          continue;
        end
        settle_unmatched(w, parity_bad, tally);
      end
    endfunction

    protected function void settle_unmatched(lul_decision_t w, bit parity_bad,
                                             lul_window_tally tally);
      foreach (pending[i]) begin
        if (pending[i].crossing != int'(w.crossing)) continue;
        foreach (pending[i].outcomes[o]) begin
          lul_slot       slot;
          lul_decision_t expected;
          bit            same = 1'b0;
          if (!pending[i].outcomes[o].alive) continue;
          slot = pending[i].outcomes[o].find(int'(w.road));
          if (slot == null || slot.seen) continue;

          expected = slot.options[0];
          foreach (slot.options[k]) begin
            if (content(slot.options[k]) == content(w)) begin
              same     = 1'b1;
              expected = slot.options[k];
            end
          end
          slot.seen       = 1'b1;
          slot.seen_cycle = lul_log::now;
          if (same && !parity_bad) tally.correct++;
          else if (any_flag(w) || parity_bad) begin
            tally.flagged++;
            tally.details.push_back($sformatf(
                                    "flagged seen %s expected %s", word_text(w), word_text(
                                    expected)));
          end else begin
            tally.silent++;
            if (w.decision != expected.decision) tally.decision_flips++;
            tally.details.push_back($sformatf(
                                    "silent seen %s expected %s", word_text(w), word_text(expected
                                    )));
          end
          retire(i);
          return;
        end
      end
      tally.extra++;
      if (any_flag(w) || parity_bad) begin
        tally.extra_flagged++;
        tally.details.push_back($sformatf("flagged, matches no pending road, seen %s",
                                          word_text(w)));
      end else begin
        tally.silent++;
        tally.details.push_back($sformatf("silent, matches no pending road, seen %s",
                                          word_text(w)));
      end
    endfunction

    // Expected words that never came, then a clean slate for the next window
    function void close_window(lul_window_tally tally);
      foreach (pending[i]) begin
        int best = -1;
        int best_index = 0;
        foreach (pending[i].outcomes[o]) begin
          if (!pending[i].outcomes[o].alive) continue;
          if (best < 0 || pending[i].outcomes[o].unseen() < best) begin
            best       = pending[i].outcomes[o].unseen();
            best_index = o;
          end
        end
        if (best <= 0) continue;
        foreach (pending[i].outcomes[best_index].slots[s]) begin
          lul_slot slot = pending[i].outcomes[best_index].slots[s];
          if (slot.seen) continue;
          tally.missing++;
          tally.details.push_back($sformatf("missing expected %s", word_text(slot.options[0])));
        end
      end
      pending.delete();
    endfunction
  endclass

  // ==========================================================================
  // upset_sites: the compiled site table against the generated one
  // ==========================================================================

  class test_upset_sites extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      string path;
      int    file;
      int    index;
      int    width;
      int    rows = 0;
      string unit;
      string kind;
      string name;

      wait (sites_ready);
      if (!$value$plusargs("UPSET_SITES=%s", path)) begin
        lul_log::error("no +UPSET_SITES table given");
        return;
      end
      file = $fopen(path, "r");
      if (file == 0) begin
        lul_log::error($sformatf("cannot open %s", path));
        return;
      end
      while ($fscanf(file, "%d %s %s %s %d", index, unit, kind, name, width) == 5) begin
        if (index != rows) lul_log::error($sformatf("%s: row %0d reads index %0d", path, rows, index));
        else if (index >= site_count) lul_log::error($sformatf("site %0d not compiled in", index));
        else if (site_width[index] != width)
          lul_log::error($sformatf(
                         "site %0d (%s) is %0d bits in the simulator, %0d in the table",
                         index,
                         name,
                         site_width[index],
                         width
                         ));
        rows++;
      end
      $fclose(file);
      lul_log::check(rows > 0 && rows == site_count, $sformatf(
                     "%0d sites in the table, %0d compiled in", rows, site_count));
      lul_log::note($sformatf("%0d sites checked", rows));
    endtask
  endclass

  // ==========================================================================
  // upset_campaign: one upset a window, under traffic
  // ==========================================================================

  class test_upset_campaign extends lul_test;
    // verilog_format: off
    localparam int Roads     = 12;
    localparam int Credit    = 6;
    localparam int MaxGap    = 40;
    localparam int Stretch   = 1200;  // traffic of a window, the upset lies in it
    localparam int Quiet     = 3000;  // watchdog: cycles without a word while words are due
    localparam int Recovery  = 2000;  // least cycles from an upset to the next window
    localparam int Probe     = 1000;  // traffic that checks the block after a bad window
    // verilog_format: on

    lul_campaign_scoreboard sb;
    lul_track_gen           tracks;
    int                     plan_id   [$];
    int                     plan_site [$];
    int                     plan_bit  [$];
    int                     plan_at   [$];
    int                     counts    [lul_outcome_e];
    int                     resets;

    function new(lul_env env);
      super.new(env);
      sb     = new();
      env.sb = sb;
    endfunction

    function void read_plan();
      string path;
      int    file;
      int    first = 0;
      int    count = 1 << 30;
      int    id;
      int    site;
      int    bit_index;
      int    at;

      if (!$value$plusargs("UPSET_PLAN=%s", path)) begin
        lul_log::error("no +UPSET_PLAN given");
        return;
      end
      void'($value$plusargs("UPSET_FIRST=%d", first));
      void'($value$plusargs("UPSET_COUNT=%d", count));
      file = $fopen(path, "r");
      if (file == 0) begin
        lul_log::error($sformatf("cannot open %s", path));
        return;
      end
      while ($fscanf(file, "%d %d %d %d", id, site, bit_index, at) == 4) begin
        if (id < first || id >= first + count) continue;
        if (site >= site_count || bit_index >= site_width[site] || at >= Stretch) begin
          lul_log::error($sformatf("plan line %0d: site %0d bit %0d at %0d out of range", id,
                                   site, bit_index, at));
          continue;
        end
        plan_id.push_back(id);
        plan_site.push_back(site);
        plan_bit.push_back(bit_index);
        plan_at.push_back(at);
      end
      $fclose(file);
    endfunction

    task automatic configure_block();
      env.i2c.set_speed(0);
      bring_up(8, 0, 1);
      random_roads(Roads);
      env.set_enable(1'b1);
    endtask

    task automatic inject(int site, int bit_index, output longint at);
      upset_site    = site;
      upset_bit     = bit_index;
      upset_refused = 1'b0;
      upset_pending = 1'b1;
      at            = env.cycle;
      while (upset_pending) @(posedge env.vif.clk);
      if (upset_refused) lul_log::error($sformatf("testbench: site %0d refused by the hook", site));
    endtask

    // traffic from now to the end of the stretch, an upset at cycle inject of it
    task automatic traffic(int length, int site = -1, int bit_index = 0, int offset = 0,
                           output longint at);
      longint start = env.cycle;
      at = -1;
      env.stop_traffic = 1'b0;
      fork
        track_traffic(tracks, 1 << 30, Roads, Credit, MaxGap);
        begin
          if (site >= 0) begin
            env.wait_until(start + offset);
            inject(site, bit_index, at);
          end
          env.wait_until(start + length);
          env.stop_traffic = 1'b1;
        end
      join
    endtask

    // Every expected word out, or Quiet cycles without a word
    task automatic settle(output bit timed_out);
      int     words;
      longint last_change;
      while (env.stimulus_pending()) @(posedge env.vif.clk);
      env.wait_cycles(2 * env.window + 8);
      words       = sb.words.size();
      last_change = env.cycle;
      while (sb.outstanding() > 0 && env.cycle - last_change < Quiet) begin
        env.wait_cycles(16);
        if (sb.words.size() != words) begin
          words       = sb.words.size();
          last_change = env.cycle;
        end
      end
      timed_out = sb.outstanding() > 0;
      env.wait_cycles(300);
    endtask

    // A parameter word keeps an upset until the scrubber reaches it, which
    // takes up to one sweep of both banks and far longer than Recovery. The
    // next window waits for that repair, because a later upset of the same
    // word would otherwise meet the first one as a double-bit error.
    task automatic wait_scrubbed(int id);
      lul_load_state_t state;
      longint          limit;
      int              interval;
      int              bank;
      int              word;

      if (lul_backdoor::hook == null) return;
      interval = (env.scrub == 0) ? 256 : env.scrub;
      limit    = env.cycle + longint'(2 * BankWords + 2) * interval;

      forever begin
        lul_backdoor::hook.peek(state);
        bank = -1;
        foreach (state.bank[b, w]) begin
          if (bank < 0 && state.bank[b][w] !== param_code(state.bank[b][w][DataBits-1:0])) begin
            bank = b;
            word = w;
          end
        end
        if (bank < 0) return;
        if (env.cycle >= limit) begin
          lul_log::error($sformatf("upset %0d: word %0d of bank %0d not scrubbed within a sweep",
                                   id, word, bank));
          return;
        end
        env.wait_cycles(interval);
      end
    endtask

    task automatic window(int id, int site, int bit_index, int offset);
      lul_window_tally tally = new();
      lul_window_tally probe;
      lul_outcome_e    outcome;
      longint          at;
      longint          unused;
      int              first;
      bit              timed_out;
      string           probe_text = "none";
      bit              reset = 1'b0;

      lul_log::printed = 0;
      $display("UPSET_BEGIN %0d cycle %0d", id, env.cycle);
      first = sb.words.size();
      traffic(Stretch, site, bit_index, offset, at);
      settle(timed_out);
      sb.judge(first, tally);
      sb.close_window(tally);

      // a bad window is followed by traffic that shows whether the block is
      // well again, and by a reset if it is not
      outcome = tally.outcome();
      if (outcome != OutCorrect) begin
        probe = new();
        first = sb.words.size();
        traffic(Probe, -1, 0, 0, unused);
        settle(timed_out);
        sb.judge(first, probe);
        sb.close_window(probe);
        probe_text = probe.clean() && probe.words > 0 ? "clean" : "failed";
        if (probe.words == 0) outcome = OutHang;
        else if (probe.outcome() > outcome) outcome = probe.outcome();
        tally.add(probe, "probe ");
        if (!probe.clean() || probe.words == 0) begin
          reset = 1'b1;
          resets++;
          env.apply_reset();
          configure_block();
        end
      end

      counts[outcome]++;
      $display("%s", $sformatf(
               {
                 "UPSET %0d site %0d bit %0d cycle %0d outcome %s words %0d correct %0d ",
                 "flagged %0d silent %0d flips %0d missing %0d extra %0d extra_flagged %0d ",
                 "probe %s reset %0d"
               },
               id, site, bit_index, at, outcome_name(outcome), tally.words, tally.correct,
               tally.flagged, tally.silent, tally.decision_flips, tally.missing, tally.extra,
               tally.extra_flagged, probe_text, reset));
      foreach (tally.details[i]) $display("UPSET_WORD %0d %s", id, tally.details[i]);
      $display("UPSET_END %0d", id);

      // state must have time to recover before the next upset
      env.wait_until(at + Recovery);
      wait_scrubbed(id);
    endtask

    task automatic body();
      longint started;
      wait (sites_ready);
      read_plan();
      if (lul_log::errors > 0 || plan_id.size() == 0) begin
        lul_log::error("no upsets to run");
        return;
      end
      tracks            = new($urandom());
      env.max_cycles    = 64'h7FFF_FFFF_FFFF;
      env.ready_percent = 80;
      configure_block();
      if (lul_log::errors > 0) return;

      started = env.cycle;
      foreach (plan_id[i]) window(plan_id[i], plan_site[i], plan_bit[i], plan_at[i]);

      // The words of the windows were judged above, so the errors that the
      // base scoreboard and monitor raised on them are settled
      lul_log::errors = 0;
      $display("CAMPAIGN DONE upsets %0d cycles %0d resets %0d", plan_id.size(),
               env.cycle - started, resets);
      $finish;
    endtask
  endclass

  // ==========================================================================
  // upset_outcomes: outcome of a window from made-up words
  // ==========================================================================

  class test_upset_outcomes extends lul_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    static function lul_decision_t word(int crossing, int road, int score);
      lul_decision_t w = '0;
      w.crossing  = crossing;
      w.road      = road;
      w.score     = score;
      w.decision  = score >= 128;
      w.hit_count = 32;
      w.parity    = ^w;
      return w;
    endfunction

    // One pending event with one road, then the given words, all taken by the
    // base scoreboard for the road or all left to the campaign scoreboard
    function void judge_case(string name, lul_decision_t seen[$], lul_outcome_e expected,
                             int silent, bit taken = 1'b0);
      lul_campaign_scoreboard sb    = new();
      lul_window_tally        tally = new();
      lul_event_exp           e     = new();
      lul_outcome             o     = new(null);
      lul_slot                slot  = new();

      slot.road = 17;
      slot.options.push_back(word(3537, 17, 226));
      o.slots.push_back(slot);
      e.crossing = 3537;
      e.outcomes.push_back(o);
      sb.add(e);
      foreach (seen[i]) begin
        sb.words.push_back(seen[i]);
        sb.word_close.push_back(taken ? 0 : -1);
      end
      slot.seen = taken;

      sb.judge(0, tally);
      sb.close_window(tally);
      lul_log::check(tally.outcome() == expected && tally.silent == silent, $sformatf(
                     "%s: outcome %s with %0d silent, expected %s with %0d", name,
                     outcome_name(tally.outcome()), tally.silent, outcome_name(expected), silent));
    endfunction

    task automatic body();
      lul_decision_t right            = word(3537, 17, 226);
      lul_decision_t score            = word(3537, 17, 100);
      lul_decision_t repeated         = word(1351, 17, 208);
      lul_decision_t flagged          = score;
      lul_decision_t repeated_flagged = repeated;
      lul_decision_t right_flagged    = right;
      lul_decision_t none             [$];

      flagged.flags.corrected          = 1'b1;
      flagged.parity                   = ^flagged[39:0];
      repeated_flagged.flags.loss      = 1'b1;
      repeated_flagged.parity          = ^repeated_flagged[39:0];
      right_flagged.flags.config_error = 1'b1;
      right_flagged.parity             = ^right_flagged[39:0];

      judge_case("own word", '{right}, OutCorrect, 0);
      judge_case("own word taken", '{right}, OutCorrect, 0, 1'b1);
      judge_case("own word taken with config_error", '{right_flagged}, OutFlagged, 0, 1'b1);
      judge_case("wrong score without a flag", '{score}, OutSilent, 1);
      judge_case("wrong score with a flag", '{flagged}, OutFlagged, 0);
      judge_case("no word", none, OutMissing, 0);
      judge_case("earlier road repeated without a flag", '{repeated}, OutSilent, 1);
      judge_case("earlier road repeated with a flag", '{repeated_flagged}, OutFlagged, 0);
      judge_case("own word and a repeat without a flag", '{right, repeated}, OutSilent, 1);
    endtask
  endclass

  // ==========================================================================
  // Factory
  // ==========================================================================

  class lul_campaign_test_factory;
    static function lul_test create(string name, lul_env env);
      test_upset_sites    upset_sites;
      test_upset_campaign upset_campaign;
      test_upset_outcomes upset_outcomes;
      case (name)
        "upset_sites": begin
          upset_sites = new(env);
          return upset_sites;
        end
        "upset_campaign": begin
          upset_campaign = new(env);
          return upset_campaign;
        end
        "upset_outcomes": begin
          upset_outcomes = new(env);
          return upset_outcomes;
        end
        default: return null;
      endcase
    endfunction
  endclass

endpackage
