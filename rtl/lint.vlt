`verilator_config
// Shared constants of the package are not all used by every unit or build.
lint_off -rule UNUSEDPARAM -file "*/lul_pkg.sv"
