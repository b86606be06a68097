# Mutant runs: every row of the table, or only the rows of the units in ci_units.txt

BUILD ?= build
PYTHON ?= python3
MUTANT_JOBS ?= 2

.PHONY: mutants mutants-ci

mutants:
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants --jobs $(MUTANT_JOBS)

# CI builds the copies with each test's own flags, because the reduction unit's testbench,
# which holds four lanes, ran past its time limit when compiled at -O0
mutants-ci:
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  --units-file dv/mutants/ci_units.txt --optimized
