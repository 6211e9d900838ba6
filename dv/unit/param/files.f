rtl/lul_pkg.sv
rtl/prim/lul_tmr_reg.sv
rtl/prim/lul_secded_enc.sv
rtl/prim/lul_secded_dec.sv
rtl/prim/lul_clock_gate.sv
rtl/prim/lul_crc16.sv
rtl/lul_param_store.sv
dv/unit/param/tb_param.sv
