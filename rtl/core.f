rtl/core/czf_qsn.sv
rtl/core/czf_cnu.sv
rtl/core/czf_core_sched.sv
rtl/core/czf_core_ctrl.sv
rtl/core/czf_core_dp.sv
rtl/core/czf_core_check.sv
rtl/core/czf_core_unload.sv
rtl/core/czf_core.sv
