# Build, lint and test entry points

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= 2
SEEDS     ?= 1 2 3

export BUILD VERILATOR JOBS

FULL_F   := rtl/mxl_full.f
LAYOUT_F := rtl/mxl_layout.f
TOP      := mxl_top

# Verilator flags shared by every testbench
VFLAGS_TB := --cc --exe --build -j $(JOBS) --assert --timing -Wno-fatal \
             --x-assign unique --x-initial unique -O2 \
             -CFLAGS "-O1 -std=c++17" --Mdir

UNIT_TESTS :=
TOP_TESTS  :=

.PHONY: all ci lint lint-verilator lint-slang test elab clean
all: lint test elab

# The CI command: every check of a landing, one after the other, each
# running its own targets in parallel under the caller's -j
ci:
	$(MAKE) lint
	$(MAKE) test
	$(MAKE) elab
	$(MAKE) mutants

include $(sort $(wildcard dv/unit/*/unit.mk))
include $(wildcard dv/top/top.mk)
include $(wildcard model/model.mk)
include $(wildcard syn/syn.mk)
include $(wildcard scripts/mutants.mk)

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(FULL_F)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(LAYOUT_F)

# Unused signals are left to Verilator's UNUSED checks, whose waivers carry
# their reasons, so slang does not report them a second time.
lint-slang:
	$(SLANG) --top $(TOP) -f $(FULL_F) -Weverything -Wno-unused -Werror --quiet
	$(SLANG) --top $(TOP) -f $(LAYOUT_F) -Weverything -Wno-unused -Werror --quiet

# TESTS
test: $(addprefix test-,$(UNIT_TESTS)) $(addprefix test-,$(TOP_TESTS))

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	bash scripts/elab.sh $(FULL_F) $(TOP) $(BUILD)/elab/full
	bash scripts/elab.sh $(LAYOUT_F) $(TOP) $(BUILD)/elab/layout

clean:
	rm -rf $(BUILD)
