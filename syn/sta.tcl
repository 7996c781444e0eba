# Static timing of a synthesized unit at the slow corner
set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
foreach lib [split $::env(SYN_LIBS) " "] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/czf.sdc

# Report the worst path in full and the worst endpoints with their start points
report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1 > $out/timing.txt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 -format summary \
  -digits 1 > $out/paths.txt
report_worst_slack -max -digits 1 > $out/wns.txt
report_wns -digits 1 >> $out/wns.txt
report_tns -digits 1 >> $out/wns.txt
exit
