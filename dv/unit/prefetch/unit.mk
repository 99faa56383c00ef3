# Stream-prefetcher unit test, in the full and the layout build

PREFETCH_TB     := dv/unit/prefetch
PREFETCH_SEEDS  := $(or $(SEEDS),1 2 3)
PREFETCH_CFLAGS := -CFLAGS "-I$(abspath dv/unit/common) -I$(abspath $(PREFETCH_TB))"
PREFETCH_SRC    := rtl/pkg/mxl_pkg.sv rtl/prefetch/mxl_prefetch.sv $(PREFETCH_TB)/tb_prefetch.sv \
                   $(abspath $(PREFETCH_TB)/tb_prefetch.cpp)

UNIT_TESTS += prefetch prefetch_layout

.PHONY: test-prefetch test-prefetch_layout

# $(1) test name, $(2) extra Verilator flags
define prefetch_test
	mkdir -p $(BUILD)/unit/$(1)
	$(VERILATOR) $(VFLAGS_TB) $(BUILD)/unit/$(1) --top-module tb_prefetch $(PREFETCH_CFLAGS) $(2) \
	  $(PREFETCH_SRC) -o Vtb_prefetch
	for seed in $(PREFETCH_SEEDS); do \
	  $(BUILD)/unit/$(1)/Vtb_prefetch +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
endef

test-prefetch:
	$(call prefetch_test,prefetch,)

test-prefetch_layout:
	$(call prefetch_test,prefetch_layout,+define+MXL_LAYOUT)
