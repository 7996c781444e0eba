# Layout with the OpenROAD flow, unit by unit

PNR_UNITS ?= czf_regs czf_qsn_stage
PNR_WORK = $(abspath $(BUILD))/pnr
PNR_CORES ?= 3

# The flow is incremental, so every unit is handed to it on each run. A unit that stops
# in the flow leaves its reports missing, and the check fails on those.
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)

.PHONY: $(addprefix pnr-,$(PNR_UNITS))
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@mkdir -p $(PNR_WORK)
	@echo "pnr: laying out $*, log in $(PNR_WORK)/$*.log"
	@$(PNR_FLOW) CZF_UNIT=$* > $(PNR_WORK)/$*.log 2>&1 || \
	  echo "pnr: the flow stopped on $*, see $(PNR_WORK)/$*.log"

# Lay out one unit at a time, because each takes several gigabytes
pnr:
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || exit 1; done
	$(PYTHON) syn/pnr/check.py $(PNR_WORK) $(PNR_UNITS)
