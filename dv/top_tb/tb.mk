# Top-level testbench

TOP_TB_DIR := dv/top_tb
TOP_TB_SRCS := $(TOP_TB_DIR)/bench.cc $(TOP_TB_DIR)/main.cc $(TOP_TB_DIR)/tests_regs.cc $(TOP_TB_DIR)/tests_traffic.cc $(TOP_TB_DIR)/tests_modes.cc
TOP_TB_HDRS := $(TOP_TB_DIR)/bench.h $(TOP_TB_DIR)/tests.h
TOP_TB_RTL = $(shell find rtl -name '*.sv' -o -name '*.f' -o -name '*.svh')
TOP_TB_ARGS := +verilator+rand+reset+2

# TOP_CORES=1 builds the one-core wrapper for early end-to-end runs
TOP_CORES ?= 6
ifeq ($(TOP_CORES),1)
TOP_TB_TOP := czf_top_one_core
TOP_TB_WRAPPER := $(TOP_TB_DIR)/czf_top_one_core.sv
TOP_TB_OUT := $(BUILD)/top_tb/one_core
else
TOP_TB_TOP := czf_top
TOP_TB_WRAPPER :=
TOP_TB_OUT := $(BUILD)/top_tb/full
endif
TOP_TB_BIN := $(TOP_TB_OUT)/Vtop

$(TOP_TB_BIN): $(TOP_TB_SRCS) $(TOP_TB_HDRS) $(TOP_TB_RTL) $(TOP_TB_WRAPPER) $(MODEL_LIB)
	@mkdir -p $(TOP_TB_OUT)
	$(VERILATOR_TB) --prefix Vtop --top-module $(TOP_TB_TOP) -Mdir $(TOP_TB_OUT) \
	  -f rtl/czf.f $(TOP_TB_WRAPPER) \
	  -CFLAGS "-I$(abspath $(TOP_TB_DIR)) -I$(abspath $(MODEL_DIR))" \
	  $(abspath $(TOP_TB_SRCS)) $(abspath $(MODEL_LIB)) -o Vtop

.PHONY: test-top test-top-long
test-top: $(TOP_TB_BIN)
	$(TOP_TB_BIN) $(TOP_TB_ARGS)

test-top-long: $(TOP_TB_BIN)
	$(TOP_TB_BIN) $(TOP_TB_ARGS) --long
