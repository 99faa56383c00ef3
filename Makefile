# Build, lint and test entry points

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= 2
SEEDS     ?= 1
REGRESS_SEEDS ?= 2 3

export BUILD VERILATOR JOBS

FULL_F   := rtl/mxl_full.f
LAYOUT_F := rtl/mxl_layout.f
TOP      := mxl_top

# An empty JOBS lets each Verilator build take its compile jobs from the
# caller's job server instead of starting its own.
VJOBS := $(if $(JOBS),-j $(JOBS))

# C++ optimization for model and harness alike. The slow-path files of the
# top model compile no faster at -O0 than at -O1, so one level serves both.
VOPT ?= -O1

# Verilator flags shared by every testbench. Output groups are off because
# Verilator would concatenate its files into groups set by the job count, and
# one changed file or another JOBS value would then miss ccache for the group.
# The slow path adds -fno-var-tracking, which changes no code without -g, so
# that its precompiled header has a cache key of its own. With one key the
# header that finished last replaced the other in the cache, and every mutant
# copy rebuilt the fast-path files.
VFLAGS_TB := --cc --exe --build $(VJOBS) --assert --timing -Wno-fatal \
             --x-assign unique --x-initial unique -O2 --output-groups 0 -CFLAGS -std=c++17 \
             -MAKEFLAGS "OPT_FAST=$(VOPT) 'OPT_SLOW=$(VOPT) -fno-var-tracking' OPT_GLOBAL=$(VOPT)" \
             --Mdir
include $(wildcard dv/coverage/flags.mk)

# CCACHE
# Objects are cached inside the build tree, so a clean clone with an empty
# HOME works. Paths under the base directory are hashed relative to the
# compile directory, which lets a mutant copy reuse the objects of its
# unmodified bench.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR

# ccache hashes the locale variables. Python sets LC_CTYPE in the C locale,
# which made every compile under the mutant script miss the cache, so it is
# told to leave the locale alone.
export PYTHONCOERCECLOCALE := 0

# Runs one bench command under a wall-clock limit. The limit only ends a hung
# run and says so, because the bench's own cycle watchdog is its check.
RUN_LIMIT ?= 600
define run_limited
{ timeout $(RUN_LIMIT) $(1); status=$$?; \
  [ $$status -ne 124 ] || echo "wall-clock time-out after $(RUN_LIMIT) s: $(1)"; \
  [ $$status -eq 0 ]; }
endef

UNIT_TESTS :=
TOP_TESTS  :=
# Unit runs on fixed seeds and configurations of their own, which make regress leaves out
UNIT_FIXED :=

.PHONY: all ci lint lint-verilator lint-slang test elab regress clean
all: lint test elab

include $(sort $(wildcard dv/unit/*/unit.mk))
include $(wildcard dv/top/top.mk)
include $(wildcard model/model.mk)
include $(wildcard syn/syn.mk)
include $(wildcard scripts/mutants.mk)
include $(wildcard dv/formal/formal.mk)
include $(wildcard dv/netlist/netlist.mk)
include $(wildcard dv/coverage/coverage.mk)

# The CI command. Every check runs under the caller's job server, with the
# top bench and the slice bench first because the longest runs wait on them.
# The long top-level runs follow, then the proofs and the mutant rows.
# Coverage is merged from the runs of make test, so it adds only its report.
ci: $(TOP_COV_BIN) $(SLICE_BIN) lint-verilator-full elab-full $(TOP_LONG) formal mutants-check mutants \
    test coverage lint elab

# LINT
# Each build is its own target, so that the four checks run side by side.
.PHONY: lint-verilator-full lint-verilator-layout lint-slang-full lint-slang-layout
lint: lint-verilator lint-slang
lint-verilator: lint-verilator-full lint-verilator-layout
lint-slang: lint-slang-full lint-slang-layout

lint-verilator-full lint-verilator-layout: lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f rtl/mxl_$*.f

# Unused signals are left to Verilator's UNUSED checks, whose waivers carry
# their reasons, so slang does not report them a second time.
lint-slang-full lint-slang-layout: lint-slang-%:
	$(SLANG) --top $(TOP) -f rtl/mxl_$*.f -Weverything -Wno-unused -Werror --quiet

# TESTS
test: $(addprefix test-,$(UNIT_TESTS)) $(addprefix test-,$(TOP_TESTS))

# REGRESSION
# Outside CI. Every test runs on the seeds that CI leaves out, with the top
# bench's plain build, and the sweeps that CI cuts to a window run over their
# full range on seed 1 as well.
REGRESS_GOALS := $(addprefix test-,$(filter-out $(UNIT_FIXED),$(UNIT_TESTS)) $(TOP_TESTS))

regress:
	$(MAKE) --no-print-directory $(REGRESS_GOALS) $(TOP_REGRESS) \
	  SEEDS="$(REGRESS_SEEDS)" TOP_MEASURE_SEEDS="$(REGRESS_SEEDS)" COV_SEEDS= \
	  TOP_PLUSARGS="$(strip $(TOP_PLUSARGS) $(TOP_FULL_SWEEP))"

# ELABORATION
.PHONY: elab-full elab-layout
elab: elab-full elab-layout

elab-full elab-layout: elab-%:
	mkdir -p $(BUILD)/elab
	bash scripts/elab.sh rtl/mxl_$*.f $(TOP) $(BUILD)/elab/$*

clean:
	rm -rf $(BUILD)
