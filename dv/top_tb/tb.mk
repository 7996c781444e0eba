# Top-level testbench

TOP_TB_DIR := dv/top_tb
TOP_TB_SRCS := $(TOP_TB_DIR)/bench.cc $(TOP_TB_DIR)/main.cc $(TOP_TB_DIR)/tests_regs.cc $(TOP_TB_DIR)/tests_traffic.cc $(TOP_TB_DIR)/tests_modes.cc \
  $(TOP_TB_DIR)/tests_cover.cc \
  $(TOP_TB_DIR)/tests_corner.cc $(TOP_TB_DIR)/tests_long.cc \
  $(TOP_TB_DIR)/tests_stress.cc $(TOP_TB_DIR)/tests_tx_stops.cc $(TOP_TB_DIR)/tests_probe.cc \
  $(TOP_TB_DIR)/tests_control.cc \
  $(TOP_TB_DIR)/tests_datapath.cc \
  $(TOP_TB_DIR)/tests_rx_hold.cc \
  $(TOP_TB_DIR)/tests_tx_boundary.cc \
  $(TOP_TB_DIR)/tests_tx_start.cc \
  $(TOP_TB_DIR)/tests_tx_resume.cc \
  $(TOP_TB_DIR)/tx_runs.cc
TOP_TB_HDRS := $(TOP_TB_DIR)/bench.h $(TOP_TB_DIR)/tests.h $(TOP_TB_DIR)/tx_runs.h
TOP_TB_RTL = $(shell find rtl -name '*.sv' -o -name '*.f' -o -name '*.svh')

# Simulation twins of the formal properties, bound into both top builds
TOP_TB_PROPS := dv/formal/czf_dispatch_props.sv dv/formal/czf_output_props.sv \
  dv/formal/czf_core_ctrl_props.sv dv/formal/czf_core_dp_props.sv dv/formal/czf_switch_props.sv \
  dv/formal/czf_flow_props.sv
TOP_TB_ARGS := +verilator+rand+reset+2

# Optimize the generated C++ less than Verilator's default to shorten the build.
# The checks stay as in the unit testbenches (assertions on, X as random values).
# Verilator exits before the C++ compile, so its memory is free for the compilers.
TOP_TB_OPT_FAST ?= -O1
TOP_TB_OPT_SLOW ?= -O0
TOP_TB_VERILATE = $(VERILATOR) --cc --exe -j $(JOBS) --assert \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-std=c++17 -Wno-unused-parameter -I$(abspath $(TOP_TB_DIR)) -I$(abspath $(MODEL_DIR))"
TOP_TB_COMPILE = $(MAKE) --no-print-directory -j $(JOBS) -f Vtop.mk \
  OPT_FAST=$(TOP_TB_OPT_FAST) OPT_SLOW=$(TOP_TB_OPT_SLOW) Vtop

# Full-size top (six cores, Z_MAX 256)
TOP_TB_OUT := $(BUILD)/top_tb/full
TOP_TB_BIN := $(TOP_TB_OUT)/Vtop

# Layout top (two cores, Z_MAX 64), also used by the gate-level test and the top-level mutants
TOP_TB_LAYOUT_OUT := $(BUILD)/top_tb/layout
TOP_TB_LAYOUT_BIN := $(TOP_TB_LAYOUT_OUT)/Vtop

$(TOP_TB_BIN): $(TOP_TB_SRCS) $(TOP_TB_HDRS) $(TOP_TB_RTL) $(TOP_TB_PROPS) $(MODEL_LIB)
	@mkdir -p $(TOP_TB_OUT)
	@echo "top: building the full-size top in $(TOP_TB_OUT)"
	@start=$$(date +%s); \
	$(TOP_TB_VERILATE) --prefix Vtop --top-module czf_top -Mdir $(TOP_TB_OUT) \
	  -f rtl/czf.f $(TOP_TB_PROPS) $(call cover_args,top) \
	  $(abspath $(TOP_TB_SRCS)) $(abspath $(MODEL_LIB)) -o Vtop >$(TOP_TB_OUT)/build.log 2>&1 \
	  && echo "top: full-size top verilated in $$(( $$(date +%s) - start )) s" \
	  && $(TOP_TB_COMPILE) -C $(TOP_TB_OUT) >>$(TOP_TB_OUT)/build.log 2>&1 \
	  || { tail -40 $(TOP_TB_OUT)/build.log; exit 1; }; \
	echo "top: full-size build took $$(( $$(date +%s) - start )) s"

$(TOP_TB_LAYOUT_BIN): $(TOP_TB_SRCS) $(TOP_TB_HDRS) $(TOP_TB_RTL) $(TOP_TB_PROPS) $(MODEL_LIB)
	@mkdir -p $(TOP_TB_LAYOUT_OUT)
	@echo "top: building the layout top in $(TOP_TB_LAYOUT_OUT)"
	@start=$$(date +%s); \
	$(TOP_TB_VERILATE) +define+CZF_LAYOUT -CFLAGS -DCZF_LAYOUT --prefix Vtop --top-module czf_top \
	  -Mdir $(TOP_TB_LAYOUT_OUT) -f rtl/czf.f $(TOP_TB_PROPS) $(call cover_args,top) \
	  $(abspath $(TOP_TB_SRCS)) $(abspath $(MODEL_LIB)) -o Vtop >$(TOP_TB_LAYOUT_OUT)/build.log 2>&1 \
	  && echo "top: layout top verilated in $$(( $$(date +%s) - start )) s" \
	  && $(TOP_TB_COMPILE) -C $(TOP_TB_LAYOUT_OUT) >>$(TOP_TB_LAYOUT_OUT)/build.log 2>&1 \
	  || { tail -40 $(TOP_TB_LAYOUT_OUT)/build.log; exit 1; }; \
	echo "top: layout build took $$(( $$(date +%s) - start )) s"

.PHONY: test-top test-top-layout test-top-long test-top-layout-long
test-top: $(TOP_TB_BIN)
	$(TOP_TB_BIN) $(TOP_TB_ARGS)

test-top-layout: $(TOP_TB_LAYOUT_BIN)
	$(TOP_TB_LAYOUT_BIN) $(TOP_TB_ARGS)

# Long runs outside CI. The alignment offsets fit the layout build, and the default-code runs need the full size.
# A pattern ending in '*' picks every case whose name starts with the text before it.
test-top-long: $(TOP_TB_LAYOUT_BIN) $(TOP_TB_BIN)
	$(TOP_TB_LAYOUT_BIN) $(TOP_TB_ARGS) --long --only='long_*'
	$(TOP_TB_BIN) $(TOP_TB_ARGS) --long --only='long_*'

test-top-layout-long: $(TOP_TB_LAYOUT_BIN)
	$(TOP_TB_LAYOUT_BIN) $(TOP_TB_ARGS) --long
