rtl/lul_pkg.sv
rtl/prim/lul_clock_gate.sv
rtl/prim/lul_tmr_reg.sv
rtl/prim/lul_row_csa.sv
rtl/prim/lul_row_sum.sv
rtl/prim/lul_booth_digits.sv
rtl/prim/lul_booth_rows.sv
rtl/lul_mac_array.sv
rtl/lul_activation.sv
dv/unit/datapath/tb_datapath.sv
