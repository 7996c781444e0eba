# Layout constraints, times in picoseconds
create_clock -name clk -period 1875 [get_ports clk]

# Count the port delays from the clock pin of the unit's first flop in name order.
# The registers on the other side of a port sit behind a clock tree like this unit's,
# and a sink of the unit's own tree gives every corner its own insertion delay after
# clock tree synthesis and the ideal clock before it. The flow writes this pin into its
# SDC at each step, and any flop of the tree is within its skew of the others. A unit
# without flops counts from the clock port.
set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { $reference eq "" || [string compare [get_full_name $pin] [get_full_name $reference]] < 0 } {
    set reference $pin
  }
}
set options [list -clock clk]
if { $reference ne "" } {
  lappend options -reference_pin $reference
}

# Share the cycle with the registers on the other side of each port
set inputs [all_inputs -no_clocks]
set_input_delay -max 400 {*}$options $inputs
set_input_delay -min 50 {*}$options $inputs
set_output_delay -max 400 {*}$options [all_outputs]
set_output_delay -min 50 {*}$options [all_outputs]
