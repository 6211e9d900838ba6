-f rtl/lul.f
-f dv/model/files.f
dv/tb/lul_tb_if.sv
dv/tb/lul_tb_pkg.sv
dv/tb/lul_tb_tests_pkg.sv
dv/tb/lul_tb_fault_tests_pkg.sv
dv/tb/lul_tb_control_tests_pkg.sv
dv/tb/lul_tb_review_tests_pkg.sv
dv/tb/lul_tb_upset_tests_pkg.sv
dv/tb/lul_tb_power_tests_pkg.sv
dv/tb/lul_regs_dpi.c
dv/tb/lul_tb_campaign_pkg.sv
dv/tb/lul_tb_cover_tests_pkg.sv
dv/tb/lul_tb_load_tests_pkg.sv
dv/upset/lul_upset_hook.sv
dv/tb/tb_faults.sv
dv/tb/lul_tb_cover.sv
dv/tb/tb_top.sv
