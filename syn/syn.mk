# Synthesis and static timing, unit by unit

ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIB_NAMES = asap7sc7p5t_AO_RVT_SS_nldm_211120 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
  asap7sc7p5t_OA_RVT_SS_nldm_211120 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120
SYN_LIBS = $(addprefix $(BUILD)/syn/lib/,$(addsuffix .lib,$(SYN_LIB_NAMES))) \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Units timed at full size, and units counted at the layout size
SYN_UNITS_FULL ?= czf_qsn czf_cnu czf_core_dp czf_core_ctrl czf_encoder czf_tx \
  czf_rx_framer czf_dispatch czf_output czf_regs czf_profile
SYN_UNITS_LAYOUT ?= czf_core czf_tx czf_rx_framer czf_dispatch czf_output czf_regs czf_profile czf_top

$(BUILD)/syn/lib/%.lib: $(ASAP7_LIB_DIR)/%.lib.gz
	@mkdir -p $(dir $@)
	gunzip -c $< > $@

syn_run = mkdir -p $(2) && \
  SYN_TOP=$(1) SYN_OUT=$(2) SYN_LIBS="$(SYN_LIBS)" SYN_LAYOUT=$(3) \
    yosys -q -l $(2)/synth.log -c syn/synth.tcl && \
  SYN_TOP=$(1) SYN_OUT=$(2) SYN_LIBS="$(SYN_LIBS)" sta -no_init -exit syn/sta.tcl > $(2)/sta.log

synth: $(SYN_LIBS)
	@for unit in $(SYN_UNITS_FULL); do \
	  echo "synth: $$unit at full size"; \
	  $(call syn_run,$$unit,$(BUILD)/syn/full/$$unit,0) || exit 1; \
	done
	@for unit in $(SYN_UNITS_LAYOUT); do \
	  echo "synth: $$unit at the layout size"; \
	  $(call syn_run,$$unit,$(BUILD)/syn/layout/$$unit,1) || exit 1; \
	done
	$(PYTHON) syn/report.py $(BUILD)/syn
