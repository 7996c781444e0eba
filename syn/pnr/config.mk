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
CZF_LISTS_czf_reset_sync = common
CZF_LISTS_czf_fifo = common
CZF_LISTS_czf_rx_check = common rx
CZF_LISTS_czf_rx_align = common rx
CZF_LISTS_czf_hunt_group = common rx
CZF_FILES_czf_hunt_group = syn/pnr/czf_hunt_group.sv

# Transmit units. Only the short plan is small enough for a layout, and the others
# are set up for the cell count of the synthesis step.
CZF_LISTS_czf_tx_short_plan = common tx
CZF_LISTS_czf_tx_framer = common tx
CZF_LISTS_czf_encoder = common tx
CZF_LISTS_czf_tx_short_encoder = common tx
CZF_LISTS_czf_tx_gearbox = common tx
CZF_LISTS_czf_tx = common tx
CZF_LISTS_czf_encoder_reduced = common tx
CZF_FILES_czf_encoder_reduced = syn/pnr/czf_tx_reduced.sv
CZF_LISTS_czf_tx_gearbox_reduced = common tx
CZF_FILES_czf_tx_gearbox_reduced = syn/pnr/czf_tx_reduced.sv

# Raise slang's unroll limit for the encoder, whose rotator and row loops pass the
# default of 4,000
CZF_SLANG_ARGS_czf_encoder = --unroll-limit 1000000
CZF_SLANG_ARGS_czf_tx = --unroll-limit 1000000
CZF_SLANG_ARGS_czf_encoder_reduced = --unroll-limit 1000000
export SYNTH_SLANG_ARGS = $(CZF_SLANG_ARGS_$(CZF_UNIT))
CZF_LISTS_czf_core_reduced = common core
CZF_FILES_czf_core_reduced = syn/pnr/czf_reduced_pkg.sv syn/pnr/czf_core_reduced.sv
CZF_LISTS_czf_core_reduced_shell = common core
CZF_FILES_czf_core_reduced_shell = syn/pnr/czf_reduced_pkg.sv syn/pnr/czf_core_reduced_shell.sv
CZF_LISTS_czf_cnu_stage = common core
CZF_FILES_czf_cnu_stage = syn/pnr/czf_cnu_stage.sv
CZF_LISTS_czf_output_half = common out
CZF_FILES_czf_output_half = syn/pnr/czf_output_half.sv

# Shells read the netlist that make pnr-<unit> cuts from the RTL into the work folder
CZF_CUT_czf_dispatch_shell = $(WORK_HOME)/cut/czf_dispatch_shell.v
CZF_CUT_czf_rx_framer_pipeline = $(WORK_HOME)/cut/czf_rx_framer_pipeline.v

# Expand the file lists, which name files from the repository root
czf_list = $(if $(1),$(addprefix $(CZF_ROOT)/,$(shell cat $(CZF_ROOT)/rtl/$(1).f)))

export PLATFORM = asap7
export DESIGN_NAME = $(CZF_UNIT)
export DESIGN_NICKNAME = $(CZF_UNIT)
CZF_SOURCES = $(foreach list,$(CZF_LISTS_$(CZF_UNIT)),$(call czf_list,$(list))) \
  $(addprefix $(CZF_ROOT)/,$(CZF_FILES_$(CZF_UNIT))) $(CZF_CUT_$(CZF_UNIT))

