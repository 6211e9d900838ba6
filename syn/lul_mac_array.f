rtl/lul_pkg.sv
rtl/prim/lul_clock_gate.sv
rtl/prim/lul_tmr_reg.sv
rtl/prim/lul_row_sum.sv
rtl/prim/lul_lane_multiplier.sv
rtl/lul_mac_array.sv
