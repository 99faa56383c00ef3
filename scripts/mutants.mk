# Mutant runs of the drawn table
.PHONY: mutants
mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs $(MUTANT_JOBS)

MUTANT_JOBS ?= 4

# Every slice test in one target, so that a slice row names the whole suite
.PHONY: test-slice_all
test-slice_all: $(addprefix test-slice_,$(SLICE_TESTS))
