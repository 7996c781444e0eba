# Decoder core testbench

CORE_TB_DIR := dv/core_tb
CORE_TB_BUILD := $(BUILD)/core_tb
CORE_TB_TOP := czf_core_harness
CORE_TB_MODEL_SOURCES = $(MODEL_SRCS)
CORE_TB_SOURCES = $(wildcard $(CORE_TB_DIR)/*.cc) $(CORE_TB_MODEL_SOURCES)
CORE_TB_CFLAGS = -std=c++17 -I$(abspath dv/model) -I$(abspath $(CORE_TB_DIR))
CORE_TB_VERILATOR_FLAGS = --cc --exe --build -j $(JOBS) \
	--assert --x-assign unique --x-initial unique -Wno-fatal \
	--output-split 4000 --output-split-cfuncs 4000 \
	-MAKEFLAGS "$(OPT_TB)"

# Simulation twins of the formal properties
CORE_TB_PROPS := dv/formal/czf_core_ctrl_props.sv dv/formal/czf_core_dp_props.sv
CORE_TB_RUN_FLAGS := +verilator+rand+reset+2 $(if $(filter 1,$(LONG)),--long)

.PHONY: test-core
test-core:
	@mkdir -p $(CORE_TB_BUILD)
	verilator $(CORE_TB_VERILATOR_FLAGS) --top-module $(CORE_TB_TOP) -CFLAGS "$(CORE_TB_CFLAGS)" \
		-Mdir $(CORE_TB_BUILD) -o Vcore_tb \
		-f rtl/common.f -f rtl/core.f $(CORE_TB_DIR)/czf_core_harness.sv $(CORE_TB_PROPS) $(call cover_args,core) \
		$(abspath $(CORE_TB_SOURCES)) > $(CORE_TB_BUILD)/build.log 2>&1 \
		|| (tail -n 40 $(CORE_TB_BUILD)/build.log; exit 1)
	$(CORE_TB_BUILD)/Vcore_tb $(CORE_TB_RUN_FLAGS)

# Reduced core, the layout top of make pnr-czf_core_reduced in the package widths of the
# layout configuration. Its sizes must match the configuration in syn/pnr/czf_reduced_pkg.sv.
CORE_REDUCED_TB_BUILD := $(BUILD)/core_reduced_tb
CORE_REDUCED_TB_SIZE := -DCORE_TB_REDUCED -DCORE_TB_LANES=2 -DCORE_TB_Z_MAX=16 -DCORE_TB_NB_MAX=8 \
	-DCORE_TB_MB_MAX=4 -DCORE_TB_Z_WIDTH=7 -DCORE_TB_SHIFT_WIDTH=6

.PHONY: test-core-reduced
test-core-reduced:
	@mkdir -p $(CORE_REDUCED_TB_BUILD)
	@echo "test-core-reduced: building czf_core_reduced with the core testbench"
	verilator $(CORE_TB_VERILATOR_FLAGS) +define+CZF_LAYOUT --top-module czf_core_reduced \
		--prefix V$(CORE_TB_TOP) -CFLAGS "$(CORE_TB_CFLAGS) $(CORE_REDUCED_TB_SIZE)" \
		-Mdir $(CORE_REDUCED_TB_BUILD) -o Vcore_reduced_tb \
		-f rtl/common.f -f rtl/core.f syn/pnr/czf_reduced_pkg.sv syn/pnr/czf_core_reduced.sv $(CORE_TB_PROPS) $(call cover_args,core) \
		$(abspath $(CORE_TB_SOURCES)) > $(CORE_REDUCED_TB_BUILD)/build.log 2>&1 \
		|| (tail -n 40 $(CORE_REDUCED_TB_BUILD)/build.log; exit 1)
	$(CORE_REDUCED_TB_BUILD)/Vcore_reduced_tb $(CORE_TB_RUN_FLAGS)
