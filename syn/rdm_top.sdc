# CLOCK
create_clock -name clk -period 16.276 [get_ports clk]
set_clock_uncertainty -setup 0.40 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# INPUTS
# Every input, reset included, comes from a register on clk in the neighbouring block.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 6.50 $data_inputs
set_input_delay -clock clk -min 0.80 $data_inputs
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

# OUTPUTS
# The min delay asks for 0.3 ns of hold at the receiving register.
set_output_delay -clock clk -max 6.50 [all_outputs]
set_output_delay -clock clk -min -0.30 [all_outputs]
set_load 0.010 [all_outputs]

# RESET
# Until placement the reset is one unbuffered net to every register, so it is taken out of timing
# here and only the data pins are timed. The layout times it again from the clock tree on
# (reset_timing.tcl).
set_false_path -from [get_ports rst_n]
