# Worst path from each register group of a synthesized unit
set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
foreach lib [split $::env(SYN_LIBS) " "] {
  read_liberty $lib
}
read_verilog $out/netlist_buffered.v
link_design $top
read_sdc syn/czf.sdc

# Report each group by the nets its flops drive, or by its input ports. A group whose
# names are gone from the netlist is an error, not an empty line.
# Match port names here, because get_ports fails on a bus pattern that names no port
set port_names {}
foreach port [get_ports *] {
  lappend port_names [get_full_name $port]
}

set handle [open $out/stages.txt w]
close [open $out/stages_paths.txt w]
foreach group [split $::env(SYN_STAGES) " "] {
  lassign [split $group :] label pattern
  set pattern [string map {# " "} $pattern]
  puts "stages: $label"
  set ports {}
  foreach item $pattern {
    foreach name $port_names {
      if {[string match $item $name]} {
        lappend ports [get_ports $name]
      }
    }
  }
  if {[llength $ports] > 0} {
    if {[get_property [lindex $ports 0] direction] eq "output"} {
      set paths [find_timing_paths -path_delay max -to $ports -group_path_count 1]
    } else {
      set paths [find_timing_paths -path_delay max -from $ports -group_path_count 1]
    }
  } else {
    # A group named into_... asks for the paths into the flops that drive the nets
    set into [string match into_* $label]
    set nets [get_nets -quiet $pattern]
    if {[llength $nets] == 0} {
      close $handle
      puts "stages: no net or port matches $label"
      exit 1
    }
    if {$into} {
      set drivers [get_pins -quiet -of_objects $nets -filter "direction == output"]
      set flops [get_cells -quiet -of_objects $drivers]
      set paths [find_timing_paths -path_delay max -to $flops -group_path_count 1]
    } else {
      set paths [find_timing_paths -path_delay max -through $nets -group_path_count 1]
    }
  }
  if {[llength $paths] == 0} {
    close $handle
    puts "stages: no timed path for $label"
    exit 1
  }
  set path [lindex $paths 0]
  puts $handle [format "%-16s %9.1f ps  %s -> %s" $label [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  report_checks -path_delay max -from [get_property $path startpoint] \
    -to [get_property $path endpoint] -fields {fanout} -digits 1 >> $out/stages_paths.txt
}
close $handle
exit
