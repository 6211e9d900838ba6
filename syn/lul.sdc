# ============================================================================
# lul.sdc : timing constraints of the engine at 80 MHz
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clock_period 12.5

create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 0.30 [get_clocks clk_i]
set_clock_uncertainty -hold  0.10 [get_clocks clk_i]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

set input_max   3.75
set input_min   0.50
set output_max  3.75
# A negative minimum asks the outputs to hold 0.25 ns past the edge, the hold
# time assumed for the receiving flops.
set output_min -0.25

set data_inputs [get_ports {
  bunch_reset_i
  layer_valid_i
  layer_hit_i
  decision_ready_i
  scl_i
  sda_i
  i2c_address_sel_i
}]

set data_outputs [get_ports {
  decision_valid_o
  decision_o
  sda_oe_o
  alarm_o
}]

# rst_ni feeds only the three release chains of the reset synchronizer, so its
# delays time their recovery and removal and nothing else.
set reset_input [get_ports rst_ni]

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# SCL and SDA enter a two-flop synchronizer. They keep the common budget so
# that the wire to the first flop stays short.
set_input_delay -clock clk_i -max $input_max $data_inputs
set_input_delay -clock clk_i -min $input_min $data_inputs
set_input_delay -clock clk_i -max $input_max $reset_input
set_input_delay -clock clk_i -min $input_min $reset_input

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

set_output_delay -clock clk_i -max $output_max $data_outputs
set_output_delay -clock clk_i -min $output_min $data_outputs

set_load 0.010 $data_outputs
