// ============================================================================
// lul_gls_tests_pkg.sv : upset tests of the netlist runs
// ============================================================================

package lul_gls_tests_pkg;
  import lul_pkg::*;
  import lul_model_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;
  import lul_tb_fault_tests_pkg::*;

  // ==========================================================================
  // gls_weight_upset
  // ==========================================================================

  // One bit of a lane weight register of datapath copy 0 is flipped right
  // after the register loads with a new value, one upset per road. The upset
  // is armed some steps into the road, because h is zero in the first step
  // and the h lanes would multiply the flipped weight by zero.
  // A flip that reaches a compare is voted: the word is the model's with
  // corrected set, MISMATCH and one CORRECTED counter rise by one, and in the
  // barrel build the outvoted input is A1, so CORRECTED_FIRST rises.
  class test_gls_weight_upset extends lul_fault_test;
    localparam int Roads = 6;
    localparam int Lanes = 48;

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      int unsigned   prior[bit [15:0]];
      int unsigned   later [bit [15:0]];
      int unsigned   mismatch;
      int unsigned   first;
      int unsigned   second;
      lul_decision_t w;
      int            reached = 0;
      longint        at;
      int            words;

      start_up();
      words = env.sb.words.size();
      allow_votes();
      for (int k = 0; k < Roads; k++) begin
        int lane = (3 + 17 * k) % Lanes;
        int bit_number = (2 + 3 * k) % WeightWidth;
        string label = $sformatf("lane %0d bit %0d", lane, bit_number);

        read_faults(prior);
        send_road(road_a, 32, 3, 0, at);
        env.wait_until(at + 100 + 40 * k);
        arm(0, FtLaneWeight, FmLoad, 0, lane, bit_number);
        env.drain(3000);
        disarm(0);
        lul_log::check(env.sb.words.size() == words + 1, $sformatf(
                       "%s: %0d words for one road", label, env.sb.words.size() - words));
        words = env.sb.words.size();
        lul_log::check(applied(0) == 1, $sformatf("%s: %0d upsets applied, expected 1", label,
                                                  applied(0)));
        read_faults(later);
        w        = last_word();
        mismatch = delta(prior, later, RegMismatch);
        first    = delta(prior, later, RegCorrectedFirst);
        second   = delta(prior, later, RegCorrectedSecond);
        reached += int'(mismatch > 0);
        lul_log::note($sformatf("%s: MISMATCH +%0d, CORRECTED_FIRST +%0d, CORRECTED_SECOND +%0d, %s",
                                label, mismatch, first, second, word_text(w)));
        lul_log::check(mismatch <= 1, $sformatf("%s: MISMATCH +%0d after one upset", label,
                                                mismatch));
        lul_log::check(delta(prior, later, RegDoubleFault) == 0, $sformatf(
                       "%s: DOUBLE_FAULT after a single upset", label));
        lul_log::check(first + second == mismatch, $sformatf(
                       "%s: %0d votes for %0d mismatches", label, first + second, mismatch));
        lul_log::check(w.flags.corrected == (mismatch > 0), $sformatf(
                       "%s: corrected %0b after %0d mismatches", label, w.flags.corrected, mismatch));
        if (env.copies == 2)
          lul_log::check(first == mismatch, $sformatf("%s: copy 0 was not the one outvoted", label));
      end
      lul_log::check(reached > 0, "no weight upset reached a compare");
      one_road(road_b);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // Factory
  // ==========================================================================

  class lul_gls_test_factory;
    static function lul_test create(string name, lul_env env);
      case (name)
        "gls_weight_upset": begin
          test_gls_weight_upset test = new(env);
          return test;
        end
        default: return null;
      endcase
    endfunction
  endclass

endpackage
