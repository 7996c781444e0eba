# Layout of one unit on ASAP7 with the stock OpenROAD flow

CZF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
CZF_UNIT ?= czf_regs

# Units, by their top module and file lists
CZF_LISTS_czf_regs = common regs
CZF_LISTS_czf_output = common out
CZF_LISTS_czf_profile = common regs
CZF_LISTS_czf_qsn_stage = common core
CZF_FILES_czf_qsn_stage = syn/pnr/czf_qsn_stage.sv
CZF_LISTS_czf_core_ctrl = common core
CZF_LISTS_czf_funnel_stage = common rx
CZF_FILES_czf_funnel_stage = syn/pnr/czf_funnel_stage.sv
CZF_LISTS_czf_output_half = common out
CZF_FILES_czf_output_half = syn/pnr/czf_output_half.sv

# Expand the file lists, which name files from the repository root
czf_list = $(if $(1),$(addprefix $(CZF_ROOT)/,$(shell cat $(CZF_ROOT)/rtl/$(1).f)))

export PLATFORM = asap7
export DESIGN_NAME = $(CZF_UNIT)
export DESIGN_NICKNAME = $(CZF_UNIT)
CZF_SOURCES = $(foreach list,$(CZF_LISTS_$(CZF_UNIT)),$(call czf_list,$(list))) \
  $(addprefix $(CZF_ROOT)/,$(CZF_FILES_$(CZF_UNIT)))

# Units with macros read the layout view of the RAM wrapper
CZF_MACROS_czf_profile = fakeregfile_128x64
CZF_MACROS = $(CZF_MACROS_$(CZF_UNIT))
CZF_RAM_RTL = $(CZF_ROOT)/rtl/common/czf_ram_1r1w.sv
CZF_RAM_LAYOUT = $(CZF_ROOT)/syn/pnr/czf_ram_1r1w.sv
export VERILOG_FILES = $(if $(CZF_MACROS),$(patsubst $(CZF_RAM_RTL),$(CZF_RAM_LAYOUT),$(CZF_SOURCES)),$(CZF_SOURCES))
export ADDITIONAL_LEFS = $(foreach macro,$(CZF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CZF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export VERILOG_DEFINES = -D CZF_LAYOUT
export SDC_FILE = $(CZF_ROOT)/syn/pnr/czf.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Time both corners, the slow one first
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
CZF_UTILIZATION_czf_qsn_stage = 25
CZF_DENSITY_czf_qsn_stage = 0.45
CZF_UTILIZATION_czf_funnel_stage = 25
CZF_DENSITY_czf_funnel_stage = 0.45
# The output cut is made of wide shifters like the stage A slice, which did not route at 40%
CZF_UTILIZATION_czf_output_half = 25
CZF_DENSITY_czf_output_half = 0.45
export CORE_UTILIZATION ?= $(or $(CZF_UTILIZATION_$(CZF_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= $(or $(CZF_DENSITY_$(CZF_UNIT)),0.60)

# Repair hold past zero where the routed layout takes hold slack from the port paths. In
# czf_core_ctrl the routed clock tree came out 40 to 60 ps faster than at clock tree
# synthesis, and the flop-to-port paths lost up to 27 ps of hold at BC after global routing.
CZF_HOLD_MARGIN_czf_core_ctrl = 40
ifneq ($(CZF_HOLD_MARGIN_$(CZF_UNIT)),)
export HOLD_SLACK_MARGIN = $(CZF_HOLD_MARGIN_$(CZF_UNIT))
endif

# Report slack per corner and unrouted nets after the final report
export POST_FINAL_REPORT_TCL = $(CZF_ROOT)/syn/pnr/corners.tcl
