SLICE_TB    := dv/unit/slice
SLICE_DIR   := $(BUILD)/unit/slice
SLICE_BIN   := $(SLICE_DIR)/Vmxl_slice_tb
SLICE_KNOWN := $(SLICE_TB)/known_failures.txt
SLICE_SEEDS := $(or $(SEEDS),1)

SLICE_TESTS := basic_read_write random_mixed random_hash_plain random_backpressure random_noalloc \
               random_checked errors_fill_and_write_through exclusive_verdicts stress_mshr_full \
               stress_wbb_full stress_replay_full victim_just_moved_to_wbb two_misses_one_set \
               read_races_prefetch_fill read_races_failed_fill failed_prefetch_fill_logging \
               write_behind_read_same_line wbb_freed_at_w_accept \
               victim_read_after_partial_write victim_read_after_fill write_merge_after_install writes_around_fill_beats \
               write_pending_b_during_lookup \
               partial_write_merged_into_fill_that_returns_slverr partition_way_mask \
               reset_mid_traffic ecc_single_bit ecc_double_bit_clean ecc_double_bit_dirty ecc_dirty_victim \
               ecc_tag_parity clean_uncorrectable_write_behind events_hit_miss_evict error_flood \
               replay_full_behind_ecc_retry quota_own_lines quota_back_to_back \
               poison_table_full insertion_policies rsp_queue_slow_port \
               writes_merged_into_pending_line writes_merged_many_into_pending_line merged_write_store_full \
               scrub_single_bit scrub_double_bit \
               scrub_races_writes scrub_rate quota_after_tag_parity prefetch_drops error_log_two_uncorrectable error_log_two_bad_tags \
               read_beside_write_mixed write_after_read_same_half partial_write_beside_read_mixed \
               write_whole_beside_victim exclusive_verdicts_table_full write_beats_alternate_ready \
               write_beats_paired_ready read_miss_beside_held_writes write_back_rate \
               input_queue_aging

# The layout build (64 sets, one port) runs one random and two directed tests
SLICE_LAYOUT_DIR   := $(BUILD)/unit/slice_layout
SLICE_LAYOUT_BIN   := $(SLICE_LAYOUT_DIR)/Vmxl_slice_tb
SLICE_LAYOUT_TESTS := random_mixed ecc_single_bit merged_write_store_full

# Packages first, because Verilator reads the files in order
SLICE_PKG := rtl/pkg/mxl_pkg.sv $(sort $(wildcard rtl/common/*_pkg.sv rtl/slice/*_pkg.sv))
SLICE_RTL := $(SLICE_PKG) $(filter-out %_pkg.sv,$(sort $(wildcard rtl/common/*.sv rtl/slice/*.sv)))
SLICE_CHECK := dv/formal/mshr/mxl_mshr_checker.sv dv/formal/mshr/mxl_mshr_wlist_checker.sv \
               dv/formal/mshr/mxl_mshr_bind.sv
SLICE_CPP := $(abspath $(SLICE_TB)/slice_bench.cpp $(SLICE_TB)/slice_tests.cpp \
               $(wildcard dv/common/mxl_ram_dpi.cpp))
SLICE_INC := -CFLAGS "-I$(abspath $(SLICE_TB)) -I$(abspath dv/common)"

UNIT_TESTS += $(addprefix slice_,$(SLICE_TESTS)) $(addprefix slice_layout_,$(SLICE_LAYOUT_TESTS))

.PHONY: $(addprefix test-slice_,$(SLICE_TESTS)) $(addprefix test-slice_layout_,$(SLICE_LAYOUT_TESTS)) \
        $(addprefix bench-slice_,$(SLICE_TESTS)) $(addprefix bench-slice_layout_,$(SLICE_LAYOUT_TESTS))

$(SLICE_BIN): $(SLICE_RTL) $(SLICE_CHECK) $(SLICE_TB)/mxl_slice_tb.sv $(SLICE_CPP) $(SLICE_TB)/slice_bench.h
	mkdir -p $(SLICE_DIR)
	$(VERILATOR) $(VFLAGS_TB) $(SLICE_DIR) --top-module mxl_slice_tb $(SLICE_INC) \
	  $(SLICE_RTL) $(SLICE_CHECK) $(SLICE_TB)/mxl_slice_tb.sv $(SLICE_CPP) -o Vmxl_slice_tb

$(SLICE_LAYOUT_BIN): $(SLICE_RTL) $(SLICE_CHECK) $(SLICE_TB)/mxl_slice_tb.sv $(SLICE_CPP) $(SLICE_TB)/slice_bench.h
	mkdir -p $(SLICE_LAYOUT_DIR)
	$(VERILATOR) $(VFLAGS_TB) $(SLICE_LAYOUT_DIR) --top-module mxl_slice_tb $(SLICE_INC) \
	  +define+MXL_LAYOUT -CFLAGS -DMXL_LAYOUT \
	  $(SLICE_RTL) $(SLICE_CHECK) $(SLICE_TB)/mxl_slice_tb.sv $(SLICE_CPP) -o Vmxl_slice_tb

$(addprefix bench-slice_,$(SLICE_TESTS)): $(SLICE_BIN)
$(addprefix bench-slice_layout_,$(SLICE_LAYOUT_TESTS)): $(SLICE_LAYOUT_BIN)

# Seeds that once found a fault stay in the run
SLICE_SEEDS_errors_fill_and_write_through := 5
SLICE_SEEDS_exclusive_verdicts := 1
SLICE_SEEDS_stress_replay_full := 3

# Each test runs once per fixed seed; a test in the known-failure list
# reports its state and does not stop the run.
$(addprefix test-slice_,$(SLICE_TESTS)): test-slice_%: $(SLICE_BIN)
	for seed in $(SLICE_SEEDS) $(filter-out $(SLICE_SEEDS),$(SLICE_SEEDS_$*)); do \
	  sh $(SLICE_TB)/run_test.sh $(SLICE_BIN) $* $$seed $(SLICE_KNOWN) \
	    $(BUILD)/unit/slice_$*/seed$$seed.log || exit 1; \
	done

$(addprefix test-slice_layout_,$(SLICE_LAYOUT_TESTS)): test-slice_layout_%: $(SLICE_LAYOUT_BIN)
	for seed in $(SLICE_SEEDS); do \
	  sh $(SLICE_TB)/run_test.sh $(SLICE_LAYOUT_BIN) $* $$seed $(SLICE_KNOWN) \
	    $(BUILD)/unit/slice_layout_$*/seed$$seed.log layout_$* || exit 1; \
	done
