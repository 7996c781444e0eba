# Mutants: deliberate one-line faults applied to copies of the RTL

.PHONY: mutants mutants-ci
mutants:
	bash dv/mutants/run.sh

# The units whose own tests pass run their share in CI
MUTANT_CI_TARGETS ?= test-core test-tx
mutants-ci:
	@for target in $(MUTANT_CI_TARGETS); do MUTANT_JOBS=4 MUTANT_TIMEOUT=900 bash dv/mutants/run.sh $$target || exit 1; done
