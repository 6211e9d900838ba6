// ============================================================================
// lul_tb_cover_tests_pkg.sv : tests written for cover points and coverage
// ============================================================================

package lul_tb_cover_tests_pkg;
  import lul_pkg::*;
  import lul_model_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;
  import lul_tb_fault_tests_pkg::*;

  // ==========================================================================
  // third_pass_beside_issue
  // ==========================================================================

  // Roads of two neighbouring crossings run in both slots. A product of the
  // first result is upset in the earlier road, so its slot runs a third pass
  // while the other slot issues. Both words must be the model's, the upset
  // one voted with corrected.
  class test_third_pass_beside_issue extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      longint at;
      int     first;
      int     upsets = 0;

      start_up();
      allow_votes();
      for (int k = 0; k < 4; k++) begin
        first = env.sb.words.size();
        arm(0, FtProduct, FmLoad, 0, 13 + k, 9 + k, -1, 0, 0, 0, 3);
        send_road(road_a, 32, 3, 0, at);
        send_road(road_b, 32, 4, 0, at);
        env.drain(3000);
        disarm(0);
        upsets += applied(0);
        lul_log::check(env.sb.words.size() == first + 2, $sformatf(
                       "%0d words for two roads", env.sb.words.size() - first));
      end
      lul_log::check(upsets == 4, $sformatf("%0d of 4 upsets applied", upsets));
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // min_hits_upset
  // ==========================================================================

  // An upset of bit 3 in one copy of MIN_HITS = 8 is outvoted, so a short road
  // gives no word and nothing is flagged. In two copies it clears MIN_HITS
  // (8 to 0). While its parity fails, max(MIN_HITS, 1) is one layer, so short
  // roads give words, each with config_error. Written again, MIN_HITS is 8
  // and a short road gives no word.
  class test_min_hits_upset extends lul_fault_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    // bit 3 of MIN_HITS in the guarded configuration of the register file,
    // whose fields are alarm mask, MIN_HITS, MIN_HT, WINDOW, ORBIT, CRC, SCRUB
    localparam int MinHitsBit = 8 + 16 + CrossingWidth + 3 + CountWidth + 3;

    function void use_min_hits(int min_hits);
      lul_model road_table = env.table_copy();
      road_table.set_config(threshold, min_hits, 0);
      env.view           = new(road_table, env.view.enable);
      env.align.min_hits = min_hits;
    endfunction

    task automatic body();
      byte unsigned value;
      int unsigned  rises;
      int           first;
      longint       at;

      start_up();
      one_road(road_a);

      // one copy is outvoted
      fast_refresh(1'b1);
      upset_one_copy(FtConfig, MinHitsBit, "MIN_HITS upset of one copy");
      env.read_reg(RegMinHits, value);
      lul_log::check(value == 8'd8, $sformatf(
                     "MIN_HITS reads %0d after an upset of one copy, expected 8", value));
      first = env.sb.words.size();
      send_road(road_a, 3, 3, 0, at);
      env.drain(3000);
      lul_log::check(env.sb.words.size() == first, $sformatf(
                     "%0d words for a 3-layer road with one copy of MIN_HITS upset",
                     env.sb.words.size() - first));
      one_road(road_b);
      check_status_bit(StConfigError, 1'b0, "CONFIG_ERROR");
      env.read_counter(RegConfigParity, rises);
      lul_log::check(rises == 0, $sformatf("CONFIG_PARITY %0d after one copy, expected 0", rises));
      expect_refreshed("MIN_HITS, one copy");
      fast_refresh(1'b0);

      // two copies give MIN_HITS = 0 with a parity error
      env.sb.config_state = 2;
      upset_copies(FtConfig, MinHitsBit, 2, "MIN_HITS upset");
      use_min_hits(0);
      env.wait_cycles(8);
      env.sb.config_state = 1;
      env.read_reg(RegMinHits, value);
      lul_log::check(value == 8'd0, $sformatf("MIN_HITS reads %0d after the upset, expected 0",
                                              value));

      one_road(road_a, 3);
      one_road(road_b, 1);
      one_road(road_a, 1);
      check_status_bit(StConfigError, 1'b1, "CONFIG_ERROR");

      env.sb.config_state = 2;
      env.write_reg(RegMinHits, 8'd8);
      use_min_hits(8);
      env.wait_cycles(40);
      env.sb.config_state = 0;
      first = env.sb.words.size();
      send_road(road_a, 3, 3, 0, at);
      env.drain(3000);
      lul_log::check(env.sb.words.size() == first, $sformatf(
                     "%0d words for a 3-layer road with MIN_HITS = 8", env.sb.words.size() - first));
      one_road(road_b);

      env.read_counter(RegConfigParity, rises);
      lul_log::check(rises == 1, $sformatf("CONFIG_PARITY %0d, expected 1", rises));
      env.expect_count("CONFIG_PARITY", 1, 1);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // Factory
  // ==========================================================================

  class lul_cover_test_factory;
    static function lul_test create(string name, lul_env env);
      case (name)
        "third_pass_beside_issue": begin
          test_third_pass_beside_issue test = new(env);
          return test;
        end
        "min_hits_upset": begin
          test_min_hits_upset test = new(env);
          return test;
        end
        default: return null;
      endcase
    endfunction
  endclass

endpackage
