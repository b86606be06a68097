# Mutant runs: every row of the table, or only the rows of the units in ci_units.txt

BUILD ?= build
PYTHON ?= python3
MUTANT_JOBS ?= 2
# further options of dv/mutants/run.py, such as --ids M001,M005 for a few rows
MUTANT_FLAGS ?=

.PHONY: mutants mutants-ci

mutants:
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants --jobs $(MUTANT_JOBS) $(MUTANT_FLAGS)

mutants-ci:
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  --units-file dv/mutants/ci_units.txt $(MUTANT_FLAGS)
