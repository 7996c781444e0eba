# Synthesis and static timing, unit by unit

ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIB_NAMES = asap7sc7p5t_AO_RVT_SS_nldm_211120 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
  asap7sc7p5t_OA_RVT_SS_nldm_211120 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120
SYN_LIBS = $(addprefix $(BUILD)/syn/lib/,$(addsuffix .lib,$(SYN_LIB_NAMES))) \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Runs at full size and at the layout size. A run is named after its top module unless
# set otherwise below. The full-size czf_core and czf_top do not fit this machine, so the
# core is timed by its parts at full size and whole at the layout size with its RAMs as
# macros. Its flop arrays are counted from the RAM wrapper alone, once per shape. The
# receive framer takes more than two hours whole, so it is also timed without its hunt
# correlators (czf_rx_framer_shell), which have their own run. The full-size dispatcher is
# timed the same way without its lane funnels, with one funnel in a run of its own. The
# full-size encoder needs more than 6 GB whole, so it is also timed at full width with two
# of its eight lanes (czf_encoder_lanes2), with every lane but two column entries per block
# (czf_encoder_weight2), and whole at the layout size.
SYN_RUNS_FULL ?= czf_qsn czf_cnu czf_core_ctrl czf_core_dp_lanes2 czf_core_unload czf_core_check \
  czf_hunt czf_encoder czf_encoder_lanes2 czf_encoder_weight2 czf_tx_short_encoder czf_tx_framer \
  czf_tx_gearbox czf_rx_framer czf_rx_framer_shell czf_dispatch czf_dispatch_shell czf_dispatch_funnel \
  czf_output czf_regs czf_profile_macro
SYN_RUNS_LAYOUT ?= czf_core_macro $(SYN_RAMS_LAYOUT) $(addsuffix _macro,$(SYN_RAMS_LAYOUT)) \
  czf_tx czf_encoder czf_rx_framer czf_rx_framer_shell czf_dispatch czf_output czf_regs czf_profile

# File lists by area
SYN_F_CORE = rtl/common.f rtl/core.f
SYN_F_TX = rtl/common.f rtl/tx.f
SYN_F_RX = rtl/common.f rtl/rx.f
SYN_F_OUT = rtl/common.f rtl/out.f
SYN_F_REGS = rtl/common.f rtl/regs.f

# Settings per run: top, file lists, configuration override, RAM wrapper model
SYN_F_czf_qsn = $(SYN_F_CORE)
SYN_F_czf_cnu = $(SYN_F_CORE)
SYN_F_czf_core_ctrl = $(SYN_F_CORE)
SYN_F_czf_core_unload = $(SYN_F_CORE)
SYN_F_czf_core_check = $(SYN_F_CORE)
SYN_TOP_czf_core_dp_lanes2 = czf_core_dp
SYN_F_czf_core_dp_lanes2 = $(SYN_F_CORE)
SYN_CFG_czf_core_dp_lanes2 = NUM_CORES:6,Z_MAX:256,LANES:2,NB_MAX:16,MB_MAX:16,ROW_WEIGHT_MAX:32,COL_WEIGHT_MAX:8,NUM_PROFILES:4,LLR_W:5,MSG_W:6,APP_W:8,LINE_W:256,TAG_W:5
SYN_RAM_czf_core_dp_lanes2 = macro
SYN_RAM_czf_core_unload = macro
SYN_TOP_czf_core_macro = czf_core
SYN_F_czf_core_macro = $(SYN_F_CORE)
SYN_RAM_czf_core_macro = macro
SYN_F_czf_hunt = $(SYN_F_RX)

# RAM wrapper shapes of one core at the layout size, counted as flop arrays
SYN_RAMS_LAYOUT = czf_ram_input czf_ram_app czf_ram_sign czf_ram_bits czf_ram_queue \
  czf_ram_check czf_ram_layer czf_ram_layer_copy
SYN_PARAMS_czf_ram_input = WIDTH=320 DEPTH=8
SYN_PARAMS_czf_ram_app = WIDTH=512 DEPTH=8 WRITE_THROUGH=1
SYN_PARAMS_czf_ram_sign = WIDTH=64 DEPTH=64
SYN_PARAMS_czf_ram_bits = WIDTH=64 DEPTH=8
SYN_PARAMS_czf_ram_queue = WIDTH=652 DEPTH=8 WRITE_THROUGH=1
SYN_PARAMS_czf_ram_check = WIDTH=1088 DEPTH=16
SYN_PARAMS_czf_ram_layer = WIDTH=660 DEPTH=16
SYN_PARAMS_czf_ram_layer_copy = WIDTH=612 DEPTH=16
$(foreach ram,$(SYN_RAMS_LAYOUT),$(eval SYN_TOP_$(ram) = czf_ram_1r1w)$(eval SYN_F_$(ram) = rtl/common.f) \
  $(eval SYN_TOP_$(ram)_macro = czf_ram_1r1w)$(eval SYN_F_$(ram)_macro = rtl/common.f) \
  $(eval SYN_PARAMS_$(ram)_macro = $(SYN_PARAMS_$(ram)))$(eval SYN_RAM_$(ram)_macro = macro))
