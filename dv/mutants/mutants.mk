# MUTANTS
MUTANT_JOBS ?= $(shell nproc)

.PHONY: mutants
mutants:
	@dv/mutants/run.sh -j $(MUTANT_JOBS)
