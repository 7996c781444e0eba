# Formal proofs with SymbiYosys

FORMAL_DIR := dv/formal
FORMAL_OUT := $(BUILD)/formal
FORMAL_JOBS := czf_dispatch:blocks czf_core_ctrl:scoreboard czf_output:packets \
  czf_dispatch:owner czf_flow:tokens czf_flow:latency czf_output:release czf_output:progress \
  czf_output:steps czf_output:drain \
  czf_switch:drain czf_switch:contract \
  czf_dispatch:cover czf_core_ctrl:cover czf_flow:cover czf_output:cover czf_switch:cover

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_OUT)
	@TMPDIR=/tmp $(FORMAL_DIR)/run.sh $(FORMAL_OUT) $(FORMAL_JOBS)

# Flow from the dispatcher input with marked LLRs, outside CI because of its run time
.PHONY: formal-chain
formal-chain:
	@mkdir -p $(FORMAL_OUT)
	@TMPDIR=/tmp FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-3600} $(FORMAL_DIR)/run.sh $(FORMAL_OUT) \
	  czf_chain:order czf_chain:cover
