`verilator_config
// ============================================================================
// coverage.vlt : Verilator configuration of the coverage models
// ============================================================================
// The testbenches, the reference model and the upset hooks are not counted,
// so the figures of verilator_coverage are those of rtl/. The assertion
// sections of rtl/ carry their own coverage_off pragmas.

coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
