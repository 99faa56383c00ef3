# Exclusive-monitor unit test, in the full and the layout build

EXCL_TB     := dv/unit/excl
EXCL_SEEDS  := $(or $(SEEDS),1)
EXCL_CFLAGS := -CFLAGS "-I$(abspath dv/unit/common) -I$(abspath $(EXCL_TB))"
EXCL_SRC    := rtl/pkg/mxl_pkg.sv rtl/excl/mxl_excl_monitor.sv $(EXCL_TB)/tb_excl.sv \
               $(abspath $(EXCL_TB)/tb_excl.cpp)
EXCL_DEPS   := $(EXCL_SRC) $(wildcard $(EXCL_TB)/*.h dv/unit/common/*.h)

UNIT_TESTS += excl excl_layout

# $(1) test name, $(2) extra Verilator flags
define excl_test
.PHONY: bench-$(1) test-$(1)
$(BUILD)/unit/$(1)/Vtb_excl: $(EXCL_DEPS)
	mkdir -p $$(@D)
	$(VERILATOR) $(VFLAGS_TB) $$(@D) --top-module tb_excl $(EXCL_CFLAGS) $(2) $(EXCL_SRC) -o Vtb_excl

bench-$(1): $(BUILD)/unit/$(1)/Vtb_excl

test-$(1): $(BUILD)/unit/$(1)/Vtb_excl
	for seed in $(EXCL_SEEDS); do \
	  $$(call run_limited,$(BUILD)/unit/$(1)/Vtb_excl +verilator+rand+reset+2 +verilator+seed+$$$$seed) || exit 1; \
	done
endef

$(eval $(call excl_test,excl,))
$(eval $(call excl_test,excl_layout,+define+MXL_LAYOUT))
