COV_DIR      := $(BUILD)/coverage
COV_DAT      := $(abspath $(COV_DIR))/dat
COV_REPORT   := $(COV_DIR)/report.txt
COV_FLAGS    := --coverage-line --coverage-user
COV_SRC      := $(abspath dv/coverage/mxl_cov_pkg.sv $(filter-out %_pkg.sv,$(sort $(wildcard dv/coverage/*.sv))) \
                  dv/coverage/mxl_cov_dump.cpp)
COV_VERILATOR_COVERAGE ?= verilator_coverage

# The measurements run like the checks, because line and branch counters
# change no cycle of the model.
COV_TOP   ?= $(TOP_CHECKS) $(TOP_MEASURES)
COV_SLICE ?= $(SLICE_TESTS)

# The longest runs start first
COV_LONG  := duel_fitting_stream perf_hit_bw perf_miss_bw perf_mixed_rw

# Every run leaves one data file, named bench.test.seed.dat
COV_EXPECT := $(foreach test,$(COV_TOP),top.$(test).1.dat) \
              $(foreach test,$(COV_SLICE),slice.$(test).1.dat \
                $(foreach seed,$(filter-out 1,$(SLICE_SEEDS_$(test))),slice.$(test).$(seed).dat))

COV_MAKE := MXL_COVERAGE_DIR=$(COV_DAT) $(MAKE) --no-print-directory BUILD=$(COV_DIR) \
            TOP_SEEDS=1 SEEDS=1 MXL_COVERAGE_BUILD=1

# The sub-make sees the benches with the counters and the dump module added
ifdef MXL_COVERAGE_BUILD
VFLAGS_TB := $(patsubst --Mdir,$(COV_FLAGS) $(COV_SRC) --Mdir,$(VFLAGS_TB))
$(TOP_BIN) $(SLICE_BIN): $(COV_SRC)
endif

.PHONY: coverage coverage-benches coverage-report

# Benches are built one after the other, only those with tests in the list,
# and at most two tests run at once
coverage-benches:
	$(if $(strip $(COV_SLICE)),$(COV_MAKE) $(COV_DIR)/unit/slice/Vmxl_slice_tb)
	$(if $(strip $(COV_TOP)),$(COV_MAKE) $(COV_DIR)/top/Vmxl_tb)

coverage: coverage-benches
	rm -rf $(COV_DAT)
	mkdir -p $(COV_DAT)
	status=0; \
	$(COV_MAKE) -k -j 2 $(addprefix test-top_,$(filter $(COV_LONG),$(COV_TOP))) \
	  $(addprefix test-slice_,$(COV_SLICE)) $(addprefix test-top_,$(filter-out $(COV_LONG),$(COV_TOP))) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	[ $$status -eq 0 ] || echo "coverage: FAIL, see the lines above and $(COV_REPORT)"; \
	exit $$status

# Merges the data files of the last run and writes the tables
coverage-report:
	$(COV_VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(wildcard $(COV_DAT)/*.dat)
	python3 dv/coverage/cov_report.py --merged $(COV_DIR)/merged.dat --dat-dir $(COV_DAT) \
	  --expect "$(strip $(COV_EXPECT))" --exclusions dv/coverage/exclusions.tsv \
	  --plan doc/test_plan.rst --filelist $(FULL_F) --out $(COV_REPORT)
