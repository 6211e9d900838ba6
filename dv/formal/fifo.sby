[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS lul_clock_gate_open.sv lul_fifo.sv lul_track_pair.sv lul_fifo_formal.sv --top lul_fifo_formal
prep -top lul_fifo_formal

[files]
dv/formal/lul_clock_gate_open.sv
rtl/prim/lul_fifo.sv
dv/formal/lul_track_pair.sv
dv/formal/lul_fifo_formal.sv
