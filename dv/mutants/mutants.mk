# Mutants: deliberate one-line faults applied to copies of the RTL

.PHONY: mutants mutants-ci
mutants:
	bash dv/mutants/run.sh

# Shares that run in CI; the README lists the others and why
MUTANT_CI_TARGETS ?= test-core test-tx
mutants-ci:
	@for target in $(MUTANT_CI_TARGETS); do MUTANT_JOBS=4 MUTANT_TIMEOUT=900 bash dv/mutants/run.sh $$target || exit 1; done
