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

# A unit or block target fails on a missed figure (summary status 2). Inside
# the aggregate targets, which check every report again at their end, a miss
# lets the other units run, so that one run gives every figure.
SYN_AGGREGATE ?=
syn_miss_ok = $(if $(SYN_AGGREGATE),|| test $$? -eq 2)
synth pnr pnr-top: SYN_AGGREGATE := 1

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
	python3 syn/summary.py --between block block=$(SYN_WORK)/block.rpt $(syn_miss_ok)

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

# A report that does not parse stops at once, in every target.
$(addprefix synth-,$(syn_variants)): synth-%:
	rm -f $(SYN_WORK)/$*.rpt
	$(SYN_FLOW) $(call syn_unit,$*) clean_synth synth
	$(SYN_FLOW) $(call syn_unit,$*) $(call syn_report,$*)
	python3 syn/summary.py $*=$(SYN_WORK)/$*.rpt $(syn_miss_ok)

# LAYOUT UNITS
# Past the flow's cell limit the layout is taken unit by unit, so every unit,
# and each part of the slice, can be synthesized alone at the layout build's
# sizes (make synth-layout-UNIT).
SYN_LAYOUT_UNITS := $(SYN_UNITS) pipe:mxl_slice_pipe intake:mxl_slice_intake back:mxl_slice_back \
                    miss:mxl_slice_miss data:mxl_slice_data err_log:mxl_slice_err_log maint:mxl_maint

syn_layout_variants = $(foreach unit,$(SYN_LAYOUT_UNITS),$(firstword $(subst :, ,$(unit))))
syn_layout_field    = $(word $(2),$(subst :, ,$(filter $(1):%,$(SYN_LAYOUT_UNITS))))
syn_layout_unit     = FLOW_VARIANT=layout_$(1) DESIGN_NAME=$(call syn_layout_field,$(1),2) \
                      MXL_FLIST=$(CURDIR)/$(LAYOUT_F) \
                      MXL_EXTRA_FILES="$(addprefix $(CURDIR)/,$(call syn_layout_field,$(1),3))"

.PHONY: $(addprefix synth-layout-,$(syn_layout_variants))

$(addprefix synth-layout-,$(syn_layout_variants)): synth-layout-%:
	rm -f $(SYN_WORK)/layout_$*.rpt
	$(SYN_FLOW) $(call syn_layout_unit,$*) clean_synth synth
	$(SYN_FLOW) $(call syn_layout_unit,$*) $(call syn_report,layout_$*)
	python3 syn/summary.py layout_$*=$(SYN_WORK)/layout_$*.rpt $(syn_miss_ok)

# Every path from an input to an output of a unit synthesized by its
# synth-layout target, worst slack per pair of ports. A hard block must have
# none, so the target fails when one is listed.
.PHONY: $(addprefix io-paths-,$(syn_layout_variants))

$(addprefix io-paths-,$(syn_layout_variants)): io-paths-%:
	rm -f $(SYN_WORK)/layout_$*.io
	$(SYN_FLOW) $(call syn_layout_unit,$*) MXL_REPORT=$(SYN_WORK)/layout_$*.io \
	  RUN_SCRIPT=$(CURDIR)/syn/io_paths.tcl RUN_LOG_NAME_STEM=mxl_io run
	grep -q '^END$$' $(SYN_WORK)/layout_$*.io
	if grep -q '^io ' $(SYN_WORK)/layout_$*.io; then \
	  grep '^io ' $(SYN_WORK)/layout_$*.io | sort -n -k 2; false; \
	else echo "layout_$*: no path from an input to an output"; fi

# Every macro input pin of a unit synthesized by its synth-layout target must
# be driven by a register, through buffers and inverters at most. The target
# fails on any other driver and lists it.
.PHONY: macro-inputs $(addprefix macro-inputs-,$(syn_layout_variants))

$(addprefix macro-inputs-,$(syn_layout_variants)): macro-inputs-%:
	rm -f $(SYN_WORK)/layout_$*.macro
	$(SYN_FLOW) $(call syn_layout_unit,$*) MXL_REPORT=$(SYN_WORK)/layout_$*.macro \
	  RUN_SCRIPT=$(CURDIR)/syn/macro_inputs.tcl RUN_LOG_NAME_STEM=mxl_macro run
	python3 syn/macro_inputs.py layout_$*=$(SYN_WORK)/layout_$*.macro

macro-inputs: $(addprefix macro-inputs-,$(filter-out rob secded slice,$(syn_layout_variants)))

# With SYNTH_HIERARCHICAL=1 the cells and flops are also listed per unit.
synth-layout:
	rm -f $(SYN_WORK)/layout.rpt
	$(SYN_FLOW) $(SYN_LAYOUT) clean_synth synth
	$(SYN_FLOW) $(SYN_LAYOUT) $(call syn_report,layout)
	python3 syn/summary.py layout=$(SYN_WORK)/layout.rpt $(syn_miss_ok)
	$(if $(filter 1,$(SYNTH_HIERARCHICAL)),python3 syn/stat_units.py --depth 4 \
	  $(SYN_WORK)/reports/asap7/mxl/layout/synth_stat.txt)

