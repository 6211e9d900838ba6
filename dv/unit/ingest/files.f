rtl/lul_pkg.sv
rtl/prim/lul_fifo.sv
rtl/prim/lul_secded_enc.sv
rtl/prim/lul_secded_dec.sv
rtl/prim/lul_clock_gate.sv
rtl/prim/lul_tmr_reg.sv
rtl/lul_ingest_layer.sv
rtl/lul_ingest.sv
dv/formal/lul_ingest_layer_sva.sv
dv/unit/ingest/tb_ingest.sv
