# One 533 MHz clock, times in picoseconds
create_clock -name clk -period 1875 [get_ports clk]

# Ports are registered on both sides, so each side gets a share of the cycle
set_input_delay -max 400 -clock clk [all_inputs]
set_input_delay -min 50 -clock clk [all_inputs]
set_output_delay -max 400 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# The reset is released through a synchronizer and is not timed before placement
set_false_path -from [get_ports rst_n]
