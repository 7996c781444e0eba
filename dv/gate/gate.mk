# Gate-level test of the layout configuration

GATE_DIR := dv/gate
GATE_OUT := $(BUILD)/gate
GATE_NETLIST := $(GATE_OUT)/synth/netlist.v
GATE_RAM := rtl/common/czf_ram_1r1w.sv
GATE_RTL = $(shell find rtl -name '*.sv' -o -name '*.f')
GATE_TB_OUT := $(GATE_OUT)/top_tb
GATE_TB_BIN := $(GATE_TB_OUT)/Vtop
GATE_CASES ?= e2e_layout_z64

# Compile the netlist builds without optimization. Their generated code takes far
# longer to compile at -O1 than the short cases take to run.
GATE_TB_COMPILE = $(MAKE) --no-print-directory -j $(JOBS) -f Vtop.mk OPT_FAST=-O0 OPT_SLOW=-O0 Vtop

# Command prefix for the synthesis, the Icarus run and the netlist build, which each need several GB
# (for example a lock shared with other large jobs)
GATE_WRAP ?=

.PHONY: gate gate-synth gate-reset gate-top

gate: gate-reset gate-top
	@echo "gate: passed"

gate-synth: $(GATE_NETLIST)

# Synthesize the whole layout configuration to generic gates
$(GATE_NETLIST): $(GATE_RTL) $(GATE_DIR)/synth.tcl
	@mkdir -p $(@D)
	@echo "gate: synthesizing czf_top, layout configuration, into $(@D)"
	@start=$$(date +%s); \
	GATE_TOP=czf_top GATE_OUT=$(@D) GATE_FILELIST=$(RTL_F) \
	  $(GATE_WRAP) yosys -q -l $(@D)/synth.log -c $(GATE_DIR)/synth.tcl >/dev/null || \
	  { echo "gate: synthesis failed, see $(@D)/synth.log"; exit 1; }; \
	if grep -q 'Resizing cell port' $(@D)/synth.log; then \
	  echo "gate: a black-box port was resized, see $(@D)/synth.log"; rm -f $@; exit 1; fi; \
	echo "gate: synthesis took $$(( $$(date +%s) - start )) s"
	@grep -E '^ +[0-9]+ +cells$$' $(@D)/cells.txt | tail -1 | sed 's/^ */gate: netlist cells /'

# Start the netlist from X in Icarus and check the control outputs after reset
gate-reset: $(GATE_NETLIST) $(GATE_DIR)/gate_reset_tb.v $(GATE_DIR)/gate_reset_checks.vh
	@mkdir -p $(GATE_OUT)/reset
	@echo "gate: compiling the netlist in Icarus"
	$(GATE_WRAP) iverilog -g2012 -D SYNTHESIS -I $(GATE_DIR) -s gate_reset_tb -o $(GATE_OUT)/reset/sim \
	  $(GATE_DIR)/gate_reset_tb.v $(GATE_NETLIST) $(GATE_RAM)
	@echo "gate: running the reset check"
	$(GATE_WRAP) vvp -n $(GATE_OUT)/reset/sim | tee $(GATE_OUT)/reset/run.log
	@grep -q '^gate: reset check PASS$$' $(GATE_OUT)/reset/run.log

# Build the top-level testbench around the netlist, with the RAM wrapper's behavioural model
$(GATE_TB_BIN): $(GATE_NETLIST) $(GATE_RAM) $(TOP_TB_SRCS) $(TOP_TB_HDRS) $(MODEL_LIB)
	@mkdir -p $(GATE_TB_OUT)
	@echo "gate: building the top-level testbench on the netlist in $(GATE_TB_OUT)"
	@start=$$(date +%s); \
	$(GATE_WRAP) $(TOP_TB_VERILATE) +define+CZF_LAYOUT -CFLAGS -DCZF_LAYOUT --prefix Vtop --top-module czf_top \
	  -Mdir $(GATE_TB_OUT) $(GATE_NETLIST) $(GATE_RAM) \
	  $(abspath $(TOP_TB_SRCS)) $(abspath $(MODEL_LIB)) -o Vtop >$(GATE_TB_OUT)/build.log 2>&1 \
	  && echo "gate: netlist verilated in $$(( $$(date +%s) - start )) s" \
	  && $(GATE_WRAP) $(GATE_TB_COMPILE) -C $(GATE_TB_OUT) >>$(GATE_TB_OUT)/build.log 2>&1 \
	  || { tail -40 $(GATE_TB_OUT)/build.log; exit 1; }; \
	echo "gate: netlist build took $$(( $$(date +%s) - start )) s"

# Run the transmit-to-receive case against the model
gate-top: $(GATE_TB_BIN)
	@for name in $(GATE_CASES); do \
	  echo "gate: running $$name on the netlist"; \
	  $(GATE_TB_BIN) $(TOP_TB_ARGS) --only=$$name || exit 1; \
	done

# Smaller variant for a machine that cannot hold the whole netlist. These units
# are synthesized one at a time and replace their RTL in the layout top.
GATE_UNITS ?= czf_reset_sync czf_regs czf_profile czf_dispatch czf_output czf_tx_framer \
  czf_tx_gearbox czf_core_ctrl czf_cnu czf_rx_align czf_rx_check
