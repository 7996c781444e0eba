# Layout constraints, times in picoseconds
create_clock -name clk -period 1875 [get_ports clk]

# Count the port delays from the registers on the other side of each port. In a chip
# they sit behind a clock tree like the one of these units, so the virtual clock gets
# the insertion delay that the flow's clock tree synthesis gives these units at WC
# (about 230 ps). Counted from the ideal clock, every input flop would need a chain of
# hold buffers and every output path would lose the insertion delay.
create_clock -name port_clk -period 1875
set_clock_latency -source 230 [get_clocks port_clk]

# Share the cycle with the registers on the other side of each port
set inputs [all_inputs -no_clocks]
set_input_delay -max 400 -clock port_clk $inputs
set_input_delay -min 50 -clock port_clk $inputs
set_output_delay -max 400 -clock port_clk [all_outputs]
set_output_delay -min 50 -clock port_clk [all_outputs]
