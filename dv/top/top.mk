# Top-level testbench: one Verilated model of mxl_top, one binary, a test per plusarg

TOP_TB      := dv/top
TOP_DIR     := $(BUILD)/top
TOP_BIN     := $(TOP_DIR)/Vmxl_tb
TOP_KNOWN   := $(TOP_TB)/known_failures.txt
TOP_SEEDS   := 1 2 3
TOP_RUN     := sh $(TOP_TB)/run_test.sh

TOP_CHECKS  := smoke single_miss bursts wrap_midline collide rw_same_line victim_read same_set \
               mshr_full_same_id fill_error_merge memory_errors write_starvation backpressure \
               reset_mid_traffic first_cycle exclusive workloads random registers \
               victim_reread same_set_random same_set_collide burst_forms same_id_slices_mshr_full \
               merge_fill_slverr excl_basic excl_race backpressure_one_port reset_first_cycle \
               reset_during_init hash_mode \
               ecc_single ecc_double_dirty ecc_double_clean invariants
TOP_MAINT   := maint_partition_stream maint_range_race maint_set_way_reserved maint_wbb_full \
               maint_reset_mid_walk maint_start_busy maint_evict_after_pass maint_trim_mask \
               maint_wb_error maint_wake maint_trim_quota
TOP_CHECKS  += $(TOP_MAINT)
TOP_CHECKS  += bresp_other_ids bresp_same_id
TOP_MEASURES := perf_latency perf_hit_bw perf_hit_bw_one perf_miss_bw

TOP_SV      := $(TOP_TB)/mxl_tb.sv
TOP_CPP     := $(abspath $(addprefix $(TOP_TB)/,tb_axi.cpp tb_ref.cpp tb_mem.cpp tb_agent.cpp \
                 tb_env.cpp tb_ram.cpp tb_traffic.cpp tb_tests.cpp tb_tests_corner.cpp tb_tests_maint.cpp \
                 tb_tests_bresp.cpp tb_main.cpp) dv/common/mxl_ram_dpi.cpp)
TOP_HDR     := $(wildcard $(TOP_TB)/*.h)
TOP_MODELS  := $(sort $(wildcard dv/models/*.sv))
TOP_CFLAGS  := -CFLAGS "-I$(abspath $(TOP_TB)) -I$(abspath dv/common)"

TOP_TESTS += $(addprefix top_,$(TOP_CHECKS) $(TOP_MEASURES))

.PHONY: $(addprefix test-top_,$(TOP_CHECKS) $(TOP_MEASURES)) \
        $(addprefix bench-top_,$(TOP_CHECKS) $(TOP_MEASURES)) top-harness

$(TOP_BIN): $(shell sed -n 's/^\([^+].*\.sv\)$$/\1/p' $(FULL_F) 2>/dev/null) $(TOP_MODELS) $(TOP_SV) \
            $(TOP_CPP) $(TOP_HDR)
	mkdir -p $(TOP_DIR)
	$(VERILATOR) $(VFLAGS_TB) $(TOP_DIR) --top-module mxl_tb $(TOP_CFLAGS) \
	  -f $(FULL_F) $(TOP_MODELS) $(TOP_SV) $(TOP_CPP) -o Vmxl_tb

$(addprefix bench-top_,$(TOP_CHECKS) $(TOP_MEASURES)): $(TOP_BIN)

# Checks run on every seed of TOP_SEEDS from random initial state
$(addprefix test-top_,$(TOP_CHECKS)): test-top_%: $(TOP_BIN)
	$(TOP_RUN) $(TOP_BIN) $* "$(TOP_SEEDS)" $(TOP_KNOWN) $(TOP_DIR)/logs

# Measurements run once and print their figures against the targets
$(addprefix test-top_,$(TOP_MEASURES)): test-top_%: $(TOP_BIN)
	$(TOP_RUN) $(TOP_BIN) $* 1 $(TOP_KNOWN) $(TOP_DIR)/logs

# Every maintenance test in one target, so that a maintenance mutant row names them all
.PHONY: test-top_maint_all
test-top_maint_all: $(addprefix test-top_,$(TOP_MAINT))

# HARNESS SELF-TEST
# The harness runs against a pass-through test double of the top, so that
# agents, checkers, memory models and reference model can be debugged alone.
# It is not part of make test and never stands in for the top.
TOP_DOUBLE_DIR   := $(TOP_DIR)/double
TOP_DOUBLE_BIN   := $(TOP_DOUBLE_DIR)/Vmxl_tb
TOP_DOUBLE_TESTS := smoke bursts wrap_midline collide rw_same_line backpressure random workloads \
                    memory_errors reset_mid_traffic first_cycle exclusive

$(TOP_DOUBLE_BIN): $(TOP_SV) $(TOP_TB)/mxl_tb_double.sv $(TOP_CPP) $(TOP_HDR)
	mkdir -p $(TOP_DOUBLE_DIR)
	$(VERILATOR) $(VFLAGS_TB) $(TOP_DOUBLE_DIR) --top-module mxl_tb $(TOP_CFLAGS) \
	  -CFLAGS -DMXL_TB_DOUBLE +define+MXL_TB_DUT=mxl_tb_double +incdir+rtl/pkg \
	  rtl/pkg/mxl_pkg.sv rtl/common/mxl_sync_cell.sv rtl/common/mxl_rst_sync.sv \
	  $(TOP_TB)/mxl_tb_double.sv $(TOP_SV) $(TOP_CPP) -o Vmxl_tb

top-harness: $(TOP_DOUBLE_BIN)
	for test in $(TOP_DOUBLE_TESTS); do \
	  $(TOP_RUN) $(TOP_DOUBLE_BIN) $$test "$(TOP_SEEDS)" /dev/null $(TOP_DOUBLE_DIR)/logs || exit 1; \
	done
