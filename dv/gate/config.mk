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

include $(dir $(lastword $(MAKEFILE_LIST)))/../../syn/pnr/config.mk
