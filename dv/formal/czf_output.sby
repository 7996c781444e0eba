[tasks]
release
packets
progress

[options]
mode prove

[engines]
abc pdr

[script]
release: read_slang -D CZF_LAYOUT -G CHECK_PACKETS=0 -G CHECK_PROGRESS=0 --top czf_output_formal czf_pkg.sv czf_fifo.sv czf_output.sv czf_output_formal.sv
packets: read_slang -D CZF_LAYOUT -G CHECK_RELEASE=0 -G CHECK_PROGRESS=0 --top czf_output_formal czf_pkg.sv czf_fifo.sv czf_output.sv czf_output_formal.sv
progress: read_slang -D CZF_LAYOUT -G CHECK_RELEASE=0 -G CHECK_PACKETS=0 --top czf_output_formal czf_pkg.sv czf_fifo.sv czf_output.sv czf_output_formal.sv
prep -top czf_output_formal

[files]
czf_pkg.sv rtl/czf_pkg.sv
czf_fifo.sv rtl/common/czf_fifo.sv
czf_output.sv rtl/out/czf_output.sv
czf_output_formal.sv dv/formal/czf_output_formal.sv
