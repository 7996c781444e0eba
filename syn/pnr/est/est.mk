CZF_LISTS_czf_output_z32 = common out
CZF_FILES_czf_output_z32 = syn/pnr/est/cuts.sv
CZF_LISTS_czf_output_l128 = common out
CZF_FILES_czf_output_l128 = syn/pnr/est/cuts.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
