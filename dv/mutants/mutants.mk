# MUTANTS
# Planted faults run in copies under build/mutants, never in this tree.
MUTANT_JOBS  ?= $(shell nproc)
MUTANT_UNITS := spad cmdproc dma store dispatch pe fire merge ingest

.PHONY: mutants mutants-check mutants-prove $(addprefix mutants-,$(MUTANT_UNITS))

# Under make -j the runs take their job slots from make, so -j only bounds them, and they wait for
# the tests, which the coverage runs wait for too.
mutants: | $(filter test,$(MAKECMDGOALS))
	$(call phase,mutants,begin)
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) PYTHON=$(PYTHON)
	$(call phase,mutants,end)

mutants-check:
	$(PYTHON) dv/mutants/run.py --check

# Equivalence proofs of the survivors in dv/mutants/equivalent.tsv alone
mutants-prove:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) --proofs

$(addprefix mutants-,$(MUTANT_UNITS)): mutants-%:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) --unit $* PYTHON=$(PYTHON)
