COV_DIR      := $(BUILD)/coverage
COV_DAT      := $(abspath $(COV_DIR))/dat
COV_REPORT   := $(COV_DIR)/report.txt
COV_VERILATOR_COVERAGE ?= verilator_coverage
COV_JOBS     ?= 2

# RUNS
# The measurements run like the checks, because line and branch counters
# change no cycle of the model. Only the full build is measured, so the
# layout variants of the unit benches stay out.
COV_TOP   ?= $(TOP_CHECKS) $(TOP_MEASURES)
COV_SLICE ?= $(SLICE_TESTS)
COV_CTRL  ?= $(CTRL_TESTS)
COV_UNIT  ?= secded fifo skid arb rst_sync ram ram_tiled excl burst_split ingress mem_port prefetch rob xbar

# The longest runs start first
COV_LONG  := duel_fitting_stream perf_hit_bw perf_miss_bw perf_mixed_rw

# Every run leaves one data file, named bench.test.seed.dat. A unit bench
# without a test plusarg is named "run", and these two keep their own seeds.
COV_UNIT_DAT_ingress := ingress.run.11 ingress.run.12 ingress.run.13
COV_UNIT_DAT_rob     := rob.run.7

COV_EXPECT := $(foreach test,$(COV_TOP),top.$(test).1.dat) \
              $(foreach test,$(COV_SLICE),slice.$(test).1.dat \
                $(foreach seed,$(filter-out 1,$(SLICE_SEEDS_$(test))),slice.$(test).$(seed).dat)) \
              $(foreach test,$(COV_CTRL),ctrl_full.$(test).1.dat) \
              $(foreach unit,$(COV_UNIT),$(addsuffix .dat,$(or $(COV_UNIT_DAT_$(unit)),$(unit).run.1)))

COV_GOALS := $(addprefix test-top_,$(filter $(COV_LONG),$(COV_TOP))) \
             $(addprefix test-slice_,$(COV_SLICE)) $(addprefix cov-ctrl_,$(COV_CTRL)) \
             $(addprefix test-,$(COV_UNIT)) $(addprefix test-top_,$(filter-out $(COV_LONG),$(COV_TOP)))

# The sub-make takes its jobs from the caller's job server, or COV_JOBS
# without one
COV_MAKE := MXL_COVERAGE_DIR=$(COV_DAT) $(MAKE) --no-print-directory BUILD=$(COV_DIR) \
            TOP_SEEDS=1 SEEDS=1 MXL_COVERAGE_BUILD=1

# A change of the cover modules rebuilds every coverage bench
ifdef MXL_COVERAGE_BUILD
$(TOP_BIN) $(SLICE_BIN) $(CTRL_DIR)/full/Vtb_ctrl $(SPLIT_BIN) $(INGRESS_BIN) $(ROB_BIN) \
  $(BUILD)/unit/ram_tiled/Vtb_ram \
  $(foreach unit,secded fifo skid arb rst_sync ram excl mem_port prefetch xbar,$(BUILD)/unit/$(unit)/Vtb_$(unit)): $(COV_SRC)
endif
# The control bench runs its full build only
.PHONY: $(addprefix cov-ctrl_,$(CTRL_TESTS))
$(addprefix cov-ctrl_,$(CTRL_TESTS)): cov-ctrl_%: $(CTRL_DIR)/full/Vtb_ctrl
	sh $(CTRL_TB)/run_test.sh $< full $* 1 $(CTRL_KNOWN) $(CTRL_DIR)/full/$*.seed1.log

# CI PART
# The top bench's coverage build and runs cost more than the CI budget leaves
# for coverage, so make ci runs the slice and unit benches alone. The files
# and cover points that only the top bench reaches are then listed as not
# measured, and make coverage measures them. No unit bench reaches 64
# outstanding bursts or an aged crossbar grant, and the slice bench never
# holds a request in S0 by the same-set interlock or for replay room.
# The one-entry input skid serves slices with one source port, which only
# the layout build has.
COV_LAYOUT_ONLY := rtl/slice/mxl_slice_skid.sv

COV_TOP_ONLY := rtl/top/mxl_top.sv rtl/maint/mxl_maint.sv cp_maint_each_scope cp_pwr_down \
                cp_txn_limit cp_xbar_aged cp_same_set_interlock cp_replay_full

.PHONY: coverage coverage-ci coverage-report

coverage-ci:
	$(MAKE) --no-print-directory coverage COV_TOP=

coverage:
	rm -rf $(COV_DAT)
	mkdir -p $(COV_DAT)
	status=0; \
	$(COV_MAKE) -k $(if $(filter -j%,$(MAKEFLAGS)),,-j $(COV_JOBS)) $(COV_GOALS) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	[ $$status -eq 0 ] || echo "coverage: FAIL, see the lines above and $(COV_REPORT)"; \
	exit $$status

# Merges the data files of the last run and writes the tables. The report
# runs after a failed merge too, so that it names the missing files.
coverage-report:
	rm -f $(COV_DIR)/merged.dat
	status=0; \
	$(COV_VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(wildcard $(COV_DAT)/*.dat) || status=1; \
	python3 dv/coverage/cov_report.py --merged $(COV_DIR)/merged.dat --dat-dir $(COV_DAT) \
	  --expect "$(strip $(COV_EXPECT))" --exclusions dv/coverage/exclusions.tsv \
	  --plan doc/test_plan.rst --filelist $(FULL_F) --out $(COV_REPORT) \
	  --layout-only "$(COV_LAYOUT_ONLY)" \
	  $(if $(strip $(COV_TOP)),,--top-only "$(COV_TOP_ONLY)") || status=1; \
	exit $$status
