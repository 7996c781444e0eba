[tasks]
release
packets
progress
steps
drain
cover

[options]
release: mode prove
release: depth 3
packets: mode prove
packets: depth 3
progress: mode bmc
progress: depth 20
steps: mode bmc
steps: depth 8
drain: mode bmc
drain: depth 10
cover: mode cover
cover: depth 20

[engines]
release: smtbmc boolector
packets: smtbmc boolector
progress: abc bmc3
steps: abc bmc3
drain: abc bmc3
cover: smtbmc yices

[script]
release: read_slang --no-implicit-memories -D CZF_LAYOUT -G CHECK_PACKETS=0 --top czf_output_formal czf_pkg.sv czf_fifo.sv czf_output.sv czf_output_formal.sv
packets: read_slang --no-implicit-memories -D CZF_LAYOUT -G CHECK_RELEASE=0 --top czf_output_formal czf_pkg.sv czf_fifo.sv czf_output.sv czf_output_formal.sv
progress: read_slang --no-implicit-memories -D CZF_LAYOUT -G CHECK_PROGRESS=1 -G CHECK_GAP=0 --top czf_output_formal czf_pkg.sv czf_fifo.sv czf_output.sv czf_output_formal.sv
steps: read_slang --no-implicit-memories -D CZF_LAYOUT -G CHECK_PROGRESS=1 -G CHECK_WAIT=0 -G CHECK_GAP=0 -G CHECK_STEPS=1 --top czf_output_formal czf_pkg.sv czf_fifo.sv czf_output.sv czf_output_formal.sv
drain: read_slang --no-implicit-memories -D CZF_LAYOUT -G CHECK_PROGRESS=1 -G CHECK_WAIT=0 --top czf_output_formal czf_pkg.sv czf_fifo.sv czf_output.sv czf_output_formal.sv
cover: read_slang --no-implicit-memories -D CZF_LAYOUT -G CHECK_PACKETS=0 --top czf_output_formal czf_pkg.sv czf_fifo.sv czf_output.sv czf_output_formal.sv
prep -top czf_output_formal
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
czf_output_formal.sv dv/formal/czf_output_formal.sv
