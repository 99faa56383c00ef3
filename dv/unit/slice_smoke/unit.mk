# Smoke test of one full-size slice
UNIT_TESTS += slice_smoke

SLICE_SMOKE_DIR  := $(BUILD)/unit/slice_smoke
SLICE_SMOKE_SRCS := rtl/pkg/mxl_pkg.sv \
                    rtl/common/mxl_ram_pkg.sv \
                    rtl/common/mxl_secded_pkg.sv \
                    rtl/common/mxl_fifo.sv \
                    rtl/common/mxl_rr_arb.sv \
                    rtl/common/mxl_ram_array.sv \
                    rtl/common/mxl_ram_sp_macro.sv \
                    rtl/common/mxl_ram_sp_tiles.sv \
                    rtl/common/mxl_ram_sp.sv \
                    rtl/common/mxl_ram_1r1w_macro.sv \
                    rtl/common/mxl_ram_1r1w_tiles.sv \
                    rtl/common/mxl_ram_1r1w.sv \
                    rtl/common/mxl_secded_enc.sv \
                    rtl/common/mxl_secded_dec.sv \
                    rtl/slice/mxl_slice_pkg.sv \
                    rtl/slice/mxl_tag_array.sv \
                    rtl/slice/mxl_nru.sv \
                    rtl/slice/mxl_victim_sel.sv \
                    rtl/slice/mxl_quota.sv \
                    rtl/slice/mxl_poison.sv \
                    rtl/slice/mxl_duel.sv \
                    rtl/slice/mxl_ecc_retry.sv \
                    rtl/slice/mxl_scrub.sv \
                    rtl/slice/mxl_verdicts.sv \
                    rtl/slice/mxl_replay_queue.sv \
                    rtl/slice/mxl_rsp_queue.sv \
                    rtl/slice/mxl_wdata_buf.sv \
                    rtl/slice/mxl_mshr_fill.sv \
                    rtl/slice/mxl_mshr_file.sv \
                    rtl/slice/mxl_mshr_wlist.sv \
                    rtl/slice/mxl_wbb.sv \
                    rtl/slice/mxl_wpt.sv \
                    rtl/slice/mxl_slice_mem.sv \
                    rtl/slice/mxl_data_store.sv \
                    rtl/slice/mxl_data_check.sv \
                    rtl/slice/mxl_data_sched.sv \
                    rtl/slice/mxl_slice_decide.sv \
                    rtl/slice/mxl_slice_err_log.sv \
                    rtl/slice/mxl_slice_events.sv \
                    rtl/slice/mxl_slice_lookup.sv \
                    rtl/slice/mxl_slice_source.sv \
                    rtl/slice/mxl_slice_pipe.sv \
                    rtl/slice/mxl_slice_walk.sv \
                    rtl/slice/mxl_slice_walk_decide.sv \
                    rtl/slice/mxl_slice_miss.sv \
                    rtl/slice/mxl_slice_data.sv \
                    rtl/slice/mxl_slice.sv

SLICE_SMOKE_BIN  := $(SLICE_SMOKE_DIR)/slice_smoke

.PHONY: bench-slice_smoke test-slice_smoke

$(SLICE_SMOKE_BIN): $(SLICE_SMOKE_SRCS) dv/unit/slice_smoke/slice_smoke.cpp dv/common/mxl_ram_dpi.cpp \
                    $(wildcard dv/common/*.h)
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TB) $(@D) --top-module mxl_slice -o slice_smoke \
	    -CFLAGS -I$(CURDIR)/dv/common $(SLICE_SMOKE_SRCS) \
	    $(CURDIR)/dv/unit/slice_smoke/slice_smoke.cpp $(CURDIR)/dv/common/mxl_ram_dpi.cpp

bench-slice_smoke: $(SLICE_SMOKE_BIN)

test-slice_smoke: $(SLICE_SMOKE_BIN)
	$(call run_limited,$(SLICE_SMOKE_BIN) +seed=1)
	$(call run_limited,$(SLICE_SMOKE_BIN) +seed=2 +fill_errors=7)
	$(call run_limited,$(SLICE_SMOKE_BIN) +seed=3 +ops=8000)
