# Hard block of make pnr, named mxl_block_NAME by DESIGN_NAME. It is the unit
# of the layout build in its wrapper from syn/blocks, under the design config
# and constraints of every other run.
MXL_FLIST ?= $(MXL_ROOT)/rtl/mxl_layout.f
include $(dir $(DESIGN_CONFIG))config.mk

export VERILOG_FILES += $(MXL_ROOT)/syn/blocks/$(DESIGN_NAME).sv

# The block grid stops at M6, where the top's grid connects to it. Its macros
# join it through syn/block_pdn.tcl.
export PDN_TCL = $(MXL_ROOT)/syn/block_pdn.tcl

# The data side's two data-store halves are placed as banks at the left and
# right edges by syn/data_macros.tcl, on a die sized to them. The die is kept
# small because its clock tree sets the hold margin of every input, which is
# timed from the ideal clock.
#
# Hold is repaired once, after global routing. The placement estimate of a
# clock wire is two to four times the resistance of the layers that the
# router then uses, so a repair in clock-tree synthesis would pad every input
# for a tree some 130 ps slower than the routed one.
ifeq ($(DESIGN_NAME),mxl_block_data)
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 282.96 174.96
  export CORE_AREA = 1.08 1.08 281.88 173.88
  export MACRO_PLACEMENT_TCL = $(MXL_ROOT)/syn/data_macros.tcl
  export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
  export SKIP_CTS_REPAIR_TIMING = 1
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
