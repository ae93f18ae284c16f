# planted RTL faults from dv/mutants/table.tsv, each run on its own copy of rtl/
MUTANT_JOBS ?= 2
MUTANT_TIMEOUT ?= 900

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
