# Top-level testbench: one Verilated model of mxl_top, one binary, a test per plusarg

TOP_TB      := dv/top
TOP_DIR     := $(BUILD)/top
TOP_BIN     := $(TOP_DIR)/Vmxl_tb
TOP_COV_DIR := $(BUILD)/coverage/top
TOP_COV_BIN := $(TOP_COV_DIR)/Vmxl_tb
TOP_KNOWN   := $(TOP_TB)/known_failures.txt
TOP_SEEDS   := $(SEEDS)
TOP_MEASURE_SEEDS ?= 1
# Extra plusargs for every run, for example +pf_ctrl=28672
TOP_PLUSARGS ?=
TOP_RUN     := TOP_PLUSARGS="$(TOP_PLUSARGS)" sh $(TOP_TB)/run_test.sh

TOP_CHECKS  := smoke single_miss bursts wrap_midline collide rw_same_line victim_read same_set \
               mshr_full_same_id fill_error_merge memory_errors write_starvation backpressure \
               reset_mid_traffic first_cycle exclusive workloads random registers \
               victim_reread same_set_random same_set_collide burst_forms same_id_slices_mshr_full \
               merge_fill_slverr excl_basic excl_race backpressure_one_port reset_first_cycle \
               reset_during_init hash_mode \
               ecc_single ecc_double_dirty ecc_double_clean invariants
TOP_CHECKS  += counters counters_prefetch merge_fill_slverr_many dirty_victim_poison \
               irq_ecc_corrected irq_ecc_clean_uncorr irq_ecc_dirty_uncorr irq_poison_read irq_poison_full \
               irq_tag_parity irq_fill_resp irq_write_thru_resp irq_write_back_resp irq_maint_done \
               reset_access_in_reset reset_clears_state invariants_clean quota_limit trim_shrink \
               trim_quota
TOP_CHECKS  += ecc_dirty_victim duel_fitting_stream
TOP_MAINT   := maint_partition_stream maint_range_race maint_set_way_reserved maint_wbb_full \
               maint_reset_mid_walk maint_start_busy maint_evict_after_pass maint_trim_mask \
               maint_wb_error maint_wake maint_trim_quota maint_range_large
TOP_CHECKS  += $(TOP_MAINT)
TOP_CHECKS  += bresp_other_ids bresp_same_id
TOP_CHECKS  += merge_many_writes errlog_latency ecc_halves_random outstanding_limit fill_half_error
TOP_CHECKS  += ecc_read_write_behind ecc_dirty_whole_half_write
TOP_CHECKS  += errlog_record_fields errlog_slices_flood errlog_irq_flood errlog_count_saturate \
               errlog_clear_under_flood
TOP_CHECKS  += errlog_write_back_behind_reads errlog_write_back_beside_reads errlog_quiet_slice_bound \
               errlog_reset_record errlog_clean_write_back_behind_reads
TOP_CHECKS  += clean_with_wbb_pending maint_invalidate quota_edge scrub_under_miss poison \
               lowpri_prefetch_hit write_ack_flood write_ack_flood_r_held quota_zero_prefetch \
               counters_silent_maint maint_wake_restart trim_pending_order way_disable_writes \
               registers_maint poison_merge_excl ecc_dirty_clean scrub_double_bit scrub_error_record \
               way_disable_pending_fill maint_pending_fill errlog_flood prefetch_address_ends \
               reset_mid_trim poison_range_walk
TOP_CHECKS  += outstanding_reads outstanding_writes outstanding_mixed outstanding_exclusive quota_tag_parity \
               duel_fitting_stream_pf_off
TOP_CHECKS  += set_streams set_pair_idle set_line_two_ports set_exclusive_pairs set_queue_full_late_data \
               set_backpressure range_hold_hits set_reset_full_queue \
               set_one_port_writes set_writes_slow_memory set_replay_flood
TOP_CHECKS  += bresp_worst_piece cache_hints prefetch_controls mem_w_held_other_ports mem_aw_held_other_ports \
               miss_critical_half prefetch_streams_dropped maint_operands_copied excl_read_error trim_status_rules \
               counter_wait_states prefetch_stream_steps
TOP_CHECKS  += fill_race_partial fill_race_full fill_race_halves fill_race_backpressure fill_race_errors
TOP_CHECKS  += mem_read_full_write_queue
TOP_CHECKS  += mem_read_beside_write_backs
TOP_CHECKS  += prefetch_throttle_credits prefetch_demand_wait
TOP_CHECKS  += review_read_behind_write review_read_behind_full_wbb review_read_mshrs_busy
TOP_CHECKS  += hash_procedure_prefetch hash_procedure_traffic prefetch_fill_error_silent prefetch_fill_error_merged
TOP_MEASURES := perf_latency perf_hit_bw perf_hit_bw_one perf_miss_bw perf_mixed_rw perf_write_bw \
                perf_port_slice_rate

