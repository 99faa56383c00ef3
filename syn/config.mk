# RTL
# The file list gives sources, include folders and defines, with paths from
# the repository root in MXL_ROOT.
ifeq ($(MXL_ROOT),)
  $(error MXL_ROOT must name the repository root)
endif
MXL_FLIST ?= $(MXL_ROOT)/rtl/mxl_full.f
MXL_FLIST_WORDS := $(shell sed -e 's://.*::' $(MXL_FLIST))

export PLATFORM             = asap7
export DESIGN_NAME         ?= mxl_top
export DESIGN_NICKNAME     ?= $(DESIGN_NAME)
export VERILOG_FILES        = $(addprefix $(MXL_ROOT)/,$(filter %.sv %.v,$(MXL_FLIST_WORDS))) \
                              $(MXL_EXTRA_FILES)
export VERILOG_INCLUDE_DIRS = $(addprefix $(MXL_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(MXL_FLIST_WORDS))))
export VERILOG_DEFINES      = $(patsubst +define+%,-D%,$(filter +define+%,$(MXL_FLIST_WORDS)))
export SDC_FILE             = $(MXL_ROOT)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
include $(MXL_ROOT)/syn/macros.mk
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(MXL_MACRO_LIBS) $(MXL_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(MXL_MACRO_LIBS) $(MXL_BC_LIBS)

# LAYOUT
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*
export CORE_UTILIZATION  ?= 40
export PLACE_DENSITY     ?= 0.60
export PRE_IO_PLACEMENT_TCL = $(MXL_ROOT)/syn/clock_pin.tcl

# Reset recovery is left out until the reset net has been buffered.
export PRE_FLOORPLAN_TCL    = $(MXL_ROOT)/syn/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(MXL_ROOT)/syn/data_pins_only.tcl

# SLICE MODEL
# The block run reads each slice as the timing model and abstract view made
# from the full-size slice. The model is of the slow corner only.
# The flow cannot black-box a module with type parameters, so the slice source
# is replaced by a shell that holds the model cell.
ifneq ($(MXL_SLICE_MODEL),)
  export VERILOG_FILES := $(filter-out %/rtl/slice/mxl_slice.sv,$(VERILOG_FILES)) \
                          $(MXL_ROOT)/syn/mxl_slice_shell.sv
  export ADDITIONAL_LEFS += $(MXL_SLICE_MODEL)/mxl_slice_model.lef
  export ADDITIONAL_LIBS += $(MXL_SLICE_MODEL)/mxl_slice_model.lib
  MXL_WC_LIBS            += $(MXL_SLICE_MODEL)/mxl_slice_model.lib
  export CORNERS = WC
  # Each unit is mapped on its own, so identical queues and arbiters are
  # mapped once and no single ABC run holds the whole block.
  export SYNTH_HIERARCHICAL = 1
  export MXL_PATH_COUNT     = 20000
endif

# HARD BLOCKS
# The top run of make pnr takes each unit named in MXL_HARD_BLOCKS
# (block:module[:parameter=value]) as its laid-out block. The unit's source is
# replaced by its shell from syn/blocks, which holds the block cell. The flow
# adds each block's abstract, GDS and slow model itself, and the corner models
# are named here because the flow's top rule reads only the one model.
ifneq ($(and $(MXL_HARD_BLOCKS),$(filter mxl_top,$(DESIGN_NAME))),)
  MXL_HARD_UNITS := $(sort $(foreach block,$(MXL_HARD_BLOCKS),$(word 2,$(subst :, ,$(block)))))

  export BLOCKS := $(foreach block,$(MXL_HARD_BLOCKS),mxl_block_$(firstword $(subst :, ,$(block))))
  export VERILOG_FILES := $(filter-out $(addprefix %/,$(addsuffix .sv,$(MXL_HARD_UNITS))),$(VERILOG_FILES)) \
                          $(addprefix $(MXL_ROOT)/syn/blocks/,$(addsuffix _shell.sv,$(MXL_HARD_UNITS)))

  # The platform's grid for blocks reads these and has no default.
  export MACRO_ROWS_HALO_X = 2
  export MACRO_ROWS_HALO_Y = 2

  MXL_BLOCK_RESULTS := $(foreach block,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/$(FLOW_VARIANT)/$(block))
  MXL_WC_LIBS += $(addsuffix _WC.lib,$(MXL_BLOCK_RESULTS))
  MXL_BC_LIBS += $(addsuffix _BC.lib,$(MXL_BLOCK_RESULTS))
endif
