# Stream-prefetcher unit test, in the full and the layout build

PREFETCH_TB     := dv/unit/prefetch
PREFETCH_SEEDS  := $(or $(SEEDS),1 2 3)
PREFETCH_CFLAGS := -CFLAGS "-I$(abspath dv/unit/common) -I$(abspath $(PREFETCH_TB))"
PREFETCH_SRC    := rtl/pkg/mxl_pkg.sv rtl/prefetch/mxl_prefetch.sv $(PREFETCH_TB)/tb_prefetch.sv \
                   $(abspath $(PREFETCH_TB)/tb_prefetch.cpp)
PREFETCH_DEPS   := $(PREFETCH_SRC) $(wildcard dv/unit/common/*.h $(PREFETCH_TB)/*.h)

UNIT_TESTS += prefetch prefetch_layout

# $(1) test name, $(2) extra Verilator flags
define prefetch_test
.PHONY: bench-$(1) test-$(1)
$(BUILD)/unit/$(1)/Vtb_prefetch: $(PREFETCH_DEPS)
	mkdir -p $$(@D)
	$(VERILATOR) $(VFLAGS_TB) $$(@D) --top-module tb_prefetch $(PREFETCH_CFLAGS) $(2) \
	  $(PREFETCH_SRC) -o Vtb_prefetch

bench-$(1): $(BUILD)/unit/$(1)/Vtb_prefetch

test-$(1): $(BUILD)/unit/$(1)/Vtb_prefetch
	for seed in $(PREFETCH_SEEDS); do \
	  $$(call run_limited,$(BUILD)/unit/$(1)/Vtb_prefetch +verilator+rand+reset+2 +verilator+seed+$$$$seed) || exit 1; \
	done
endef

$(eval $(call prefetch_test,prefetch,))
$(eval $(call prefetch_test,prefetch_layout,+define+MXL_LAYOUT))
