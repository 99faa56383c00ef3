UNIT_TESTS += burst_split ingress
UNIT_FIXED += burst_split ingress

INGRESS_RTL := rtl/pkg/mxl_pkg.sv rtl/common/mxl_ram_pkg.sv rtl/common/mxl_fifo.sv \
               rtl/common/mxl_rr_arb.sv rtl/common/mxl_ram_array.sv rtl/common/mxl_ram_1r1w.sv \
               rtl/common/mxl_ram_1r1w_tiles.sv rtl/common/mxl_ram_1r1w_macro.sv \
               rtl/ingress/mxl_burst_split.sv rtl/ingress/mxl_ingress_queue.sv rtl/ingress/mxl_rob_write.sv rtl/ingress/mxl_rob.sv \
               rtl/ingress/mxl_ingress_write.sv rtl/ingress/mxl_ingress.sv
INGRESS_HDR := $(wildcard dv/unit/ingress/*.h dv/common/*.h)
SPLIT_BIN   := $(BUILD)/unit/burst_split/Vsplit_tb
INGRESS_BIN := $(BUILD)/unit/ingress/Vingress_tb

.PHONY: bench-burst_split bench-ingress test-burst_split test-ingress

$(SPLIT_BIN): rtl/pkg/mxl_pkg.sv rtl/ingress/mxl_burst_split.sv dv/unit/ingress/split_tb.cpp $(INGRESS_HDR)
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TB) $(@D) --top-module mxl_burst_split \
	  -CFLAGS -I$(CURDIR)/dv/unit/ingress \
	  rtl/pkg/mxl_pkg.sv rtl/ingress/mxl_burst_split.sv dv/unit/ingress/split_tb.cpp \
	  -o Vsplit_tb

$(INGRESS_BIN): $(INGRESS_RTL) dv/unit/ingress/tb_ingress.sv dv/unit/ingress/ingress_tb.cpp \
                dv/common/mxl_ram_dpi.cpp $(INGRESS_HDR)
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TB) $(@D) --top-module tb_ingress \
	  -CFLAGS -I$(CURDIR)/dv/unit/ingress -CFLAGS -I$(CURDIR)/dv/common \
	  $(INGRESS_RTL) dv/unit/ingress/tb_ingress.sv dv/unit/ingress/ingress_tb.cpp \
	  dv/common/mxl_ram_dpi.cpp -o Vingress_tb

bench-burst_split: $(SPLIT_BIN)
bench-ingress: $(INGRESS_BIN)

test-burst_split: $(SPLIT_BIN)
	$(call run_limited,$(SPLIT_BIN) +verilator+rand+reset+2 +verilator+seed+1)

test-ingress: $(INGRESS_BIN)
	$(call run_limited,$(INGRESS_BIN) +verilator+rand+reset+2 +verilator+seed+11)
	$(call run_limited,$(INGRESS_BIN) +verilator+rand+reset+2 +verilator+seed+12 +hash_plain)
	$(call run_limited,$(INGRESS_BIN) +verilator+rand+reset+2 +verilator+seed+13 +prefetch)
