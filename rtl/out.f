rtl/out/czf_output.sv
