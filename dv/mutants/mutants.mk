# Mutation testing

MUTANT_DIR := $(BUILD)/qa/mutants
MUTANT_UNITS ?=

.PHONY: mutants mutants-relocate

# Units whose own test does not build or pass yet are left out until it does
mutants:
	python3 dv/mutants/run.py --only-passing --jobs $(JOBS) --work $(MUTANT_DIR) $(MUTANT_UNITS)

mutants-relocate:
	python3 dv/mutants/run.py --relocate