GATE_UNITS_OUT := $(GATE_OUT)/units
GATE_UNITS_NETLISTS = $(foreach unit,$(GATE_UNITS),$(GATE_UNITS_OUT)/$(unit)/netlist.v)
GATE_UNITS_TB_OUT := $(GATE_OUT)/units_tb
GATE_UNITS_TB_BIN := $(GATE_UNITS_TB_OUT)/Vtop

.PHONY: gate-units gate-units-synth

gate-units-synth: $(GATE_UNITS_NETLISTS)

$(GATE_UNITS_OUT)/%/netlist.v: $(GATE_RTL) $(GATE_DIR)/synth.tcl
	@mkdir -p $(@D)
	@echo "gate: synthesizing $*, layout configuration, into $(@D)"
	@start=$$(date +%s); \
	GATE_TOP=$* GATE_OUT=$(@D) GATE_FILELIST=$(RTL_F) \
	  yosys -q -l $(@D)/synth.log -c $(GATE_DIR)/synth.tcl >/dev/null || \
	  { echo "gate: synthesis of $* failed, see $(@D)/synth.log"; exit 1; }; \
	if grep -q 'Resizing cell port' $(@D)/synth.log; then \
	  echo "gate: a black-box port was resized, see $(@D)/synth.log"; rm -f $@; exit 1; fi; \
	echo "gate: $* took $$(( $$(date +%s) - start )) s, $$(grep -E '^ +[0-9]+ +cells$$' $(@D)/cells.txt | tail -1 | tr -s ' ')"

# Read the RTL without the files of the replaced units. The netlists have no
# parameters, so the top's parameter overrides are waived with PINNOTFOUND.
$(GATE_UNITS_TB_OUT)/rtl.f: $(GATE_RTL) $(GATE_DIR)/gate.mk
	@mkdir -p $(@D)
	@$(PYTHON) $(GATE_DIR)/expand_list.py $(RTL_F) $(addsuffix .sv,$(GATE_UNITS)) > $@

$(GATE_UNITS_TB_BIN): $(GATE_UNITS_NETLISTS) $(GATE_UNITS_TB_OUT)/rtl.f $(TOP_TB_SRCS) $(TOP_TB_HDRS) $(MODEL_LIB)
	@mkdir -p $(GATE_UNITS_TB_OUT)
	@echo "gate: building the layout top with the unit netlists in $(GATE_UNITS_TB_OUT)"
	@start=$$(date +%s); \
	$(GATE_WRAP) $(TOP_TB_VERILATE) -Wno-PINNOTFOUND +define+CZF_LAYOUT -CFLAGS -DCZF_LAYOUT --prefix Vtop \
	  --top-module czf_top -Mdir $(GATE_UNITS_TB_OUT) -f $(GATE_UNITS_TB_OUT)/rtl.f $(GATE_UNITS_NETLISTS) \
	  $(abspath $(TOP_TB_SRCS)) $(abspath $(MODEL_LIB)) -o Vtop >$(GATE_UNITS_TB_OUT)/build.log 2>&1 \
	  && echo "gate: verilated in $$(( $$(date +%s) - start )) s" \
	  && $(GATE_TB_COMPILE) -C $(GATE_UNITS_TB_OUT) >>$(GATE_UNITS_TB_OUT)/build.log 2>&1 \
	  || { tail -40 $(GATE_UNITS_TB_OUT)/build.log; exit 1; }; \
	echo "gate: build took $$(( $$(date +%s) - start )) s"

gate-units: $(GATE_UNITS_TB_BIN) gate-units-reset
	@for name in $(GATE_CASES); do \
	  echo "gate: running $$name with the unit netlists"; \
	  $(GATE_UNITS_TB_BIN) $(TOP_TB_ARGS) --only=$$name || exit 1; \
	done
	@echo "gate: passed with netlists of $(GATE_UNITS)"

# Start the register and profile netlists from X in Icarus, with the other sides tied idle
GATE_REGS_NETLISTS = $(foreach unit,czf_reset_sync czf_regs czf_profile,$(GATE_UNITS_OUT)/$(unit)/netlist.v)

.PHONY: gate-units-reset
gate-units-reset: $(GATE_REGS_NETLISTS) $(GATE_DIR)/gate_regs_reset_tb.v $(GATE_DIR)/gate_reset_checks.vh
	@mkdir -p $(GATE_OUT)/regs_reset
	@echo "gate: compiling the register and profile netlists in Icarus"
	iverilog -g2012 -D SYNTHESIS -I $(GATE_DIR) -s gate_regs_reset_tb -o $(GATE_OUT)/regs_reset/sim \
	  $(GATE_DIR)/gate_regs_reset_tb.v $(GATE_REGS_NETLISTS) $(GATE_RAM)
	@echo "gate: running the APB reset check"
	vvp -n $(GATE_OUT)/regs_reset/sim | tee $(GATE_OUT)/regs_reset/run.log
	@grep -q '^gate: APB reset check PASS$$' $(GATE_OUT)/regs_reset/run.log
