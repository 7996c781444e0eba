# Gate-level units through the layout flow's synthesis

# File lists of each czf_top instance
CZF_LISTS_czf_reset_sync = common
CZF_LISTS_czf_tx = common tx
CZF_LISTS_czf_rx_framer = common rx
CZF_LISTS_czf_dispatch = common rx
CZF_LISTS_czf_core = common core

# Read the layout RAM wrapper in every unit, as a layout of that unit would
CZF_UNIT ?= czf_regs
CZF_MACROS_$(CZF_UNIT) = fakeregfile_128x64

# Raise slang's unroll limit, as the other Yosys runs of the project do, for the loops of
# the encoder
export SYNTH_SLANG_ARGS = --unroll-limit 1000000

# Let the pair registers of czf_cnu (an unpacked array of 4 x 1,152 bits) pass the flow's
# memory check. Yosys takes them for a memory, and they are mapped to flops either way.
CZF_MEMORY_MAX_BITS_czf_core = 4608
export SYNTH_MEMORY_MAX_BITS = $(or $(CZF_MEMORY_MAX_BITS_$(CZF_UNIT)),4096)

include $(dir $(lastword $(MAKEFILE_LIST)))/../../syn/pnr/config.mk
