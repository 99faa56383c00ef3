set out [open $::env(REPORTS_DIR)/mxl_signoff.rpt w]
puts $out "SIGNOFF"

# SLACK AT BOTH CORNERS
foreach corner {WC BC} {
  puts $out [format "setup %s %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts $out [format "hold %s %.1f" $corner [sta::worst_slack -min -corner $corner]]
}

# ROUTING
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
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
