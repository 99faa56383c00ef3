UNIT_TESTS += rob
UNIT_FIXED += rob

ROB_RTL := rtl/pkg/mxl_pkg.sv rtl/common/mxl_ram_pkg.sv rtl/common/mxl_rr_arb.sv \
           rtl/common/mxl_ram_array.sv rtl/common/mxl_ram_1r1w.sv \
           rtl/common/mxl_ram_1r1w_tiles.sv rtl/common/mxl_ram_1r1w_macro.sv rtl/ingress/mxl_rob_write.sv \
           rtl/ingress/mxl_rob.sv
ROB_CHECK := dv/formal/rob/mxl_rob_checker.sv dv/formal/rob/mxl_rob_bind.sv
ROB_BIN := $(BUILD)/unit/rob/Vrob_tb

.PHONY: bench-rob test-rob

$(ROB_BIN): $(ROB_RTL) $(ROB_CHECK) dv/unit/rob/tb_rob.sv dv/unit/rob/rob_tb.cpp dv/common/mxl_ram_dpi.cpp \
            $(wildcard dv/unit/ingress/*.h dv/common/*.h)
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TB) $(@D) --top-module tb_rob \
	  -CFLAGS -I$(CURDIR)/dv/unit/ingress -CFLAGS -I$(CURDIR)/dv/common \
	  $(ROB_RTL) $(ROB_CHECK) dv/unit/rob/tb_rob.sv dv/unit/rob/rob_tb.cpp dv/common/mxl_ram_dpi.cpp \
	  -o Vrob_tb

bench-rob: $(ROB_BIN)

test-rob: $(ROB_BIN)
	$(call run_limited,$(ROB_BIN) +verilator+rand+reset+2 +verilator+seed+7)
