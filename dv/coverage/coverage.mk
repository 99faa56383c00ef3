COV_DAT      := $(MXL_COVERAGE_DIR)
COV_DIR      := $(BUILD)/coverage
COV_REPORT   := $(COV_DIR)/report.txt
COV_VERILATOR_COVERAGE ?= verilator_coverage

# RUNS
# The measurements run like the checks, because line and branch counters
# change no cycle of the model. Only the full build is measured, so the
# layout variants of the unit benches stay out.
COV_TOP   ?= $(TOP_CHECKS) $(TOP_MEASURES)
COV_SLICE ?= $(SLICE_TESTS)
COV_UNIT  ?= secded fifo skid arb rst_sync ram ram_tiled excl burst_split ingress mem_port prefetch rob xbar

# The report merges the first seed of every run, as it always has. A unit
# bench without a test plusarg is named "run", and these two keep their own
# seeds.
COV_UNIT_DAT_ingress := ingress.run.11 ingress.run.12 ingress.run.13
COV_UNIT_DAT_rob     := rob.run.7

COV_EXPECT := $(foreach test,$(COV_TOP),top.$(test).1.dat) \
              $(foreach test,$(COV_SLICE),slice.$(test).1.dat \
                $(foreach seed,$(filter-out 1,$(SLICE_SEEDS_$(test))),slice.$(test).$(seed).dat)) \
              $(foreach test,$(CTRL_TESTS),ctrl_full.$(test).1.dat) \
              $(foreach unit,$(COV_UNIT),$(addsuffix .dat,$(or $(COV_UNIT_DAT_$(unit)),$(unit).run.1)))

# The runs are the tests themselves, so make ci runs each of them once
COV_GOALS := $(addprefix test-top_,$(COV_TOP)) $(addprefix test-slice_,$(COV_SLICE)) test-ctrl \
             $(addprefix test-,$(COV_UNIT))

# A change of the cover modules rebuilds every measured bench
COV_BENCHES := $(TOP_COV_BIN) $(SLICE_BIN) $(CTRL_DIR)/full/Vtb_ctrl $(SPLIT_BIN) $(INGRESS_BIN) $(ROB_BIN) \
               $(BUILD)/unit/ram_tiled/Vtb_ram \
               $(foreach unit,secded fifo skid arb rst_sync ram excl mem_port prefetch xbar,$(BUILD)/unit/$(unit)/Vtb_$(unit))
$(COV_BENCHES): $(COV_SRC)

# Benches that coverage does not measure keep the plain flags
$(SLICE_LAYOUT_BIN) $(CTRL_DIR)/layout/Vtb_ctrl $(TOP_DOUBLE_BIN) $(SLICE_SMOKE_BIN) \
  $(NETLIST_RTL_BIN): VFLAGS_TB := $(VFLAGS_PLAIN)

COV_LAYOUT_ONLY :=

.PHONY: coverage coverage-report

coverage: $(COV_GOALS)
	$(MAKE) --no-print-directory coverage-report

# Merges the data files of the last runs and writes the tables. The report
# runs after a failed merge too, so that it names the missing files.
coverage-report:
	mkdir -p $(COV_DIR)
	rm -f $(COV_DIR)/merged.dat
	status=0; \
	$(COV_VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat \
	  $(wildcard $(addprefix $(COV_DAT)/,$(COV_EXPECT))) || status=1; \
	python3 dv/coverage/cov_report.py --merged $(COV_DIR)/merged.dat --dat-dir $(COV_DAT) \
	  --expect "$(strip $(COV_EXPECT))" --exclusions dv/coverage/exclusions.tsv \
	  --plan doc/test_plan.rst --filelist $(FULL_F) --out $(COV_REPORT) \
	  --layout-only "$(COV_LAYOUT_ONLY)" || status=1; \
	[ $$status -eq 0 ] || echo "coverage: FAIL, see the lines above and $(COV_REPORT)"; \
	exit $$status
