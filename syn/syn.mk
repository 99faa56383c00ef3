# FLOW
SYN_WORK   := $(abspath $(BUILD))/syn
SYN_CONFIG := $(abspath syn/config.mk)
SYN_FLOW    = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
              DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_WORK) NUM_CORES=2 \
              DESIGN_NICKNAME=mxl MXL_ROOT=$(CURDIR)
SYN_LAYOUT  = FLOW_VARIANT=layout DESIGN_NAME=mxl_top MXL_FLIST=$(CURDIR)/$(LAYOUT_F)

# Units as variant:top[:extra source], each synthesized alone for a quick
# check. The ROB and the SECDED decoder can also be timed alone.
SYN_UNITS := slice:mxl_slice \
             ingress:mxl_ingress \
             xbar:mxl_xbar \
             mem_port:mxl_mem_port \
             ctrl:mxl_ctrl \
             excl:mxl_excl_monitor \
             prefetch:mxl_prefetch \
             rob:mxl_rob \
             secded:mxl_secded_dec_regs:syn/mxl_secded_dec_regs.sv

syn_variants = $(foreach unit,$(SYN_UNITS),$(firstword $(subst :, ,$(unit))))
syn_field    = $(word $(2),$(subst :, ,$(filter $(1):%,$(SYN_UNITS))))
syn_unit     = FLOW_VARIANT=$(1) DESIGN_NAME=$(call syn_field,$(1),2) \
               MXL_EXTRA_FILES="$(addprefix $(CURDIR)/,$(call syn_field,$(1),3))"
syn_report   = MXL_REPORT=$(SYN_WORK)/$(1).rpt RUN_SCRIPT=$(CURDIR)/syn/report.tcl \
               RUN_LOG_NAME_STEM=mxl_report run

.PHONY: synth synth-block slice-model synth-layout pnr $(addprefix synth-,$(syn_variants))
.NOTPARALLEL: synth synth-block slice-model synth-layout pnr

# The slice for its area, then the whole block for its timing
synth: synth-block
	python3 syn/summary.py --area slice --between block \
	  slice=$(SYN_WORK)/slice.rpt block=$(SYN_WORK)/block.rpt

# BLOCK
# Eight full-size slices flat would be over two million cells, so the slice is
# synthesized once and its timing model and abstract view stand in for the
# eight instances. Every other unit is synthesized in place, so the paths
# between units are timed as they are wired.
SYN_MODEL := $(SYN_WORK)/slice_model
SYN_BLOCK  = FLOW_VARIANT=block DESIGN_NAME=mxl_top MXL_SLICE_MODEL=$(SYN_MODEL)

slice-model: synth-slice
	rm -rf $(SYN_MODEL)
	mkdir -p $(SYN_MODEL)
	$(SYN_FLOW) $(call syn_unit,slice) MXL_MODEL_DIR=$(SYN_MODEL) \
	  RUN_SCRIPT=$(CURDIR)/syn/slice_model.tcl RUN_LOG_NAME_STEM=mxl_model run
	test -s $(SYN_MODEL)/mxl_slice_model.lib
	test -s $(SYN_MODEL)/mxl_slice_model.lef

synth-block: slice-model
	rm -f $(SYN_WORK)/block.rpt
	$(SYN_FLOW) $(SYN_BLOCK) clean_synth synth
	$(SYN_FLOW) $(SYN_BLOCK) $(call syn_report,block)
	python3 syn/stat_units.py --depth 3 $(SYN_WORK)/reports/asap7/mxl/block/synth_stat.txt
	python3 syn/summary.py --between block block=$(SYN_WORK)/block.rpt || test $$? -eq 2

# SLICE SHELL
# The shell is generated from the elaborated slice and committed, and lint
# fails when the slice's ports have moved away from it.
SYN_SHELL := syn/mxl_slice_shell.sv

.PHONY: slice-shell lint-slice-shell
lint: lint-slice-shell

slice-shell:
	python3 syn/slice_shell.py --slang $(SLANG) --flist $(FULL_F) $(SYN_SHELL)

lint-slice-shell:
	python3 syn/slice_shell.py --slang $(SLANG) --flist $(FULL_F) --check $(SYN_SHELL)

# A missed target (exit status 2) lets the other units run, and the summary of
# make synth then fails. A report that does not parse stops at once.
$(addprefix synth-,$(syn_variants)): synth-%:
	rm -f $(SYN_WORK)/$*.rpt
	$(SYN_FLOW) $(call syn_unit,$*) clean_synth synth
	$(SYN_FLOW) $(call syn_unit,$*) $(call syn_report,$*)
	python3 syn/summary.py $*=$(SYN_WORK)/$*.rpt || test $$? -eq 2

# With SYNTH_HIERARCHICAL=1 the cells and flops are also listed per unit.
synth-layout:
	rm -f $(SYN_WORK)/layout.rpt
	$(SYN_FLOW) $(SYN_LAYOUT) clean_synth synth
	$(SYN_FLOW) $(SYN_LAYOUT) $(call syn_report,layout)
	python3 syn/summary.py layout=$(SYN_WORK)/layout.rpt || test $$? -eq 2
	$(if $(filter 1,$(SYNTH_HIERARCHICAL)),python3 syn/stat_units.py --depth 4 \
	  $(SYN_WORK)/reports/asap7/mxl/layout/synth_stat.txt)

pnr:
	rm -f $(SYN_WORK)/reports/asap7/mxl/layout/mxl_signoff.rpt
	$(SYN_FLOW) $(SYN_LAYOUT) finish
	python3 syn/summary.py --signoff $(SYN_WORK)/reports/asap7/mxl/layout/mxl_signoff.rpt
