# Crossbar unit test, in the full and the layout build

XBAR_TB     := dv/unit/xbar
XBAR_SEEDS  := $(or $(SEEDS),1)
XBAR_CFLAGS := -CFLAGS "-I$(abspath dv/unit/common) -I$(abspath $(XBAR_TB))"
XBAR_SRC    := rtl/pkg/mxl_pkg.sv rtl/common/mxl_fifo.sv \
               rtl/common/mxl_rr_arb.sv rtl/xbar/mxl_xbar.sv $(XBAR_TB)/tb_xbar.sv \
               $(abspath $(XBAR_TB)/tb_xbar.cpp)
XBAR_DEPS   := $(XBAR_SRC) $(wildcard dv/unit/common/*.h $(XBAR_TB)/*.h)

UNIT_TESTS += xbar xbar_layout

# $(1) test name, $(2) extra Verilator flags
define xbar_test
.PHONY: bench-$(1) test-$(1)
$(BUILD)/unit/$(1)/Vtb_xbar: $(XBAR_DEPS)
	mkdir -p $$(@D)
	$(VERILATOR) $(VFLAGS_TB) $$(@D) --top-module tb_xbar $(XBAR_CFLAGS) $(2) $(XBAR_SRC) -o Vtb_xbar

bench-$(1): $(BUILD)/unit/$(1)/Vtb_xbar

test-$(1): $(BUILD)/unit/$(1)/Vtb_xbar
	for seed in $(XBAR_SEEDS); do \
	  $$(call run_limited,$(BUILD)/unit/$(1)/Vtb_xbar +verilator+rand+reset+2 +verilator+seed+$$$$seed) || exit 1; \
	done
endef

$(eval $(call xbar_test,xbar,))
$(eval $(call xbar_test,xbar_layout,+define+MXL_LAYOUT))
