# Static timing of a synthesized unit at the slow corner
set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
foreach lib [split $::env(SYN_LIBS) " "] {
  read_liberty $lib
}
read_verilog $out/netlist_buffered.v
link_design $top
read_sdc syn/czf.sdc

# Report the worst path, the worst path between flops and the worst endpoints
report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1 > $out/timing.txt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 -format summary \
  -digits 1 > $out/paths.txt
set flops [all_registers -clock_pins]
if {[llength $flops] > 0} {
  report_checks -path_delay max -from $flops -to [all_registers -data_pins] \
    -group_path_count 1 -fields {fanout} -digits 1 > $out/timing_reg.txt
} else {
  set handle [open $out/timing_reg.txt w]
  puts $handle "No flops"
  close $handle
}

# Report the paths into and out of a part cut out of the unit, whose pins are ports
# named after its instance
set cut_inputs {}
set cut_outputs {}
foreach port [get_ports -quiet *.*] {
  if {[get_property $port direction] eq "output"} {
    lappend cut_outputs $port
  } else {
    lappend cut_inputs $port
  }
}
if {[llength $cut_outputs] > 0} {
  report_checks -path_delay max -to $cut_outputs -group_path_count 1 -digits 1 > $out/cut.txt
  report_checks -path_delay max -from $cut_inputs -group_path_count 1 -digits 1 >> $out/cut.txt
}

report_worst_slack -max -digits 1 > $out/wns.txt
report_wns -digits 1 >> $out/wns.txt
report_tns -digits 1 >> $out/wns.txt
exit
