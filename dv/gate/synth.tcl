# Gate-level netlist in Yosys primitives
yosys -import

set top $::env(GATE_TOP)
set out $::env(GATE_OUT)
set filelist $::env(GATE_FILELIST)
set blackboxes [list czf_ram_1r1w {*}[expr {[info exists ::env(GATE_BLACKBOX)] ? $::env(GATE_BLACKBOX) : ""}]]
puts "gate: synthesizing $top from $filelist into $out, black boxes: $blackboxes"

# Read the layout configuration with hierarchy kept and the RAM wrapper as a black box.
# The wrapper stands for a RAM macro, so its behavioural model is simulated with the netlist.
set options {}
foreach module $blackboxes {
  lappend options --blackboxed-module $module
}
read_slang -D CZF_LAYOUT --unroll-limit 1000000 --keep-hierarchy {*}$options -f $filelist --top $top
tee -o $out/modules.txt ls

# Leave out the hierarchy pass. The frontend declares the black box once, with the
# ports of the first wrapper shape, and the pass would cut every other instance to it.

# Run a short coarse flow. The full synth script takes hours on the encoder and
# the receive framer, and a simulation netlist needs no area optimization.
yosys proc
opt_expr
opt_clean
wreduce
alumacc
memory
opt -fast

# Map the logic to gates and keep the flops as word-level Yosys cells, so the
# netlist holds one process per register instead of one per bit
for {set pass 0} {$pass < 6} {incr pass} {
  techmap t:\$*dff* %n
}
opt_clean
abc -script {+strash;map}
opt_clean -purge

# Fail on any word-level cell left besides the flops
select -assert-none t:\$* t:\$_* t:\$*dff* %u %d

# Drop the wrapper's address width, a local parameter that a simulator refuses to override
setparam -unset ADDR_W t:czf_ram_1r1w

tee -o $out/cells.txt stat
write_verilog -noattr $out/netlist.v
puts "gate: wrote $out/netlist.v"
