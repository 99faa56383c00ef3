COMMON_TB     := dv/unit/common
COMMON_RTL    := rtl/common
COMMON_MODELS := dv/models
COMMON_SEEDS  := $(or $(SEEDS),1)
COMMON_RUN    := +verilator+rand+reset+2
COMMON_CFLAGS := -CFLAGS "-I$(abspath $(COMMON_TB)) -I$(abspath dv/common)"

COMMON_RAM_SRC := $(addprefix $(COMMON_RTL)/,mxl_ram_pkg.sv mxl_ram_array.sv \
                    mxl_ram_sp_macro.sv mxl_ram_1r1w_macro.sv mxl_ram_sp_tiles.sv \
                    mxl_ram_1r1w_tiles.sv mxl_ram_sp.sv mxl_ram_1r1w.sv)
COMMON_MACRO_SRC := $(sort $(wildcard $(COMMON_MODELS)/*.sv))

UNIT_TESTS += secded fifo skid arb rst_sync ram ram_tiled ram_elab

# Builds a testbench: $(1) test name, $(2) top module, $(3) sources, $(4) extra flags
define common_build
	mkdir -p $(BUILD)/unit/$(1)
	$(VERILATOR) $(VFLAGS_TB) $(BUILD)/unit/$(1) --top-module $(2) $(COMMON_CFLAGS) $(4) \
	  $(3) -o V$(2)
endef

# Runs a testbench once per seed and stops at the first failure
define common_run
	for seed in $(COMMON_SEEDS); do \
	  $(BUILD)/unit/$(1)/V$(2) $(COMMON_RUN) +verilator+seed+$$seed || exit 1; \
	done
endef

.PHONY: $(addprefix test-,secded fifo skid arb rst_sync ram ram_tiled ram_elab)

test-secded:
	python3 scripts/gen_secded.py --check
	$(call common_build,secded,tb_secded,$(COMMON_RTL)/mxl_secded_pkg.sv \
	  $(COMMON_RTL)/mxl_secded_enc.sv $(COMMON_RTL)/mxl_secded_dec.sv \
	  $(COMMON_TB)/tb_secded.sv $(abspath $(COMMON_TB)/tb_secded.cpp),)
	$(call common_run,secded,tb_secded)

test-fifo:
	$(call common_build,fifo,tb_fifo,$(COMMON_RTL)/mxl_fifo.sv $(COMMON_TB)/tb_fifo.sv \
	  $(abspath $(COMMON_TB)/tb_fifo.cpp),)
	$(call common_run,fifo,tb_fifo)

test-skid:
	$(call common_build,skid,tb_skid,$(COMMON_RTL)/mxl_skid.sv $(COMMON_TB)/tb_skid.sv \
	  $(abspath $(COMMON_TB)/tb_skid.cpp),)
	$(call common_run,skid,tb_skid)

test-arb:
	$(call common_build,arb,tb_arb,$(COMMON_RTL)/mxl_rr_arb.sv $(COMMON_TB)/tb_arb.sv \
	  $(abspath $(COMMON_TB)/tb_arb.cpp),)
	$(call common_run,arb,tb_arb)

test-rst_sync:
	$(call common_build,rst_sync,tb_rst_sync,$(COMMON_RTL)/mxl_sync_cell.sv \
	  $(COMMON_RTL)/mxl_rst_sync.sv $(COMMON_TB)/tb_rst_sync.sv \
	  $(abspath $(COMMON_TB)/tb_rst_sync.cpp),)
	$(call common_run,rst_sync,tb_rst_sync)

# Behavioural model of every RAM wrapper, with testbench access through DPI-C
test-ram:
	$(call common_build,ram,tb_ram,$(COMMON_RAM_SRC) $(COMMON_TB)/tb_ram.sv \
	  $(abspath $(COMMON_TB)/tb_ram.cpp) $(abspath dv/common/mxl_ram_dpi.cpp),)
	$(call common_run,ram,tb_ram)

# The macro tiling that synthesis reads, on the macro models, under the same traffic
test-ram_tiled:
	$(call common_build,ram_tiled,tb_ram,$(COMMON_RAM_SRC) $(COMMON_MACRO_SRC) \
	  $(COMMON_TB)/tb_ram.sv $(abspath $(COMMON_TB)/tb_ram.cpp),-DSYNTHESIS -CFLAGS -DMXL_TILED)
	$(call common_run,ram_tiled,tb_ram)

# Yosys elaborates the tiling of the key shapes with the macros as black boxes
test-ram_elab:
	mkdir -p $(BUILD)/unit/ram_elab
	bash $(COMMON_TB)/ram_elab.sh $(BUILD)/unit/ram_elab $(COMMON_RAM_SRC) -- $(COMMON_MACRO_SRC)
