source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# MACRO GRIDS
# The platform's block grid has none, so a block with a macro fails the
# power connectivity check of the final report.
define_pdn_grid -name {block_macros} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {block_macros} -layers {M4 M5}
