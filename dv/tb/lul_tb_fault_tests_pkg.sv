// ============================================================================
// lul_tb_fault_tests_pkg.sv : upset and fault-handling tests
// ============================================================================

package lul_tb_fault_tests_pkg;
  import lul_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;

  class lul_fault_test_factory;
    static function lul_test create(string name, lul_env env);
      return null;
    endfunction
  endclass

endpackage
