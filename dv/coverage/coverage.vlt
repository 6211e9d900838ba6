`verilator_config
// ============================================================================
// coverage.vlt : Verilator configuration of the coverage models
// ============================================================================

// The testbenches, the reference model and the upset hooks are not design.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"

// Verilator's own std package is compiled in for the testbench's classes.
coverage_off -file "*/verilated_std.sv"
