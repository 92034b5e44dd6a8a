# MUTANTS
MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants
mutants:
	@dv/mutants/run.sh -j $(MUTANT_JOBS)
