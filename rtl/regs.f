rtl/regs/czf_regs_pkg.sv
rtl/regs/czf_validator.sv
rtl/regs/czf_stats.sv
rtl/regs/czf_switch.sv
rtl/regs/czf_profile.sv
rtl/regs/czf_regs.sv
