`verilator_config
// Shared constants of the package are not all used by every unit or build.
lint_off -rule UNUSEDPARAM -file "*/lul_pkg.sv"
// The per-layer reset is read in the disable clause of the assertions only,
// and Verilator reports that at the port rather than at the waived block.
lint_off -rule SYNCASYNCNET -file "*/lul_ingest_layer.sv" -lines 10
// Each parameter bank is written by its own block on its own gated clock.
lint_off -rule MULTIDRIVEN -file "*/lul_param_store.sv" -match "*bank_q*"
// Each TMR copy is written by its own block on its own gated clock.
lint_off -rule MULTIDRIVEN -file "*/lul_tmr_reg.sv" -match "*copy_q*"
// Each output queue entry is written by its own block on its own gated clock.
lint_off -rule MULTIDRIVEN -file "*/lul_output.sv" -match "*storage_q*"
// Each result buffer and each slot's flags are written on their own gated clock.
lint_off -rule MULTIDRIVEN -file "*/lul_fault_manager.sv" -match "*step_q*"
lint_off -rule MULTIDRIVEN -file "*/lul_fault_manager.sv" -match "*head_q*"
lint_off -rule MULTIDRIVEN -file "*/lul_fault_manager.sv" -match "*written_q*"
lint_off -rule MULTIDRIVEN -file "*/lul_fault_manager.sv" -match "*param_error_q*"
