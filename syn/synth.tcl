# Synthesis of one unit to ASAP7 standard cells
yosys -import

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# Expand a file list, with the RAM wrapper swapped for the stand-in when asked
proc expand_list {path swap} {
  set files {}
  set handle [open $path]
  set lines [split [read $handle] "\n"]
  close $handle
  set nested 0
  foreach line $lines {
    set line [string trim $line]
    if {$line eq ""} continue
    if {$nested} {
      lappend files {*}[expand_list $line $swap]
      set nested 0
    } elseif {$line eq "-f"} {
      set nested 1
    } elseif {$swap && $line eq "rtl/common/czf_ram_1r1w.sv"} {
      lappend files syn/czf_ram_1r1w_macro.sv
    } else {
      lappend files $line
    }
  }
  return $files
}

set top [env_or SYN_TOP ""]
set out [env_or SYN_OUT ""]
set libs [split [env_or SYN_LIBS ""] " "]
set ram [env_or SYN_RAM flops]
set filelists [env_or SYN_FILELISTS rtl/czf.f]
puts "synth: $top into $out, RAM wrapper as $ram"

# Pick the configuration
set options {-D SYNTHESIS --unroll-limit 1000000}
if {[env_or SYN_LAYOUT 0] eq "1"} {
  lappend options -D CZF_LAYOUT
}
if {[env_or SYN_CFG ""] ne ""} {
  lappend options -G "CFG='{$::env(SYN_CFG)}"
}
foreach parameter [env_or SYN_PARAMS ""] {
  lappend options -G $parameter
}

# Gather the sources
set files {}
foreach filelist $filelists {
  lappend files {*}[expand_list $filelist [expr {$ram eq "macro"}]]
}

# Read and flatten
set blackboxes [env_or SYN_BLACKBOX ""]
foreach module $blackboxes {
  lappend options --blackboxed-module $module
}
read_slang {*}$options --top $top {*}$files
hierarchy -check -top $top

# Cut out a part timed in its own run. Its pins become ports of the unit, with
# the same port delays as every other port, and its clock pin is dropped.
foreach module $blackboxes {
  expose -evert $top/t:$module
  delete -port $top/w:*.clk
}
hierarchy -top $top

# Run the coarse and fine steps of synth without its check pass, which takes tens of
# minutes on the wide row loops, and without its generic abc, which the mapped abc repeats
yosys proc
flatten
opt_expr
opt_clean
opt -nodffe -nosdff
fsm
opt
wreduce
peepopt
opt_clean
alumacc
share
opt
memory -nomap
opt_clean
opt -fast -full
memory_map
opt -full
techmap
opt -fast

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
