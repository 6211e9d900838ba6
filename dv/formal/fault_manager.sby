[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS lul_clock_gate_open.sv lul_pkg.sv lul_tmr_reg_single.sv lul_fault_manager.sv lul_fault_manager_formal.sv --top lul_fault_manager_formal
prep -top lul_fault_manager_formal

[files]
dv/formal/lul_clock_gate_open.sv
rtl/lul_pkg.sv
dv/formal/lul_tmr_reg_single.sv
rtl/lul_fault_manager.sv
dv/formal/lul_fault_manager_formal.sv
