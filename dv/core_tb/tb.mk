# Decoder core testbench

CORE_TB_DIR := dv/core_tb
CORE_TB_BUILD := $(BUILD)/core_tb
CORE_TB_TOP := czf_core_harness
CORE_TB_MODEL_SOURCES = $(MODEL_SRCS)
CORE_TB_SOURCES = $(wildcard $(CORE_TB_DIR)/*.cc) $(CORE_TB_MODEL_SOURCES)
CORE_TB_VERILATOR_FLAGS = --cc --exe --build -j $(JOBS) --top-module $(CORE_TB_TOP) \
	--assert --x-assign unique --x-initial unique -Wno-fatal \
	--output-split 4000 --output-split-cfuncs 4000 \
	-CFLAGS "-std=c++17 -I$(abspath dv/model) -I$(abspath $(CORE_TB_DIR))" \
	-MAKEFLAGS "$(OPT_TB)"

# Simulation twins of the formal properties
CORE_TB_PROPS := dv/formal/czf_core_ctrl_props.sv dv/formal/czf_core_dp_props.sv
CORE_TB_RUN_FLAGS := +verilator+rand+reset+2 $(if $(filter 1,$(LONG)),--long)

.PHONY: test-core
test-core:
	@mkdir -p $(CORE_TB_BUILD)
	verilator $(CORE_TB_VERILATOR_FLAGS) -Mdir $(CORE_TB_BUILD) -o Vcore_tb \
		-f rtl/common.f -f rtl/core.f $(CORE_TB_DIR)/czf_core_harness.sv $(CORE_TB_PROPS) $(call cover_args,core) \
		$(abspath $(CORE_TB_SOURCES)) > $(CORE_TB_BUILD)/build.log 2>&1 \
		|| (tail -n 40 $(CORE_TB_BUILD)/build.log; exit 1)
	$(CORE_TB_BUILD)/Vcore_tb $(CORE_TB_RUN_FLAGS)
