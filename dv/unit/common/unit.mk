COMMON_TB     := dv/unit/common
COMMON_RTL    := rtl/common
COMMON_MODELS := dv/models
COMMON_SEEDS  := $(or $(SEEDS),1)
COMMON_RUN    := +verilator+rand+reset+2
COMMON_CFLAGS := -CFLAGS "-I$(abspath $(COMMON_TB)) -I$(abspath dv/common)"
COMMON_HDR    := $(wildcard $(COMMON_TB)/*.h dv/common/*.h)

COMMON_RAM_SRC := $(addprefix $(COMMON_RTL)/,mxl_ram_pkg.sv mxl_ram_array.sv \
                    mxl_ram_sp_macro.sv mxl_ram_1r1w_macro.sv mxl_ram_sp_tiles.sv \
                    mxl_ram_1r1w_tiles.sv mxl_ram_sp.sv mxl_ram_1r1w.sv)
COMMON_MACRO_SRC := $(sort $(wildcard $(COMMON_MODELS)/*.sv))

UNIT_TESTS += secded fifo skid arb rst_sync ram ram_tiled ram_elab
UNIT_FIXED += ram_elab

# One bench per test, built once and run on every seed, stopping at the first
# failure: $(1) test name, $(2) top module, $(3) sources, $(4) extra flags
define common_test
.PHONY: bench-$(1) test-$(1)
$(BUILD)/unit/$(1)/V$(2): $(3) $(COMMON_HDR)
	mkdir -p $$(@D)
	$(VERILATOR) $(VFLAGS_TB) $$(@D) --top-module $(2) $(COMMON_CFLAGS) $(4) $(3) -o V$(2)

bench-$(1): $(BUILD)/unit/$(1)/V$(2)

test-$(1): $(BUILD)/unit/$(1)/V$(2)
	for seed in $(COMMON_SEEDS); do \
	  $$(call run_limited,$(BUILD)/unit/$(1)/V$(2) $(COMMON_RUN) +verilator+seed+$$$$seed) || exit 1; \
	done
endef

$(eval $(call common_test,secded,tb_secded,$(COMMON_RTL)/mxl_secded_pkg.sv \
  $(COMMON_RTL)/mxl_secded_enc.sv $(COMMON_RTL)/mxl_secded_dec.sv \
  $(COMMON_TB)/tb_secded.sv $(abspath $(COMMON_TB)/tb_secded.cpp),))
$(eval $(call common_test,fifo,tb_fifo,$(COMMON_RTL)/mxl_fifo.sv $(COMMON_TB)/tb_fifo.sv \
  $(abspath $(COMMON_TB)/tb_fifo.cpp),))
$(eval $(call common_test,skid,tb_skid,$(COMMON_RTL)/mxl_skid.sv $(COMMON_TB)/tb_skid.sv \
  $(abspath $(COMMON_TB)/tb_skid.cpp),))
$(eval $(call common_test,arb,tb_arb,$(COMMON_RTL)/mxl_rr_arb.sv $(COMMON_TB)/tb_arb.sv \
  $(abspath $(COMMON_TB)/tb_arb.cpp),))
$(eval $(call common_test,rst_sync,tb_rst_sync,$(COMMON_RTL)/mxl_sync_cell.sv \
  $(COMMON_RTL)/mxl_rst_sync.sv $(COMMON_TB)/tb_rst_sync.sv \
  $(abspath $(COMMON_TB)/tb_rst_sync.cpp),))

# Behavioural model of every RAM wrapper, with testbench access through DPI-C
$(eval $(call common_test,ram,tb_ram,$(COMMON_RAM_SRC) $(COMMON_TB)/tb_ram.sv \
  $(abspath $(COMMON_TB)/tb_ram.cpp) $(abspath dv/common/mxl_ram_dpi.cpp),))

# The macro tiling that synthesis reads, on the macro models, under the same traffic
$(eval $(call common_test,ram_tiled,tb_ram,$(COMMON_RAM_SRC) $(COMMON_MACRO_SRC) \
  $(COMMON_TB)/tb_ram.sv $(abspath $(COMMON_TB)/tb_ram.cpp),-DSYNTHESIS -CFLAGS -DMXL_TILED))

# The generated SECDED tables must match their generator
test-secded: secded-tables
.PHONY: secded-tables
secded-tables:
	python3 scripts/gen_secded.py --check

# Yosys elaborates the tiling of the key shapes with the macros as black boxes
.PHONY: bench-ram_elab test-ram_elab
bench-ram_elab:
test-ram_elab:
	mkdir -p $(BUILD)/unit/ram_elab
	bash $(COMMON_TB)/ram_elab.sh $(BUILD)/unit/ram_elab $(COMMON_RAM_SRC) -- $(COMMON_MACRO_SRC)
