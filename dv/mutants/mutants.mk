# Mutant runs: every row of the table, or only the rows of the units in ci_units.txt

BUILD ?= build
PYTHON ?= python3
MUTANT_JOBS ?= 2

.PHONY: mutants mutants-ci

mutants:
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants --jobs $(MUTANT_JOBS)

mutants-ci:
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  --units-file dv/mutants/ci_units.txt
