# MUTANTS
MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants mutant-proofs
mutants:
	@dv/mutants/run.sh -j $(MUTANT_JOBS)

# Equivalence proofs of the rows marked equivalent, outside CI
mutant-proofs:
	@dv/mutants/run.sh -j $(MUTANT_JOBS) --proofs
