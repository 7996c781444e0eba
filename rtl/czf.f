-f rtl/common.f
-f rtl/core.f
-f rtl/tx.f
-f rtl/rx.f
-f rtl/out.f
-f rtl/regs.f
rtl/czf_top.sv
