# Synthesis of one unit to ASAP7 standard cells
yosys -import

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set libs [split $::env(SYN_LIBS) " "]
set defines {-D SYNTHESIS}
if {[info exists ::env(SYN_LAYOUT)] && $::env(SYN_LAYOUT) eq "1"} {
  lappend defines -D CZF_LAYOUT
}

# Read and flatten
set filelist rtl/czf.f
if {[info exists ::env(SYN_FILELIST)]} {
  set filelist $::env(SYN_FILELIST)
}
read_slang --unroll-limit 1000000 {*}$defines -f $filelist --top $top
hierarchy -check -top $top
synth -top $top -flatten

# Map flops and logic to the slow-corner library
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}
dfflibmap {*}$liberty_args
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script -D 1875 {*}$liberty_args
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

tee -o $out/cells.txt stat {*}$liberty_args
write_verilog -noattr -noexpr $out/netlist.v
