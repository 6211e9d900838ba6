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
  // Factory
  // ==========================================================================

  class lul_cover_test_factory;
    static function lul_test create(string name, lul_env env);
      case (name)
        "third_pass_beside_issue": begin
          test_third_pass_beside_issue test = new(env);
          return test;
        end
        default: return null;
      endcase
    endfunction
  endclass

endpackage
