rtl/lul_pkg.sv
rtl/prim/lul_clock_gate.sv
rtl/prim/lul_tmr_reg.sv
rtl/lul_sequencer_slot.sv
rtl/lul_sequencer.sv
rtl/lul_fault_manager.sv
dv/formal/lul_fault_manager_sva.sv
dv/formal/lul_sequencer_bound_pkg.sv
dv/formal/lul_sequencer_sva.sv
dv/unit/engine/tb_engine.sv
