# Memory-port unit test, in the full and the layout build

MEM_PORT_TB     := dv/unit/mem_port
MEM_PORT_SEEDS  := $(or $(SEEDS),1)
MEM_PORT_CFLAGS := -CFLAGS "-I$(abspath dv/unit/common) -I$(abspath dv/unit/xbar)"
MEM_PORT_SRC    := rtl/pkg/mxl_pkg.sv rtl/common/mxl_fifo.sv rtl/common/mxl_skid.sv \
                   rtl/common/mxl_rr_arb.sv rtl/mem/mxl_mem_write.sv rtl/mem/mxl_mem_port.sv \
                   $(MEM_PORT_TB)/tb_mem_port.sv \
                   $(abspath $(MEM_PORT_TB)/tb_mem_port.cpp)
MEM_PORT_DEPS   := $(MEM_PORT_SRC) $(wildcard dv/unit/common/*.h dv/unit/xbar/*.h)

UNIT_TESTS += mem_port mem_port_layout

# $(1) test name, $(2) extra Verilator flags
define mem_port_test
.PHONY: bench-$(1) test-$(1)
$(BUILD)/unit/$(1)/Vtb_mem_port: $(MEM_PORT_DEPS)
	mkdir -p $$(@D)
	$(VERILATOR) $(VFLAGS_TB) $$(@D) --top-module tb_mem_port $(MEM_PORT_CFLAGS) $(2) \
	  $(MEM_PORT_SRC) -o Vtb_mem_port

bench-$(1): $(BUILD)/unit/$(1)/Vtb_mem_port

test-$(1): $(BUILD)/unit/$(1)/Vtb_mem_port
	for seed in $(MEM_PORT_SEEDS); do \
	  $$(call run_limited,$(BUILD)/unit/$(1)/Vtb_mem_port +verilator+rand+reset+2 +verilator+seed+$$$$seed) || exit 1; \
	done
endef

$(eval $(call mem_port_test,mem_port,))
$(eval $(call mem_port_test,mem_port_layout,+define+MXL_LAYOUT))
