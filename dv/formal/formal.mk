# Formal proofs with SymbiYosys

FORMAL_DIR := dv/formal
FORMAL_OUT := $(BUILD)/formal
FORMAL_JOBS := czf_output:release czf_output:packets czf_output:progress czf_output:drain \
  czf_output:cover \
  czf_dispatch:owner czf_dispatch:blocks czf_dispatch:cover

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_OUT)
	@TMPDIR=/tmp $(FORMAL_DIR)/run.sh $(FORMAL_OUT) $(FORMAL_JOBS)
