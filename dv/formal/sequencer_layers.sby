[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS lul_clock_gate_open.sv lul_pkg.sv lul_sequencer_bound_pkg.sv lul_tmr_reg_single.sv lul_sequencer_slot.sv lul_sequencer.sv lul_sequencer_formal.sv -G Part=1 -G Lone=1 --top lul_sequencer_formal
prep -top lul_sequencer_formal
flatten
opt -fast

[files]
dv/formal/lul_clock_gate_open.sv
rtl/lul_pkg.sv
dv/formal/lul_sequencer_bound_pkg.sv
dv/formal/lul_tmr_reg_single.sv
rtl/lul_sequencer_slot.sv
rtl/lul_sequencer.sv
dv/formal/lul_sequencer_formal.sv
