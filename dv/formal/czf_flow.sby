[tasks]
tokens
latency
cover

[options]
tokens: mode bmc
tokens: depth 16
latency: mode bmc
latency: depth 24
cover: mode cover
cover: depth 16

[engines]
tokens: abc bmc3
latency: abc bmc3
cover: smtbmc yices

[script]
tokens: read_slang --no-implicit-memories -D CZF_LAYOUT --top czf_flow_formal czf_pkg.sv czf_fifo.sv czf_output.sv czf_flow_formal.sv
latency: read_slang --no-implicit-memories -D CZF_LAYOUT -G CHECK_TOKENS=0 -G CHECK_LATENCY=1 --top czf_flow_formal czf_pkg.sv czf_fifo.sv czf_output.sv czf_flow_formal.sv
cover: read_slang --no-implicit-memories -D CZF_LAYOUT --top czf_flow_formal czf_pkg.sv czf_fifo.sv czf_output.sv czf_flow_formal.sv
prep -top czf_flow_formal
flatten
techmap
opt -fast
select -set coi t:$check %ci*
delete t:* @coi %n %i
opt_clean -purge

[files]
czf_pkg.sv rtl/czf_pkg.sv
czf_fifo.sv rtl/common/czf_fifo.sv
czf_output.sv rtl/out/czf_output.sv
czf_flow_formal.sv dv/formal/czf_flow_formal.sv
