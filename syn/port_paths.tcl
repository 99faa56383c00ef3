source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
source $::env(MXL_ROOT)/syn/data_pins_only.tcl

# PORT BUSES
proc port_buses { ports } {
  set buses [dict create]
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
    dict lappend buses $bus $port
  }
  return $buses
}

set inputs [port_buses [all_inputs -no_clocks]]
set outputs [port_buses [all_outputs]]

# PATHS ACROSS THE BLOCK
# Every pair of buses is searched on its own, so that one slow pair does not
# hide the others.
set out [open $::env(MXL_REPORT) w]
set count 0
foreach from [lsort [dict keys $inputs]] {
  foreach to [lsort [dict keys $outputs]] {
    set paths [find_timing_paths -path_delay max -corner WC \
                 -from [dict get $inputs $from] -to [dict get $outputs $to]]
    if { [llength $paths] != 0 } {
      set path [lindex $paths 0]
      puts $out [format "through %s %s %.1f %s %s" $from $to [get_property $path slack] \
                   [get_full_name [get_property $path startpoint]] \
                   [get_full_name [get_property $path endpoint]]]
      incr count
    }
  }
}
puts $out "count $count"
close $out
