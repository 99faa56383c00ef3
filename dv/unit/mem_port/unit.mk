# Memory-port unit test, in the full and the layout build

MEM_PORT_TB     := dv/unit/mem_port
MEM_PORT_SEEDS  := $(or $(SEEDS),1)
MEM_PORT_CFLAGS := -CFLAGS "-I$(abspath dv/unit/common) -I$(abspath dv/unit/xbar)"
MEM_PORT_SRC    := rtl/pkg/mxl_pkg.sv rtl/common/mxl_fifo.sv rtl/common/mxl_skid.sv \
                   rtl/common/mxl_rr_arb.sv rtl/mem/mxl_mem_port.sv $(MEM_PORT_TB)/tb_mem_port.sv \
                   $(abspath $(MEM_PORT_TB)/tb_mem_port.cpp)

UNIT_TESTS += mem_port mem_port_layout

.PHONY: test-mem_port test-mem_port_layout

# $(1) test name, $(2) extra Verilator flags
define mem_port_test
	mkdir -p $(BUILD)/unit/$(1)
	$(VERILATOR) $(VFLAGS_TB) $(BUILD)/unit/$(1) --top-module tb_mem_port $(MEM_PORT_CFLAGS) $(2) \
	  $(MEM_PORT_SRC) -o Vtb_mem_port
	for seed in $(MEM_PORT_SEEDS); do \
	  $(BUILD)/unit/$(1)/Vtb_mem_port +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
endef

test-mem_port:
	$(call mem_port_test,mem_port,)

test-mem_port_layout:
	$(call mem_port_test,mem_port_layout,+define+MXL_LAYOUT)
