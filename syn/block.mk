# Hard block of make pnr, named mxl_block_NAME by DESIGN_NAME. It is the unit
# of the layout build in its wrapper from syn/blocks, under the design config
# and constraints of every other run.
MXL_FLIST ?= $(MXL_ROOT)/rtl/mxl_layout.f
include $(dir $(DESIGN_CONFIG))config.mk

export VERILOG_FILES += $(MXL_ROOT)/syn/blocks/$(DESIGN_NAME).sv

# The block grid stops at M6, where the top's grid connects to it. Its macros
# join it through syn/block_pdn.tcl.
export PDN_TCL = $(MXL_ROOT)/syn/block_pdn.tcl

# The data side's 26 macros leave narrow channels, in which detailed
# placement could not legalize 28 repair buffers at 40% utilization.
ifeq ($(DESIGN_NAME),mxl_block_data)
  export CORE_UTILIZATION = 30
endif

# The intake's 4,000 flops are clustered under fewer, larger leaf buffers,
# which takes a level out of its clock tree and with it about 50 ps of the
# hold its registered inputs need.
ifeq ($(DESIGN_NAME),mxl_block_intake)
  export CTS_CLUSTER_SIZE     = 60
  export CTS_CLUSTER_DIAMETER = 80
endif

# The counter store's register-file macro has a 50 ps hold time, and its
# command flops sit next to it, so a hold repaired to exactly zero left
# -4.7 ps at the fast corner. The control block repairs hold with a margin.
ifeq ($(DESIGN_NAME),mxl_block_ctrl)
  export HOLD_SLACK_MARGIN = 20
endif
