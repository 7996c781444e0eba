rtl/czf_pkg.sv
rtl/czf_default_code_pkg.sv
rtl/common/czf_ram_1r1w.sv
rtl/common/czf_fifo.sv
rtl/common/czf_reset_sync.sv
