# Layout constraints, times in picoseconds
create_clock -name clk -period 1875 [get_ports clk]

# Share the cycle with the registers on the other side of each port
set inputs [all_inputs -no_clocks]
set_input_delay -max 400 -clock clk $inputs
set_input_delay -min 50 -clock clk $inputs
set_output_delay -max 400 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]
