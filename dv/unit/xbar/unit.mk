# Crossbar unit test, in the full and the layout build

XBAR_TB     := dv/unit/xbar
XBAR_SEEDS  := $(or $(SEEDS),1)
XBAR_CFLAGS := -CFLAGS "-I$(abspath dv/unit/common) -I$(abspath $(XBAR_TB))"
XBAR_SRC    := rtl/pkg/mxl_pkg.sv rtl/common/mxl_fifo.sv \
               rtl/common/mxl_rr_arb.sv rtl/xbar/mxl_xbar.sv $(XBAR_TB)/tb_xbar.sv \
               $(abspath $(XBAR_TB)/tb_xbar.cpp)

UNIT_TESTS += xbar xbar_layout

.PHONY: test-xbar test-xbar_layout

# $(1) test name, $(2) extra Verilator flags
define xbar_test
	mkdir -p $(BUILD)/unit/$(1)
	$(VERILATOR) $(VFLAGS_TB) $(BUILD)/unit/$(1) --top-module tb_xbar $(XBAR_CFLAGS) $(2) \
	  $(XBAR_SRC) -o Vtb_xbar
	for seed in $(XBAR_SEEDS); do \
	  $(BUILD)/unit/$(1)/Vtb_xbar +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
endef

test-xbar:
	$(call xbar_test,xbar,)

test-xbar_layout:
	$(call xbar_test,xbar_layout,+define+MXL_LAYOUT)
