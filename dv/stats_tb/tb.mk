# Statistics unit testbench

STATS_TB_DIR := dv/stats_tb
STATS_TB_OUT = $(BUILD)/stats_tb
STATS_TB_RTL := rtl/czf_pkg.sv rtl/regs/czf_stats.sv $(STATS_TB_DIR)/stats.vlt

.PHONY: test-stats
test-stats:
	@mkdir -p $(STATS_TB_OUT)
	$(VERILATOR_TB) --prefix Vstats_tb --top-module czf_stats -Mdir $(STATS_TB_OUT) -o Vstats_tb \
		$(STATS_TB_RTL) $(call cover_args,stats) $(abspath $(STATS_TB_DIR)/stats_tb.cc) > $(STATS_TB_OUT)/build.log 2>&1 \
		|| (tail -n 40 $(STATS_TB_OUT)/build.log; exit 1)
	$(STATS_TB_OUT)/Vstats_tb +verilator+rand+reset+2
