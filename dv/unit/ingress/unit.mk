UNIT_TESTS += burst_split ingress

INGRESS_RTL := rtl/pkg/mxl_pkg.sv rtl/common/mxl_ram_pkg.sv rtl/common/mxl_fifo.sv \
               rtl/common/mxl_rr_arb.sv rtl/common/mxl_ram_array.sv rtl/common/mxl_ram_1r1w.sv \
               rtl/common/mxl_ram_1r1w_tiles.sv rtl/common/mxl_ram_1r1w_macro.sv \
               rtl/ingress/mxl_burst_split.sv rtl/ingress/mxl_rob.sv rtl/ingress/mxl_ingress.sv

.PHONY: test-burst_split test-ingress

test-burst_split:
	mkdir -p $(BUILD)/unit/burst_split
	$(VERILATOR) $(VFLAGS_TB) $(BUILD)/unit/burst_split --top-module mxl_burst_split \
	  -CFLAGS -I$(CURDIR)/dv/unit/ingress \
	  rtl/pkg/mxl_pkg.sv rtl/ingress/mxl_burst_split.sv dv/unit/ingress/split_tb.cpp \
	  -o Vsplit_tb
	$(BUILD)/unit/burst_split/Vsplit_tb +verilator+rand+reset+2 +verilator+seed+1

test-ingress:
	mkdir -p $(BUILD)/unit/ingress
	$(VERILATOR) $(VFLAGS_TB) $(BUILD)/unit/ingress --top-module tb_ingress \
	  -CFLAGS -I$(CURDIR)/dv/unit/ingress -CFLAGS -I$(CURDIR)/dv/common \
	  $(INGRESS_RTL) dv/unit/ingress/tb_ingress.sv dv/unit/ingress/ingress_tb.cpp \
	  dv/common/mxl_ram_dpi.cpp -o Vingress_tb
	$(BUILD)/unit/ingress/Vingress_tb +verilator+rand+reset+2 +verilator+seed+11
	$(BUILD)/unit/ingress/Vingress_tb +verilator+rand+reset+2 +verilator+seed+12 +hash_plain
	$(BUILD)/unit/ingress/Vingress_tb +verilator+rand+reset+2 +verilator+seed+13 +prefetch
