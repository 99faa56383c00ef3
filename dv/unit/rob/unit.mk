UNIT_TESTS += rob

ROB_RTL := rtl/pkg/mxl_pkg.sv rtl/common/mxl_ram_pkg.sv rtl/common/mxl_rr_arb.sv \
           rtl/common/mxl_ram_array.sv rtl/common/mxl_ram_1r1w.sv \
           rtl/common/mxl_ram_1r1w_tiles.sv rtl/common/mxl_ram_1r1w_macro.sv rtl/ingress/mxl_rob.sv

.PHONY: test-rob

test-rob:
	mkdir -p $(BUILD)/unit/rob
	$(VERILATOR) $(VFLAGS_TB) $(BUILD)/unit/rob --top-module tb_rob \
	  -CFLAGS -I$(CURDIR)/dv/unit/ingress -CFLAGS -I$(CURDIR)/dv/common \
	  $(ROB_RTL) dv/unit/rob/tb_rob.sv dv/unit/rob/rob_tb.cpp dv/common/mxl_ram_dpi.cpp \
	  -o Vrob_tb
	$(BUILD)/unit/rob/Vrob_tb +verilator+rand+reset+2 +verilator+seed+7
