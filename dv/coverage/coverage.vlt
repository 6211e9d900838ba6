`verilator_config
// ============================================================================
// coverage.vlt : Verilator configuration of the coverage models
// ============================================================================

// The testbenches, the reference model and the upset hooks are not design.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"

// The std package that Verilator compiles in for the testbench classes.
coverage_off -file "*/verilated_std.sv"
