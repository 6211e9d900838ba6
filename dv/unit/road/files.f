rtl/lul_pkg.sv
rtl/prim/lul_ram_1r1w.sv
rtl/prim/lul_tmr_reg.sv
rtl/prim/lul_clock_gate.sv
rtl/prim/lul_secded_enc.sv
rtl/prim/lul_secded_dec.sv
rtl/lul_road_builder.sv
rtl/lul_candidate_queue.sv
dv/formal/lul_candidate_queue_sva.sv
dv/unit/road/tb_road.sv