# Units with macros read the layout view of the RAM wrapper. The whole reduced core puts
# every store in macros, down to 4 x 16 bits, because in flops they take about 25,000 of
# its cells.
CZF_MACROS_czf_profile = fakeregfile_128x64
CZF_MACROS_czf_core_reduced = fakeregfile_128x64
CZF_RAM_FLOP_BITS_czf_core_reduced = 0
CZF_MACROS = $(CZF_MACROS_$(CZF_UNIT))
CZF_RAM_FLOP_BITS = $(CZF_RAM_FLOP_BITS_$(CZF_UNIT))
CZF_RAM_RTL = $(CZF_ROOT)/rtl/common/czf_ram_1r1w.sv
CZF_RAM_LAYOUT = $(CZF_ROOT)/syn/pnr/czf_ram_1r1w.sv
export VERILOG_FILES = $(if $(CZF_MACROS),$(patsubst $(CZF_RAM_RTL),$(CZF_RAM_LAYOUT),$(CZF_SOURCES)),$(CZF_SOURCES))
export ADDITIONAL_LEFS = $(foreach macro,$(CZF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CZF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export VERILOG_DEFINES = -D CZF_LAYOUT $(if $(CZF_RAM_FLOP_BITS),-D CZF_RAM_FLOP_BITS_MAX=$(CZF_RAM_FLOP_BITS))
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

# Receive parts. czf_rx_align has 3,409 port bits on 3,869 cells, so its die is sized
# for the pins, which need about 340 um of edge at two tracks apart.
CZF_UTILIZATION_czf_rx_align = 4
CZF_DENSITY_czf_rx_align = 0.30
CZF_UTILIZATION_czf_hunt_group = 30
CZF_DENSITY_czf_hunt_group = 0.50

# The shells are sized for their pins like czf_rx_align, at about 10 port bits per um of
# die edge. czf_dispatch_shell has 9,341 port bits on 3,663 um2 of cells from synthesis,
# and czf_rx_framer_pipeline 7,169 on about 8,000 um2.
CZF_UTILIZATION_czf_dispatch_shell = 20
CZF_DENSITY_czf_dispatch_shell = 0.40
CZF_UTILIZATION_czf_rx_framer_pipeline = 20
CZF_DENSITY_czf_rx_framer_pipeline = 0.40

# On its first run the die of czf_dispatch_shell, 247 um wide at 6%, gave a clock tree of
# 330 to 640 ps at WC, and the hold repair of its input registers reached the flow's
# buffer limit. Its pins therefore go on two layer pairs,
# which takes a quarter of the die.
CZF_PIN_LAYERS_czf_dispatch_shell = 2
ifeq ($(CZF_PIN_LAYERS_$(CZF_UNIT)),2)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

# The check-node slice and the output cut are wide shifters like the stage A slice, which
# did not route at 40%
CZF_UTILIZATION_czf_cnu_stage = 25
CZF_DENSITY_czf_cnu_stage = 0.45
CZF_UTILIZATION_czf_output_half = 25
CZF_DENSITY_czf_output_half = 0.45

# The whole reduced core carries 29 macros of 8.4 x 33.6 um, about two thirds of its area
# after synthesis. Utilization counts them, so at 35% its standard cells, which include two
# rotators, see about 20% of the core outside the macro halos.
CZF_UTILIZATION_czf_core_reduced = 35
CZF_DENSITY_czf_core_reduced = 0.45

# The whole output unit has the same kind of wide shifters (group assembly, trim and
# accumulator) on 43,776 cells, 1.8 times the cell area of the stage A slice. It keeps the
# slice's density of 0.45, which sets the pin density that the detailed router meets, and
# takes 30% so that its die grows to 1.5 times that of the slice and not 1.8, to save
# router memory.
CZF_UTILIZATION_czf_output = 30
CZF_DENSITY_czf_output = 0.45

# The reset synchronizer and the FIFO with its default parameters (eight bits, four
# entries) are a few hundred cells at most, so their dies are sized for their pins
CZF_UTILIZATION_czf_reset_sync = 1
CZF_UTILIZATION_czf_fifo = 10

# Repair hold to a margin per unit, where a layout lost hold after the flow's repair
ifneq ($(CZF_HOLD_MARGIN_$(CZF_UNIT)),)
export HOLD_SLACK_MARGIN = $(CZF_HOLD_MARGIN_$(CZF_UNIT))
endif

export CORE_UTILIZATION ?= $(or $(CZF_UTILIZATION_$(CZF_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= $(or $(CZF_DENSITY_$(CZF_UNIT)),0.60)

# Clock tree and hold repair of the whole reduced core. Its first run stopped in clock tree
# synthesis at the repair's buffer limit (RSZ-0060) after 7,653 hold buffers, 28 ps short
# of the margin. The macros take 25 fF on each clock pin, and with the default clustering
# their tree reached them about 200 ps after the flops, so every flop and input that
# writes a macro needed up to 300 ps of hold buffers. Clusters of at most two macros
# within 20 um bring that skew to about 110 ps. The second run reached the margin with
# 3,756 buffers, within the flow's own allowance, and stopped when 16 of them on ibuf_llr
# could not be placed. It also raised that allowance, which it did not need, so the next
# run goes without it.
CZF_CTS_ARGS_czf_core_reduced = -sink_clustering_enable -repair_clock_nets \
  -macro_clustering_size 2 -macro_clustering_max_diameter 20
ifneq ($(CZF_CTS_ARGS_$(CZF_UNIT)),)
export CTS_ARGS = $(CZF_CTS_ARGS_$(CZF_UNIT))
endif

# Report slack per corner and unrouted nets after the final report
export POST_FINAL_REPORT_TCL = $(CZF_ROOT)/syn/pnr/corners.tcl
