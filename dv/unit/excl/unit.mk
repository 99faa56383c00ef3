# Exclusive-monitor unit test, in the full and the layout build

EXCL_TB     := dv/unit/excl
EXCL_SEEDS  := $(or $(SEEDS),1)
EXCL_CFLAGS := -CFLAGS "-I$(abspath dv/unit/common) -I$(abspath $(EXCL_TB))"
EXCL_SRC    := rtl/pkg/mxl_pkg.sv rtl/excl/mxl_excl_monitor.sv $(EXCL_TB)/tb_excl.sv \
               $(abspath $(EXCL_TB)/tb_excl.cpp)

UNIT_TESTS += excl excl_layout

.PHONY: test-excl test-excl_layout

# $(1) test name, $(2) extra Verilator flags
define excl_test
	mkdir -p $(BUILD)/unit/$(1)
	$(VERILATOR) $(VFLAGS_TB) $(BUILD)/unit/$(1) --top-module tb_excl $(EXCL_CFLAGS) $(2) \
	  $(EXCL_SRC) -o Vtb_excl
	for seed in $(EXCL_SEEDS); do \
	  $(BUILD)/unit/$(1)/Vtb_excl +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
endef

test-excl:
	$(call excl_test,excl,)

test-excl_layout:
	$(call excl_test,excl_layout,+define+MXL_LAYOUT)