TOP_SV      := $(TOP_TB)/mxl_tb.sv
# Every harness file of the folder, so that a new test file needs no edit here
TOP_CPP     := $(abspath $(sort $(wildcard $(TOP_TB)/tb_*.cpp)) dv/common/mxl_ram_dpi.cpp)
TOP_HDR     := $(wildcard $(TOP_TB)/*.h)
TOP_MODELS  := $(sort $(wildcard dv/models/*.sv))
# The MSHR checkers of the formal proofs, bound into every slice
TOP_BINDS   := dv/formal/mshr/mxl_mshr_checker.sv dv/formal/mshr/mxl_mshr_wlist_checker.sv \
               dv/formal/mshr/mxl_mshr_bind.sv
# The slice units stay modules, so that the eight slices share their code
TOP_VLT     := dv/common/mxl_slice_units.vlt
# Prefetch sends at every ingress, seen by the prefetch tests
TOP_BINDS   += $(TOP_TB)/mxl_tb_ingress_probe.sv
TOP_CFLAGS  := -CFLAGS "-I$(abspath $(TOP_TB)) -I$(abspath dv/common)"

TOP_TESTS += $(addprefix top_,$(TOP_CHECKS) $(TOP_MEASURES))

.PHONY: $(addprefix test-top_,$(TOP_CHECKS) $(TOP_MEASURES)) top-harness

TOP_SRC := $(shell sed -n 's/^\([^+].*\.sv\)$$/\1/p' $(FULL_F) 2>/dev/null) $(TOP_VLT) $(TOP_MODELS) $(TOP_BINDS) $(TOP_SV) \
           $(TOP_CPP) $(TOP_HDR)

# Two builds of one bench. The runs of the seeds in COV_SEEDS take the build
# with coverage counters, which is about 1.8 times slower, and the other seeds
# take the plain build, so CI builds only the first.
$(TOP_BIN): VFLAGS_TB := $(VFLAGS_PLAIN)
$(TOP_BIN) $(TOP_COV_BIN): $(TOP_SRC)
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TB) $(@D) --top-module mxl_tb $(TOP_CFLAGS) \
	  $(TOP_VLT) -f $(FULL_F) $(TOP_MODELS) $(TOP_BINDS) $(TOP_SV) $(TOP_CPP) -o Vmxl_tb

# Every top-level test, and any group of them, runs on the builds its seeds
# take. These targets have no recipe, so that a mutant row of the bench can
# start as soon as the bench is built.
TOP_BENCHES := $(if $(filter $(COV_SEEDS),$(TOP_SEEDS)),$(TOP_COV_BIN)) \
               $(if $(filter-out $(COV_SEEDS),$(TOP_SEEDS)),$(TOP_BIN))
.PHONY: $(addprefix bench-top_,$(TOP_CHECKS) $(TOP_MEASURES) maint_all)
$(addprefix bench-top_,$(TOP_CHECKS) $(TOP_MEASURES) maint_all): $(TOP_BENCHES)

# SWEEPS
# CI runs these cut to the part that holds their checks, the fill races over
# a window of offsets and the dueling runs without the fitting class alone.
# make regress adds the plusarg below, which runs them in full.
TOP_SWEEPS     := fill_race_partial fill_race_full fill_race_halves fill_race_backpressure fill_race_errors \
                  duel_fitting_stream duel_fitting_stream_pf_off
TOP_FULL_SWEEP := +full_sweep=1

# Checks run on every seed of TOP_SEEDS from random initial state. Each seed
# is a job of its own, so that the seeds of a long test run side by side. The
# sweeps also have a run on seed 1 whatever the seeds, for the full range in
# make regress.
TOP_SEED_RUNS := $(sort $(foreach test,$(TOP_CHECKS),$(addprefix seed-top_$(test).,$(TOP_SEEDS))) \
                   $(addprefix seed-top_,$(addsuffix .1,$(TOP_SWEEPS))))
TOP_COV_RUNS  := $(filter $(addprefix %.,$(COV_SEEDS)),$(TOP_SEED_RUNS))
TOP_REGRESS   := $(addprefix seed-top_,$(addsuffix .1,$(TOP_SWEEPS)))
.PHONY: $(TOP_SEED_RUNS)

$(TOP_COV_RUNS): seed-top_%: $(TOP_COV_BIN)
	$(TOP_RUN) $(TOP_COV_BIN) $(basename $*) $(subst .,,$(suffix $*)) $(TOP_KNOWN) $(TOP_DIR)/logs

$(filter-out $(TOP_COV_RUNS),$(TOP_SEED_RUNS)): seed-top_%: $(TOP_BIN)
	$(TOP_RUN) $(TOP_BIN) $(basename $*) $(subst .,,$(suffix $*)) $(TOP_KNOWN) $(TOP_DIR)/logs

$(addprefix test-top_,$(TOP_CHECKS)): test-top_%: $(addprefix seed-top_%.,$(TOP_SEEDS))

# Measurements run on seed 1 unless TOP_MEASURE_SEEDS lists others, and print
# their figures against the targets
TOP_MEASURE_BIN := $(if $(filter 1,$(COV_SEEDS)),$(TOP_COV_BIN),$(TOP_BIN))
$(addprefix test-top_,$(TOP_MEASURES)): test-top_%: $(TOP_MEASURE_BIN)
	$(TOP_RUN) $(TOP_MEASURE_BIN) $* "$(TOP_MEASURE_SEEDS)" $(TOP_KNOWN) $(TOP_DIR)/logs measure

# Runs of a minute or more, which the CI command starts ahead of the others
TOP_LONG := $(foreach test,$(TOP_SWEEPS),$(addprefix seed-top_$(test).,$(TOP_SEEDS))) test-top_perf_hit_bw

# Every maintenance test in one target, so that a maintenance mutant row names them all
.PHONY: test-top_maint_all
test-top_maint_all: $(addprefix test-top_,$(TOP_MAINT))

# HARNESS SELF-TEST
# The harness runs against a pass-through test double of the top, so that
# agents, checkers, memory models and reference model can be debugged alone.
# It is not part of make test and never stands in for the top.
TOP_DOUBLE_DIR   := $(BUILD)/top_double
TOP_DOUBLE_BIN   := $(TOP_DOUBLE_DIR)/Vmxl_tb
# The double has no exclusive monitor, so the exclusive tests do not run on it.
TOP_DOUBLE_TESTS := smoke bursts wrap_midline collide rw_same_line backpressure random workloads \
                    memory_errors reset_mid_traffic first_cycle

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
