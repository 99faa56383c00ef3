source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
source $::env(MXL_ROOT)/syn/data_pins_only.tcl
repair_design

set out [open $::env(MXL_REPORT) w]

# PORT PAIRS
# Bits of a bus are listed once, under the bus name.
proc bus_of { name } {
  regsub {\[\d+\]$} $name {} name
  return $name
}

set buses [dict create]
foreach port [all_inputs -no_clocks] {
  dict lappend buses [bus_of [get_full_name $port]] $port
}

set pairs [dict create]
dict for {from ports} $buses {
  set paths [find_timing_paths -from $ports -to [all_outputs] -path_delay max -corner WC \
               -group_path_count 100000 -endpoint_path_count 1]
  foreach path $paths {
    set to [bus_of [get_full_name [get_property $path endpoint]]]
    set slack [get_property $path slack]
    if { ![dict exists $pairs "$from $to"] || $slack < [dict get $pairs "$from $to"] } {
      dict set pairs "$from $to" $slack
    }
  }
}

puts $out "PAIRS"
foreach pair [lsort [dict keys $pairs]] {
  puts $out [format "pair %s %.1f" $pair [dict get $pairs $pair]]
}

# WORST PATH
puts $out "WORST"
set paths [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] -path_delay max \
             -corner WC -group_path_count 1]
if { [llength $paths] == 0 } {
  puts $out "worst none"
} else {
  set path [lindex $paths 0]
  puts $out [format "worst %.1f %s %s" [get_property $path slack] \
               [get_full_name [get_property $path startpoint]] \
               [get_full_name [get_property $path endpoint]]]
}
puts $out "END"
close $out
