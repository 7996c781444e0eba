[tasks]
drain
contract
cover

[options]
drain: mode prove
drain: depth 4
contract: mode prove
contract: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
drain: read_slang --no-implicit-memories -D CZF_LAYOUT --top czf_switch_formal czf_pkg.sv czf_regs_pkg.sv czf_switch.sv czf_switch_formal.sv
contract: read_slang --no-implicit-memories -D CZF_LAYOUT -G HELD_CONTRACT=1 --top czf_switch_formal czf_pkg.sv czf_regs_pkg.sv czf_switch.sv czf_switch_formal.sv
cover: read_slang --no-implicit-memories -D CZF_LAYOUT --top czf_switch_formal czf_pkg.sv czf_regs_pkg.sv czf_switch.sv czf_switch_formal.sv
prep -top czf_switch_formal
flatten
techmap
opt -fast
select -set coi t:$check %ci*
delete t:* @coi %n %i
opt_clean -purge

[files]
czf_pkg.sv rtl/czf_pkg.sv
czf_regs_pkg.sv rtl/regs/czf_regs_pkg.sv
czf_switch.sv rtl/regs/czf_switch.sv
czf_switch_formal.sv dv/formal/czf_switch_formal.sv
