# Transmit unit testbench, run in the layout and the full-size configuration

TX_TB_DIR := dv/tx_tb
TX_TB_BUILD := $(BUILD)/tx
TX_TB_TOP := czf_tx_harness
TX_TB_RTL := rtl/czf_pkg.sv rtl/common/czf_fifo.sv -f rtl/tx.f $(TX_TB_DIR)/czf_tx_harness.sv
TX_TB_SOURCES = $(wildcard $(TX_TB_DIR)/*.cc) $(MODEL_SRCS)

# Keep every generated file in its own compile, whatever the job count. A mutant copy then
# changes only the few files that hold its module, and the rest come from ccache.
TX_TB_VERILATOR_FLAGS = --cc --exe --build -j $(JOBS) --output-groups 0 --top-module $(TX_TB_TOP) \
	--assert --x-assign unique --x-initial unique -Wno-fatal \
	-CFLAGS "-std=c++17 -I$(abspath dv/model) -I$(abspath $(TX_TB_DIR))" -MAKEFLAGS "$(OPT_TB)"
TX_TB_RUN_FLAGS := +verilator+rand+reset+2

# Build and run each configuration on its own, so that a failing layout run stops a serial make before the full-size build
.PHONY: test-tx test-tx-layout test-tx-full
test-tx: test-tx-layout test-tx-full

test-tx-layout:
	@mkdir -p $(TX_TB_BUILD)/layout
	@echo "test-tx: building the layout configuration"
	verilator $(TX_TB_VERILATOR_FLAGS) +define+CZF_LAYOUT -CFLAGS -DTX_TB_LAYOUT \
		-Mdir $(TX_TB_BUILD)/layout -o Vtx_tb \
		$(TX_TB_RTL) $(call cover_args,tx) $(abspath $(TX_TB_SOURCES)) > $(TX_TB_BUILD)/layout/build.log 2>&1 \
		|| (tail -n 40 $(TX_TB_BUILD)/layout/build.log; exit 1)
	$(TX_TB_BUILD)/layout/Vtx_tb $(TX_TB_RUN_FLAGS)

test-tx-full:
	@mkdir -p $(TX_TB_BUILD)/full
	@echo "test-tx: building the full-size configuration"
	verilator $(TX_TB_VERILATOR_FLAGS) -Mdir $(TX_TB_BUILD)/full -o Vtx_tb \
		$(TX_TB_RTL) $(call cover_args,tx) $(abspath $(TX_TB_SOURCES)) > $(TX_TB_BUILD)/full/build.log 2>&1 \
		|| (tail -n 40 $(TX_TB_BUILD)/full/build.log; exit 1)
	$(TX_TB_BUILD)/full/Vtx_tb $(TX_TB_RUN_FLAGS)
