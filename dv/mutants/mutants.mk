# Mutants: deliberate one-line faults applied to copies of the RTL

.PHONY: mutants mutants-ci mutants-prove
mutants:
	bash dv/mutants/run.sh

# Run every row in one pool, sized from the cores and the memory left after the reserve.
# The cycle watchdogs end a hung test, so the wall-clock limit only stops a hung build. It
# is an hour, because in make ci the rows share the cores with coverage.
MUTANT_CI_JOBS ?= auto
MUTANT_CI_RESERVE_GB ?= 0
MUTANT_CI_TIMEOUT ?= 3600
mutants-ci:
	MUTANT_JOBS=$(MUTANT_CI_JOBS) MUTANT_RESERVE_GB=$(MUTANT_CI_RESERVE_GB) MUTANT_TIMEOUT=$(MUTANT_CI_TIMEOUT) \
	  bash dv/mutants/run.sh

# Prove the surviving rows equivalent to the original with eqy
mutants-prove:
	bash dv/mutants/prove.sh