# HARD BLOCKS
# The layout build is far past what the flow routes in one piece, so every unit
# is laid out alone as a hard block, from the same design config and
# constraints. The top then places the blocks as macros and routes between
# them through the flow's BLOCKS. Blocks are listed as
# name:module[:parameter=value], and a unit with two blocks tells them apart by
# the parameter.
PNR_BLOCKS := intake:mxl_slice_intake back0:mxl_slice_back:SliceIdx=0 \
              back1:mxl_slice_back:SliceIdx=1 miss0:mxl_slice_miss:SliceIdx=0 miss1:mxl_slice_miss:SliceIdx=1 \
              data:mxl_slice_data err_log:mxl_slice_err_log ingress:mxl_ingress \
              prefetch:mxl_prefetch xbar:mxl_xbar mem_port:mxl_mem_port ctrl:mxl_ctrl \
              excl:mxl_excl_monitor maint:mxl_maint
PNR_CORES  ?= 3
PNR_VIEWS  := syn/blocks

pnr_names   = $(foreach block,$(PNR_BLOCKS),$(firstword $(subst :, ,$(block))))
pnr_view    = mxl_block_$(firstword $(subst :, ,$(1)))=$(patsubst $(firstword $(subst :, ,$(1))):%,%,$(1))
pnr_results = $(SYN_WORK)/results/asap7/$(1)/pnr
pnr_signoff = $(SYN_WORK)/reports/asap7/$(1)/pnr/mxl_signoff.rpt

PNR_FLOW = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) WORK_HOME=$(SYN_WORK) \
           NUM_CORES=$(PNR_CORES) MXL_ROOT=$(CURDIR) MXL_FLIST=$(CURDIR)/$(LAYOUT_F) \
           FLOW_VARIANT=pnr
pnr_block = DESIGN_CONFIG=$(abspath syn/block.mk) DESIGN_NAME=mxl_block_$(1) \
            DESIGN_NICKNAME=mxl_mxl_block_$(1)
PNR_TOP   = DESIGN_CONFIG=$(SYN_CONFIG) DESIGN_NAME=mxl_top DESIGN_NICKNAME=mxl \
            MXL_HARD_BLOCKS="$(PNR_BLOCKS)"
PNR_CHECK = RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=mxl_signoff run

.PHONY: pnr-blocks pnr-top block-views lint-block-views $(addprefix pnr-,$(pnr_names))
.NOTPARALLEL: pnr-blocks pnr-top

# The flow's top rule reads one timing model per block, named _typ, so the
# slow-corner model is copied to that name. The top reads both corner models
# through syn/config.mk.
#
# Inside make pnr and make pnr-top a block whose flow stops still lets the
# other blocks run. Its sign-off report is then missing, and the table at the
# end fails on it.
pnr_stop_ok = $(if $(SYN_AGGREGATE),|| echo "pnr-$*: stopped before sign-off" >&2)

$(addprefix pnr-,$(pnr_names)): pnr-%:
	rm -f $(call pnr_signoff,mxl_mxl_block_$*)
	{ $(PNR_FLOW) $(call pnr_block,$*) generate_abstract && \
	  cp $(call pnr_results,mxl_mxl_block_$*)/mxl_block_$*_WC.lib \
	    $(call pnr_results,mxl_mxl_block_$*)/mxl_block_$*_typ.lib && \
	  $(PNR_FLOW) $(call pnr_block,$*) $(PNR_CHECK) && \
	  python3 syn/summary.py --signoff $*=$(call pnr_signoff,mxl_mxl_block_$*); } $(pnr_stop_ok)

pnr-blocks: $(addprefix pnr-,$(pnr_names))

pnr: pnr-blocks
	python3 syn/summary.py --signoff \
	  $(foreach name,$(pnr_names),$(name)=$(call pnr_signoff,mxl_mxl_block_$(name)))

pnr-top: pnr-blocks
	rm -f $(call pnr_signoff,mxl)
	$(PNR_FLOW) $(PNR_TOP) finish
	$(PNR_FLOW) $(PNR_TOP) $(PNR_CHECK)
	python3 syn/summary.py --signoff \
	  $(foreach name,$(pnr_names),$(name)=$(call pnr_signoff,mxl_mxl_block_$(name))) \
	  top=$(call pnr_signoff,mxl)

# BLOCK VIEWS
# Each block's own top and the shell that stands for its unit in the top run
# are generated from the elaborated layout build and committed. Lint fails
# when the units' ports or parameters have moved away from them.
lint: lint-block-views

block-views:
	python3 syn/block_views.py --slang $(SLANG) --flist $(LAYOUT_F) $(PNR_VIEWS) \
	  $(foreach block,$(PNR_BLOCKS),$(call pnr_view,$(block)))

lint-block-views:
	python3 syn/block_views.py --slang $(SLANG) --flist $(LAYOUT_F) --check $(PNR_VIEWS) \
	  $(foreach block,$(PNR_BLOCKS),$(call pnr_view,$(block)))
