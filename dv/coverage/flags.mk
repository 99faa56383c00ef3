# COVERAGE BUILD
# Read ahead of the benches, because some of them copy VFLAGS_TB when their
# rules are made. The benches that make coverage measures carry the counters
# and the cover modules, and their test runs leave the coverage data, so
# coverage needs no run of its own. The top bench has a plain build as well,
# whose runs are faster, for the seeds outside COV_SEEDS. The slow path is
# compiled at -O0 and split into functions of at most 4,000 statements,
# because gcc at -O1 spent more than 45 minutes on each of the two functions
# that register the top bench's points.
COV_FLAGS := --coverage-line --coverage-user --output-split-cfuncs 4000
COV_SRC   := $(abspath dv/common/mxl_slice_units.vlt dv/coverage/mxl_cov_pkg.sv $(filter-out %_pkg.sv,$(sort $(wildcard dv/coverage/*.sv))) \
               dv/coverage/mxl_cov_dump.cpp)

VFLAGS_PLAIN := $(VFLAGS_TB)
VFLAGS_TB    := $(patsubst --Mdir,$(COV_FLAGS) $(COV_SRC) --Mdir,$(VFLAGS_TB))
VFLAGS_TB    := $(subst 'OPT_SLOW=$(VOPT) ,'OPT_SLOW=-O0 ,$(VFLAGS_TB))

COV_SEEDS ?= 1

# Runs leave their data here, one file per bench, test and seed
export MXL_COVERAGE_DIR := $(abspath $(BUILD))/dat
