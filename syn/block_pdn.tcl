source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# MACRO GRIDS, one for each group of macro orientations
# The platform's block grid has none, so a block with a macro fails the
# power connectivity check of the final report.
define_pdn_grid -name {block_macros} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {block_macros} -layers {M4 M5}
define_pdn_grid -name {block_macros_turned} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {block_macros_turned} -layers {M4 M5}
