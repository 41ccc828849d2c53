# MUTANTS
# Planted faults run in copies under build/mutants, never in this tree.
MUTANT_JOBS  ?= $(shell nproc)
MUTANT_UNITS := spad cmdproc dma store dispatch pe fire merge ingest

.PHONY: mutants mutants-check mutants-prove $(addprefix mutants-,$(MUTANT_UNITS))

mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) PYTHON=$(PYTHON)

mutants-check:
	$(PYTHON) dv/mutants/run.py --check

# Equivalence proofs of the survivors in dv/mutants/equivalent.tsv alone
mutants-prove:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) --proofs

$(addprefix mutants-,$(MUTANT_UNITS)): mutants-%:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) --unit $* PYTHON=$(PYTHON)
