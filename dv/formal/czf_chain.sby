[tasks]
order
cover

[options]
order: mode bmc
order: depth 18
cover: mode cover
cover: depth 24

[engines]
order: abc bmc3
cover: smtbmc yices

[script]
order: read_slang --no-implicit-memories -D CZF_LAYOUT -G RUN_STEP=256 --top czf_chain_formal czf_pkg.sv czf_rx_funnel.sv czf_dispatch.sv czf_fifo.sv czf_output.sv czf_chain_formal.sv
cover: read_slang --no-implicit-memories -D CZF_LAYOUT --top czf_chain_formal czf_pkg.sv czf_rx_funnel.sv czf_dispatch.sv czf_fifo.sv czf_output.sv czf_chain_formal.sv
prep -top czf_chain_formal
flatten
techmap
opt -fast
select -set coi t:$check %ci*
delete t:* @coi %n %i
opt_clean -purge

[files]
czf_pkg.sv rtl/czf_pkg.sv
czf_rx_funnel.sv rtl/rx/czf_rx_funnel.sv
czf_dispatch.sv rtl/rx/czf_dispatch.sv
czf_fifo.sv rtl/common/czf_fifo.sv
czf_output.sv rtl/out/czf_output.sv
czf_chain_formal.sv dv/formal/czf_chain_formal.sv
