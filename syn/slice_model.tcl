source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
source $::env(MXL_ROOT)/syn/data_pins_only.tcl

# Buffer and size as the report step does, so that the model holds the same
# delays as the slice report.
repair_design

# TIMING MODEL
# The model is taken at the slow corner only, which is where the block is timed.
set_clock_latency -source 0 [all_clocks]
write_timing_model -scene WC -library_name mxl_slice_model -cell_name mxl_slice_model \
  $::env(MXL_MODEL_DIR)/mxl_slice_model.lib

# ABSTRACT VIEW
# Synthesis and timing of the top need only an outline and pins, so the slice
# gets a plain floorplan at the layout's utilization.
initialize_floorplan -utilization $::env(CORE_UTILIZATION) -aspect_ratio 1 \
  -core_space 2 -site $::env(PLACE_SITE)
source $::env(MAKE_TRACKS)
place_pins -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V)
write_abstract_lef $::env(MXL_MODEL_DIR)/mxl_slice.lef

# The macro takes the model's cell name, which the shell instantiates
set in [open $::env(MXL_MODEL_DIR)/mxl_slice.lef]
set lef [read $in]
close $in
regsub -all -line {^(MACRO|END|  FOREIGN) mxl_slice\M} $lef {\1 mxl_slice_model} lef
set out [open $::env(MXL_MODEL_DIR)/mxl_slice_model.lef w]
puts -nonewline $out $lef
close $out
