[tasks]
scoreboard
cover

[options]
scoreboard: mode prove
scoreboard: depth 6
cover: mode cover
cover: depth 40

[engines]
scoreboard: smtbmc boolector
cover: smtbmc yices

[script]
scoreboard: read_slang --no-implicit-memories -D CZF_LAYOUT --top czf_core_ctrl_formal czf_pkg.sv czf_ram_1r1w.sv czf_qsn.sv czf_cnu.sv czf_core_ctrl.sv czf_core_dp.sv czf_core_ctrl_formal.sv
cover: read_slang --no-implicit-memories -D CZF_LAYOUT -G CHECK_READS=0 -G CHECK_DRAIN=0 -G CHECK_QUEUE=0 --top czf_core_ctrl_formal czf_pkg.sv czf_ram_1r1w.sv czf_qsn.sv czf_cnu.sv czf_core_ctrl.sv czf_core_dp.sv czf_core_ctrl_formal.sv
prep -top czf_core_ctrl_formal
flatten
techmap
opt -fast
select -set coi t:$check %ci*
delete t:* @coi %n %i
opt_clean -purge

[files]
czf_pkg.sv rtl/czf_pkg.sv
czf_ram_1r1w.sv rtl/common/czf_ram_1r1w.sv
czf_qsn.sv rtl/core/czf_qsn.sv
czf_cnu.sv rtl/core/czf_cnu.sv
czf_core_ctrl.sv rtl/core/czf_core_ctrl.sv
czf_core_dp.sv rtl/core/czf_core_dp.sv
czf_core_ctrl_formal.sv dv/formal/czf_core_ctrl_formal.sv
