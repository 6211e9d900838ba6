// ============================================================================
// lul_tb_control_tests_pkg.sv : slow-control and register tests
// ============================================================================

package lul_tb_control_tests_pkg;
  import lul_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;

  class lul_control_test_factory;
    static function lul_test create(string name, lul_env env);
      return null;
    endfunction
  endclass

endpackage