SYN_F_czf_encoder = $(SYN_F_TX)
SYN_TOP_czf_encoder_lanes2 = czf_encoder
SYN_F_czf_encoder_lanes2 = $(SYN_F_TX)
SYN_CFG_czf_encoder_lanes2 = NUM_CORES:6,Z_MAX:256,LANES:2,NB_MAX:16,MB_MAX:16,ROW_WEIGHT_MAX:32,COL_WEIGHT_MAX:8,NUM_PROFILES:4,LLR_W:5,MSG_W:6,APP_W:8,LINE_W:256,TAG_W:5
SYN_TOP_czf_encoder_weight2 = czf_encoder
SYN_F_czf_encoder_weight2 = $(SYN_F_TX)
SYN_CFG_czf_encoder_weight2 = NUM_CORES:6,Z_MAX:256,LANES:8,NB_MAX:64,MB_MAX:16,ROW_WEIGHT_MAX:32,COL_WEIGHT_MAX:2,NUM_PROFILES:4,LLR_W:5,MSG_W:6,APP_W:8,LINE_W:256,TAG_W:5
SYN_STAGES_ENCODER = hdr:hdr[*] slot:slot[*]\#slot_valid schedule:sched_entry[*]\#sched_valid \
  release:bank_release[*] outputs:bank[*]\#bank_valid[*]\#bank_fill[*]\#slot_ready\#busy \
  placement:e0[*] carry:carry_q[*] \
  extraction:e1_data[*]\#e1_carry[*]\#e1_amt[*]\#e1_zero[*]\#e1_store[*]\#e1_whole[*]\#e1_extra_amt[*]\#e1_extra_zero[*]\#e1_extra_store\#e1_extra_unit[*] \
  table:g_table* rotation:e2_block[*]\#e2_wrap*\#e2_entry*\#e2_used*\#e2_whole[*] \
  into_rotated:e3_rot[*] accumulation:e3_rot[*]\#e3_row*\#e3_take*\#e3_whole[*] \
  into_parity:p1_p[*]\#p1_prefix* substitution:p1_p[*]\#p1_prefix*
SYN_STAGES_czf_encoder = $(SYN_STAGES_ENCODER)
SYN_STAGES_czf_encoder_lanes2 = $(SYN_STAGES_ENCODER)
SYN_STAGES_czf_encoder_weight2 = $(SYN_STAGES_ENCODER)
SYN_F_czf_tx_framer = $(SYN_F_TX)
SYN_F_czf_tx_short_encoder = $(SYN_F_TX)
SYN_F_czf_tx_gearbox = $(SYN_F_TX)
SYN_F_czf_tx = $(SYN_F_TX)
SYN_F_czf_rx_framer = $(SYN_F_RX)
SYN_TOP_czf_rx_framer_shell = czf_rx_framer
SYN_F_czf_rx_framer_shell = $(SYN_F_RX)
SYN_BLACKBOX_czf_rx_framer_shell = czf_hunt
SYN_F_czf_dispatch = $(SYN_F_RX)
SYN_TOP_czf_dispatch_shell = czf_dispatch
SYN_F_czf_dispatch_shell = $(SYN_F_RX)
SYN_BLACKBOX_czf_dispatch_shell = czf_rx_funnel
SYN_TOP_czf_dispatch_funnel = czf_rx_funnel
SYN_F_czf_dispatch_funnel = $(SYN_F_RX)
SYN_PARAMS_czf_dispatch_funnel = IN_N=512 OUT_N=256 ELEM_W=5 SHIFT_W=9
SYN_F_czf_output = $(SYN_F_OUT)
SYN_F_czf_regs = $(SYN_F_REGS)
SYN_F_czf_profile = $(SYN_F_REGS)
SYN_TOP_czf_profile_macro = czf_profile
SYN_F_czf_profile_macro = $(SYN_F_REGS)
SYN_RAM_czf_profile_macro = macro

