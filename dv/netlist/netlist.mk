# NETLIST SIMULATION
# One testbench runs on the layout build's RTL in Verilator and on its
# synthesized netlist in Icarus. Icarus cannot read the RTL, whose package
# uses named assignment patterns.
NETLIST_TB      := dv/netlist
NETLIST_DIR     := $(BUILD)/netlist
NETLIST_SV      := $(NETLIST_TB)/mxl_netlist_tb.sv
NETLIST_MODELS  := $(sort $(wildcard dv/models/*.sv))
NETLIST_LAYOUT  := $(shell sed -n 's/^\([^+].*\.sv\)$$/\1/p' $(LAYOUT_F) 2>/dev/null)
NETLIST_SEED    ?= 1
IVERILOG        ?= iverilog
VVP             ?= vvp

# The netlist of make synth-layout, which is synthesized again when it is
# missing or older than the RTL. NETLIST= names another netlist of mxl_top.
NETLIST_SYNTH   := $(BUILD)/syn/results/asap7/mxl/layout/1_2_yosys.v
NETLIST         ?= $(NETLIST_SYNTH)
NETLIST_CELLS   := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                   $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

NETLIST_RTL_BIN := $(NETLIST_DIR)/rtl/Vmxl_netlist_tb
NETLIST_VVP     := $(NETLIST_DIR)/gate/mxl_netlist_tb.vvp

.PHONY: test-netlist_tb_rtl netlist-sim

# A run passes only when it exits cleanly and prints its PASS line
define netlist_run
mkdir -p $(NETLIST_DIR)/logs
$(call run_limited,$(2)) > $(NETLIST_DIR)/logs/$(1).log 2>&1; status=$$?; \
  tail -n 4 $(NETLIST_DIR)/logs/$(1).log; \
  [ $$status -eq 0 ] && grep -q '^PASS mxl_netlist_tb' $(NETLIST_DIR)/logs/$(1).log
endef

# RTL
$(NETLIST_RTL_BIN): $(NETLIST_LAYOUT) $(NETLIST_MODELS) $(NETLIST_SV) \
                    $(NETLIST_TB)/mxl_netlist_dut_rtl.sv dv/common/mxl_ram_dpi.cpp
	mkdir -p $(NETLIST_DIR)/rtl
	$(VERILATOR) --main $(VFLAGS_TB) $(NETLIST_DIR)/rtl --top-module mxl_netlist_tb \
	  -CFLAGS -I$(abspath dv/common) -f $(LAYOUT_F) $(NETLIST_MODELS) \
	  $(NETLIST_TB)/mxl_netlist_dut_rtl.sv $(NETLIST_SV) $(abspath dv/common/mxl_ram_dpi.cpp) \
	  -o Vmxl_netlist_tb

test-netlist_tb_rtl: $(NETLIST_RTL_BIN)
	$(call netlist_run,rtl,$(NETLIST_RTL_BIN) +verilator+rand+reset+2 +verilator+seed+$(NETLIST_SEED))

# NETLIST
$(NETLIST_SYNTH): $(NETLIST_LAYOUT)
	$(MAKE) synth-layout

$(NETLIST_VVP): $(NETLIST) $(NETLIST_MODELS) $(NETLIST_SV) $(NETLIST_TB)/mxl_netlist_dut_gate.sv
	test -s $(NETLIST)
	mkdir -p $(dir $@)
	$(IVERILOG) -g2012 -o $@ -s mxl_netlist_tb $(NETLIST_CELLS) $(NETLIST_MODELS) $(NETLIST) \
	  $(NETLIST_TB)/mxl_netlist_dut_gate.sv $(NETLIST_SV)

# Every flop starts unknown in Icarus, so the run also shows that reset
# clears every control output.
netlist-sim: RUN_LIMIT = 7200
netlist-sim: $(NETLIST_VVP)
	$(call netlist_run,gate,$(VVP) -n $(NETLIST_VVP))
