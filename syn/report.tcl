source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
source $::env(MXL_ROOT)/syn/data_pins_only.tcl

# Nets straight out of synthesis have no buffers, and a fan-out to a row of
# macros then reads as several nanoseconds. Buffer and size them for slew and
# capacitance first, as the flow does after placement.
repair_design

set out [open $::env(MXL_REPORT) w]

# AREA
# Macro area is the LEF outline of every block instance.
set macro_area 0.0
set cell_area 0.0
set cell_count 0
set macro_counts [dict create]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    set macro_area [expr { $macro_area + $area }]
    dict incr macro_counts [$master getName]
  } else {
    set cell_area [expr { $cell_area + $area }]
    incr cell_count
  }
}
set macro_count [tcl::mathop::+ 0 {*}[dict values $macro_counts]]
puts $out "AREA"
puts $out [format "macro %d %.1f" $macro_count $macro_area]
puts $out [format "cell %d %.1f" $cell_count $cell_area]
foreach master [lsort [dict keys $macro_counts]] {
  puts $out [format "macro_type %s %d" $master [dict get $macro_counts $master]]
}

# SETUP AT THE SLOW CORNER
puts $out "SLACK"
puts $out [format "worst %.1f" [sta::worst_slack -max -corner WC]]
puts $out [format "tns %.1f" [sta::total_negative_slack -max -corner WC]]

# The block lists more endpoints, so that its paths between units are not
# crowded out by paths inside one unit.
set path_count 1000
if { [info exists ::env(MXL_PATH_COUNT)] } {
  set path_count $::env(MXL_PATH_COUNT)
}
puts $out "PATHS"
set paths [find_timing_paths -path_delay max -corner WC -group_path_count $path_count \
             -endpoint_path_count 1 -sort_by_slack]
foreach path $paths {
  # Cell outputs along the path, less the launching flop or macro
  set levels 0
  foreach point [get_property $path points] {
    if { [get_property [get_property $point pin] direction] == "output" } {
      incr levels
    }
  }
  if { [get_property [get_property $path startpoint] direction] == "output" } {
    incr levels -1
  }
  puts $out [format "path %.1f %d %s %s" [get_property $path slack] $levels \
               [get_full_name [get_property $path startpoint]] \
               [get_full_name [get_property $path endpoint]]]
}

# The worst paths in full go to the log.
report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 -format full_clock_expanded

# WORST SLACK BY KIND OF PATH
# Port budgets are estimates, so register-to-register slack is given apart.
# Port paths are cut for the later groups rather than filtering from every
# register, which costs more memory than a large unit can afford.
puts $out "GROUPS"
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set registers [all_registers]
proc group_slack { out name args } {
  set group_paths [find_timing_paths -path_delay max -corner WC {*}$args]
  if { [llength $group_paths] == 0 } {
    puts $out "group $name none"
  } else {
    puts $out [format "group %s %.1f" $name [get_property [lindex $group_paths 0] slack]]
  }
}
group_slack $out in2out -from $inputs -to $outputs
group_slack $out in2reg -from $inputs -to $registers
set_false_path -from $inputs
group_slack $out reg2out -to $outputs
set_false_path -to $outputs
group_slack $out reg2reg

puts $out "END"
close $out

# Register-to-register paths in full
report_checks -path_delay max -corner WC -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1
