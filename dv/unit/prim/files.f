rtl/lul_pkg.sv
rtl/prim/lul_fifo.sv
rtl/prim/lul_ram_1r1w.sv
rtl/prim/lul_clock_gate.sv
rtl/prim/lul_sync.sv
rtl/prim/lul_reset_sync.sv
rtl/prim/lul_tmr_reg.sv
rtl/prim/lul_secded_enc.sv
rtl/prim/lul_secded_dec.sv
rtl/prim/lul_crc16.sv
rtl/lul_output.sv
dv/formal/lul_tmr_reg_sva.sv
dv/formal/lul_fifo_sva.sv
dv/unit/prim/tb_prim.sv
