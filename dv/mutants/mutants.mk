# Mutants: deliberate one-line faults applied to copies of the RTL

.PHONY: mutants mutants-ci mutants-prove
mutants:
	bash dv/mutants/run.sh

# Run every share in one pool. make ci starts it only after make test has passed,
# so it skips the runs without a fault
MUTANT_CI_TARGETS ?= test-core test-tx test-framer test-top
MUTANT_CI_JOBS ?= 6
MUTANT_CI_TIMEOUT ?= 1800
mutants-ci:
	MUTANT_BASELINE=0 MUTANT_JOBS=$(MUTANT_CI_JOBS) MUTANT_TIMEOUT=$(MUTANT_CI_TIMEOUT) \
	  bash dv/mutants/run.sh $(MUTANT_CI_TARGETS)

# Prove the surviving rows equivalent to the original with eqy
mutants-prove:
	bash dv/mutants/prove.sh
