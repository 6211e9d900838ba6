[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS lul_clock_gate_open.sv lul_pkg.sv lul_tmr_reg_single.sv lul_ram_1r1w.sv lul_candidate_queue.sv lul_candidate_queue_formal.sv --top lul_candidate_queue_formal
prep -top lul_candidate_queue_formal

[files]
dv/formal/lul_clock_gate_open.sv
rtl/lul_pkg.sv
dv/formal/lul_tmr_reg_single.sv
rtl/prim/lul_ram_1r1w.sv
rtl/lul_candidate_queue.sv
dv/formal/lul_candidate_queue_formal.sv
