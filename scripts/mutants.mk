# Mutant runs of the drawn table
.PHONY: mutants
mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs $(MUTANT_JOBS)

MUTANT_JOBS ?= 4
