# Mutants: deliberate one-line faults applied to copies of the RTL

.PHONY: mutants mutants-ci
mutants:
	bash dv/mutants/run.sh

# Run every share in one pool, which CI starts once the unit tests have passed
MUTANT_CI_TARGETS ?= test-core test-tx test-framer test-top
MUTANT_CI_JOBS ?= 6
MUTANT_CI_TIMEOUT ?= 1800
mutants-ci:
	MUTANT_JOBS=$(MUTANT_CI_JOBS) MUTANT_TIMEOUT=$(MUTANT_CI_TIMEOUT) bash dv/mutants/run.sh $(MUTANT_CI_TARGETS)

# Check how the runner sorts a crash, a build error, a time-out, a missing line,
# an exit without a count, the watchdog and an assertion
.PHONY: mutants-probes
mutants-probes:
	MUTANT_TABLE=dv/mutants/probes.tsv MUTANT_KNOWN=dv/mutants/probes_expected.tsv \
		MUTANT_BUILD=build/mutant_probes MUTANT_TIMEOUT=900 bash dv/mutants/run.sh
	grep -q 'probe_watchdog: KILLED (watchdog)' build/mutant_probes/results-all.txt
	grep -q 'probe_assertion: KILLED (assertion)' build/mutant_probes/results-all.txt
	@echo "mutants-probes: every probe sorted as expected"