# Sources of a run, from its file lists, so that a run repeats only when they change
SYN_SCRIPTS = syn/synth.tcl syn/czf_ram_1r1w_macro.sv
syn_sources = $(wildcard rtl/czf_pkg.sv rtl/czf_default_code_pkg.sv $(1) \
  $(foreach list,$(1),$(if $(filter rtl/czf.f,$(list)),rtl/*.sv rtl/*.f rtl/*/*.sv,$(basename $(list))/*.sv)))
syn_run_sources = $(call syn_sources,$(call syn_setting,F,$(notdir $(1)),rtl/czf.f))
SYN_DONE = $(addprefix $(BUILD)/syn/full/,$(addsuffix /done,$(SYN_RUNS_FULL))) \
  $(addprefix $(BUILD)/syn/layout/,$(addsuffix /done,$(SYN_RUNS_LAYOUT)))

$(BUILD)/syn/lib/%.lib: $(ASAP7_LIB_DIR)/%.lib.gz
	@mkdir -p $(dir $@)
	gunzip -c $< > $@

# Synthesize one run
syn_setting = $(or $(SYN_$(1)_$(2)),$(3))
syn_run = @run=$(notdir $(@D)); out=$(@D); mkdir -p $$out; \
  echo "synth: $$run at the $(1) size"; \
  start=$$(date +%s); \
  TMPDIR=/tmp SYN_OUT=$$out SYN_LIBS="$(SYN_LIBS)" SYN_LAYOUT=$(2) \
    SYN_TOP=$(call syn_setting,TOP,$(notdir $(@D)),$(notdir $(@D))) \
    SYN_FILELISTS="$(call syn_setting,F,$(notdir $(@D)),rtl/czf.f)" \
    SYN_CFG="$(SYN_CFG_$(notdir $(@D)))" SYN_PARAMS="$(SYN_PARAMS_$(notdir $(@D)))" \
    SYN_BLACKBOX="$(SYN_BLACKBOX_$(notdir $(@D)))" \
    SYN_RAM=$(call syn_setting,RAM,$(notdir $(@D)),flops) \
    yosys -q -l $$out/synth.log -c syn/synth.tcl > /dev/null || \
    { echo "synth: $$run failed, see $$out/synth.log"; exit 1; }; \
  echo "$$(( $$(date +%s) - start ))" > $$out/seconds.txt; \
  echo "synth: $$run synthesized in $$(cat $$out/seconds.txt) s"

# Buffer and time one run
syn_time = @run=$(notdir $(@D)); out=$(@D); \
    echo "synth: timing $$run"; \
    $(PYTHON) syn/buffer.py $$out/netlist.v $$out/netlist_buffered.v \
      $(addprefix --liberty ,$(SYN_LIBS)) --skip clk --skip rst_n > $$out/buffer.log || \
      { echo "synth: $$run buffering failed"; exit 1; }; \
    SYN_OUT=$$out SYN_LIBS="$(SYN_LIBS)" SYN_TOP=$(call syn_setting,TOP,$(notdir $(@D)),$(notdir $(@D))) \
      sta -no_init -exit syn/sta.tcl > $$out/sta.log 2>&1 || \
      { echo "synth: $$run timing failed, see $$out/sta.log"; exit 1; }; \
  touch $@

.SECONDEXPANSION:
$(BUILD)/syn/full/%/netlist.v: $$(call syn_run_sources,$$*) $(SYN_SCRIPTS) | $(SYN_LIBS)
	$(call syn_run,full,0)

$(BUILD)/syn/layout/%/netlist.v: $$(call syn_run_sources,$$*) $(SYN_SCRIPTS) | $(SYN_LIBS)
	$(call syn_run,layout,1)

$(BUILD)/syn/%/done: $(BUILD)/syn/%/netlist.v syn/buffer.py syn/sta.tcl syn/czf.sdc
	$(call syn_time)

# Worst path of each register group, for the runs that name their groups
$(BUILD)/syn/%/stages.txt: $(BUILD)/syn/%/done syn/stages.tcl
	@echo "synth: timing the register groups of $*"
	@SYN_OUT=$(@D) SYN_LIBS="$(SYN_LIBS)" SYN_TOP=$(call syn_setting,TOP,$(notdir $(@D)),$(notdir $(@D))) \
	  SYN_STAGES='$(SYN_STAGES_$(notdir $(@D)))' sta -no_init -exit syn/stages.tcl > $(@D)/stages.log 2>&1 || \
	  { rm -f $@; echo "synth: group timing of $* failed, see $(@D)/stages.log"; exit 1; }
	@cat $@

SYN_STAGED = $(foreach run,$(SYN_DONE),$(if $(SYN_STAGES_$(notdir $(patsubst %/,%,$(dir $(run))))),$(run:done=stages.txt)))

.PRECIOUS: $(SYN_DONE:done=netlist.v)

synth: $(SYN_DONE) $(SYN_STAGED)
	$(PYTHON) syn/report.py $(BUILD)/syn $(addprefix full/,$(SYN_RUNS_FULL)) \
	  $(addprefix layout/,$(SYN_RUNS_LAYOUT))
-include syn/pnr.mk
