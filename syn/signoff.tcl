source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# The final report's extraction is read back, so the figures are those of the
# flow's own report. Without it the slack would come from estimates.
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no parasitics at $spef"
}
read_spef $spef

set out [open $::env(REPORTS_DIR)/mxl_signoff.rpt w]
puts $out "SIGNOFF"

# AREA
# Fill, tap and decap cells are left out of the cell count.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical [find_physical_only_masters]
set cell_count 0
set cell_area 0.0
set macro_count 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    incr macro_count
    set macro_area [expr { $macro_area + $area }]
  } elseif { [$master getName] ni $physical } {
    incr cell_count
    set cell_area [expr { $cell_area + $area }]
  }
}
set die [$block getDieArea]
puts $out [format "cell %d %.1f" $cell_count $cell_area]
puts $out [format "macro %d %.1f" $macro_count $macro_area]
puts $out [format "die %.1f %.1f" [expr { double([$die dx]) / $dbu }] \
             [expr { double([$die dy]) / $dbu }]]

# SLACK AT BOTH CORNERS
foreach corner {WC BC} {
  puts $out [format "setup %s %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts $out [format "hold %s %.1f" $corner [sta::worst_slack -min -corner $corner]]
}

# RESET RELEASE
# A block's rst_ni carries the top's synchronized reset, so its release must
# be timed, for recovery at the slow end and removal at the fast end, at both
# corners. In the top the reset input itself is a false path, and the release
# is timed from the synchronizer's output net rst_n. A run that finds no such
# path fails, because the release would then not have been timed.
set ::sta_recovery_removal_checks_enabled 1
if { $::env(DESIGN_NAME) eq "mxl_top" } {
  set reset_nets [get_nets -quiet rst_n]
  if { [llength $reset_nets] == 0 } {
    error "no net rst_n after the reset synchronizer"
  }
  set reset_from [list -through $reset_nets]
} else {
  set reset_from [list -from [get_ports rst_ni]]
}
foreach corner {WC BC} {
  foreach {kind delay} {recovery max removal min} {
    set paths [find_timing_paths {*}$reset_from -path_delay $delay -corner $corner \
                 -group_path_count 1]
    if { [llength $paths] == 0 } {
      error "no $kind path of the reset release at $corner"
    }
    puts $out [format "%s %s %.1f" $kind $corner [get_property [lindex $paths 0] slack]]
  }
}

# ROUTING
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"

set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_file] } {
  error "no router DRC report at $drc_file"
}
set drc_count 0
set drc [open $drc_file r]
while { [gets $drc line] >= 0 } {
  if { [string match "violation type:*" [string trim $line]] } {
    incr drc_count
  }
}
close $drc
puts $out "drc $drc_count"
puts $out "END"
close $out

# The worst paths in full go to the log.
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 3 -format full_clock_expanded
  report_checks -path_delay min -corner $corner -group_path_count 3 -format full_clock_expanded
  report_checks {*}$reset_from -path_delay min_max -corner $corner -format full_clock_expanded
}
