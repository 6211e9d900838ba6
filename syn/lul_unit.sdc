# ============================================================================
# lul_unit.sdc : constraints of one engine unit synthesized alone
# ============================================================================

set clock_period 12.5

create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 0.30 [get_clocks clk_i]
set_clock_uncertainty -hold  0.10 [get_clocks clk_i]

# The parameter rows arrive after their decoder and leave the unit half the
# period. The other inputs come from registers of the neighbours, the newest h
# through the slot multiplexer of the result buffer.
set late_inputs  [get_ports {fetch_i*}]
set early_inputs [get_ports {rst_ni refresh_i issue_i* x_i* h_committed_i* h_latest_i*}]
set_input_delay  -clock clk_i -max 6.25 $late_inputs
set_input_delay  -clock clk_i -max 1.50 $early_inputs
set_input_delay  -clock clk_i -min 0.50 [concat $late_inputs $early_inputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [concat $late_inputs $early_inputs]
set_output_delay -clock clk_i -max 3.75 [all_outputs]
set_output_delay -clock clk_i -min -0.25 [all_outputs]
set_load 0.010 [all_outputs]
