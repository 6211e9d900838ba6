rtl/lul_pkg.sv
rtl/prim/lul_fifo.sv
rtl/prim/lul_ram_1r1w.sv
rtl/prim/lul_clock_gate.sv
rtl/prim/lul_sync.sv
rtl/prim/lul_reset_sync.sv
rtl/prim/lul_tmr_reg.sv
rtl/prim/lul_row_csa.sv
rtl/prim/lul_row_sum.sv
rtl/prim/lul_booth_digits.sv
rtl/prim/lul_booth_rows.sv
rtl/prim/lul_secded_enc.sv
rtl/prim/lul_secded_dec.sv
rtl/prim/lul_crc16.sv
rtl/lul_ingest_layer.sv
rtl/lul_ingest.sv
rtl/lul_road_builder.sv
rtl/lul_candidate_queue.sv
rtl/lul_sequencer_slot.sv
rtl/lul_sequencer.sv
rtl/lul_mac_array.sv
rtl/lul_activation.sv
rtl/lul_fault_manager.sv
rtl/lul_param_store.sv
rtl/lul_output.sv
rtl/lul_regfile.sv
rtl/lul_i2c_target.sv
rtl/lul_top.sv
