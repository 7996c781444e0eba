# Receive framer testbench

FRAMER_TB_DIR := dv/framer_tb
FRAMER_TB_BUILD := $(BUILD)/framer_tb
FRAMER_TB_TOP := czf_framer_harness
FRAMER_TB_RTL := rtl/czf_pkg.sv rtl/common/czf_fifo.sv $(shell cat rtl/rx.f) $(FRAMER_TB_DIR)/czf_framer_harness.sv
FRAMER_TB_SOURCES := $(FRAMER_TB_DIR)/framer_tb.cc $(MODEL_SRCS)
FRAMER_TB_BIN := $(FRAMER_TB_BUILD)/Vframer_tb
FRAMER_TB_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7

$(FRAMER_TB_BIN): $(FRAMER_TB_RTL) $(FRAMER_TB_SOURCES) $(FRAMER_TB_DIR)/framer_bench.h $(MODEL_HDRS) rtl/rx.f
	@mkdir -p $(FRAMER_TB_BUILD)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --top-module $(FRAMER_TB_TOP) --assert \
		--x-assign unique --x-initial unique -Wno-fatal \
		-CFLAGS "-std=c++17 -I$(abspath $(MODEL_DIR))" -MAKEFLAGS "$(OPT_TB)" \
		-Mdir $(FRAMER_TB_BUILD) -o Vframer_tb $(FRAMER_TB_RTL) $(call cover_args,framer) $(abspath $(FRAMER_TB_SOURCES)) \
		> $(FRAMER_TB_BUILD)/build.log 2>&1 || (tail -n 40 $(FRAMER_TB_BUILD)/build.log; exit 1)

.PHONY: test-framer
test-framer: $(FRAMER_TB_BIN)
	$(FRAMER_TB_BIN) $(FRAMER_TB_RUN_FLAGS)
