[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS lul_clock_gate_open.sv lul_tmr_reg.sv lul_tmr_reg_formal.sv --top lul_tmr_reg_formal
prep -top lul_tmr_reg_formal
flatten
abstract -state -enable upset_0 -rtlilslice 0:3 w:u_dut.copy_q
abstract -state -enable upset_1 -rtlilslice 4:7 w:u_dut.copy_q
abstract -state -enable upset_2 -rtlilslice 8:11 w:u_dut.copy_q

[files]
dv/formal/lul_clock_gate_open.sv
rtl/prim/lul_tmr_reg.sv
dv/formal/lul_tmr_reg_formal.sv
