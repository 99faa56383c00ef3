CTRL_TB     := dv/unit/ctrl
CTRL_DIR    := $(BUILD)/unit/ctrl
CTRL_KNOWN  := $(CTRL_TB)/known_failures.txt
CTRL_SEEDS  := $(or $(SEEDS),1 2 3)
CTRL_TESTS  := reg_reset reg_identity reg_access reg_unaligned reg_unmapped cfg_broadcast init_done err_first_capture err_counts \
               err_unused_fields irq cnt_all_slices cnt_carry cnt_wrap cnt_clear cnt_capture maint_requests \
               maint_trims irq_maint maint_start random reset_mid_traffic reset_access

# Packages first, because Verilator reads the files in order
CTRL_RTL    := rtl/pkg/mxl_pkg.sv $(sort $(wildcard rtl/common/*_pkg.sv)) rtl/ctrl/mxl_ctrl_pkg.sv \
               $(filter-out %_pkg.sv,$(sort $(wildcard rtl/common/*.sv rtl/ctrl/*.sv)))
CTRL_CPP    := $(abspath $(CTRL_TB)/tb_ctrl.cpp)
CTRL_CFLAGS := -CFLAGS "-I$(abspath $(CTRL_TB)) -I$(abspath dv/unit/common) -I$(abspath sw)"
CTRL_DEPS   := $(CTRL_RTL) $(CTRL_TB)/tb_ctrl.vlt $(CTRL_TB)/tb_ctrl.sv $(CTRL_TB)/tb_ctrl.cpp $(CTRL_TB)/ctrl_model.h \
               dv/unit/common/tb_util.h sw/mxl_regs.h

UNIT_TESTS += ctrl

.PHONY: bench-ctrl test-ctrl

$(CTRL_DIR)/full/Vtb_ctrl: $(CTRL_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TB) $(@D) --top-module tb_ctrl $(CTRL_CFLAGS) \
	  $(CTRL_TB)/tb_ctrl.vlt $(CTRL_RTL) $(CTRL_TB)/tb_ctrl.sv $(CTRL_CPP) -o Vtb_ctrl

$(CTRL_DIR)/layout/Vtb_ctrl: $(CTRL_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TB) $(@D) --top-module tb_ctrl $(CTRL_CFLAGS) +define+MXL_LAYOUT \
	  $(CTRL_TB)/tb_ctrl.vlt $(CTRL_RTL) $(CTRL_TB)/tb_ctrl.sv $(CTRL_CPP) -o Vtb_ctrl

bench-ctrl: $(CTRL_DIR)/full/Vtb_ctrl $(CTRL_DIR)/layout/Vtb_ctrl

# Every test on every seed in both builds; a listed known failure reports and
# goes on, and FAIL_FAST stops at the first failing run
test-ctrl: bench-ctrl
	status=0; \
	for variant in full layout; do \
	  for test in $(CTRL_TESTS); do \
	    for seed in $(CTRL_SEEDS); do \
	      sh $(CTRL_TB)/run_test.sh $(CTRL_DIR)/$$variant/Vtb_ctrl $$variant $$test $$seed $(CTRL_KNOWN) \
	        $(CTRL_DIR)/$$variant/$$test.seed$$seed.log || { status=1; [ -z "$$FAIL_FAST" ] || exit 1; }; \
	    done; \
	  done; \
	done; \
	exit $$status
