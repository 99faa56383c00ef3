# Smoke test of one full-size slice
UNIT_TESTS += slice_smoke
UNIT_FIXED += slice_smoke

SLICE_SMOKE_DIR  := $(BUILD)/unit/slice_smoke
# Same file list as the slice bench
SLICE_SMOKE_SRCS := $(SLICE_RTL)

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
