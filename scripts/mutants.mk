# MUTANTS
# One target per table row, each after the unmodified bench of its test, so
# that a mutant copy compiles only the files its one-line change touches.
MUTANT_DIR   := $(abspath $(BUILD))/mutants
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_ROWS  := $(shell awk -F'\t' '/^M[0-9]/ {print $$1 ":" $$8}' $(MUTANT_TABLE))

# Rows of the slowest benches start first
MUTANT_LONG  := top_maint_all slice_all
MUTANT_ORDER := $(filter $(addprefix %:,$(MUTANT_LONG)),$(MUTANT_ROWS)) \
                $(filter-out $(addprefix %:,$(MUTANT_LONG)),$(MUTANT_ROWS))
MUTANT_IDS   := $(foreach row,$(MUTANT_ORDER),$(firstword $(subst :, ,$(row))))

define mutant_rule
.PHONY: mutant-$(1)
mutant-$(1): bench-$(2)
	python3 scripts/mutants.py one --build $(MUTANT_DIR) --ids $(1)
endef
$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_rule,$(word 1,$(subst :, ,$(row))),$(word 2,$(subst :, ,$(row))))))

# Every row's old text must stand on its recorded file and line
.PHONY: mutants-check
mutants-check:
	python3 scripts/mutants.py check

.PHONY: mutants
mutants: $(addprefix mutant-,$(MUTANT_IDS))
	python3 scripts/mutants.py report --build $(MUTANT_DIR)

# Every slice test in one target, so that a slice row names the whole suite
.PHONY: test-slice_all bench-slice_all
test-slice_all: $(addprefix test-slice_,$(SLICE_TESTS))
bench-slice_all: $(SLICE_BIN)
