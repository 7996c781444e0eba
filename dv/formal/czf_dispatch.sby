[tasks]
owner
blocks
cover

[options]
owner: mode prove
owner: depth 3
blocks: mode prove
blocks: depth 2
cover: mode cover
cover: depth 24

[engines]
owner: smtbmc yices
blocks: smtbmc bitwuzla
cover: smtbmc yices

[script]
owner: read_slang --no-implicit-memories -D CZF_LAYOUT -G CHECK_BLOCKS=0 --top czf_dispatch_formal czf_pkg.sv czf_rx_funnel.sv czf_dispatch.sv czf_dispatch_formal.sv
blocks: read_slang --no-implicit-memories -D CZF_LAYOUT -G CHECK_OWNER=0 --top czf_dispatch_formal czf_pkg.sv czf_rx_funnel.sv czf_dispatch.sv czf_dispatch_formal.sv
cover: read_slang --no-implicit-memories -D CZF_LAYOUT -G CHECK_BLOCKS=0 --top czf_dispatch_formal czf_pkg.sv czf_rx_funnel.sv czf_dispatch.sv czf_dispatch_formal.sv
prep -top czf_dispatch_formal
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
czf_dispatch_formal.sv dv/formal/czf_dispatch_formal.sv
