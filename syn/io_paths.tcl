source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
source $::env(MXL_ROOT)/syn/data_pins_only.tcl
repair_design

set out [open $::env(MXL_REPORT) w]

# PORTS BY NAME
# Struct and vector ports come out of synthesis one bit at a time.
proc port_base { name } {
  regsub {\[.*$} $name {} base
  return $base
}

set input_groups [dict create]
foreach port [all_inputs -no_clocks] {
  dict lappend input_groups [port_base [get_full_name $port]] $port
}
set outputs [all_outputs]

# PATHS FROM EVERY INPUT
# Only the worst path to each output bit is kept, and the bits of one output
# are then folded into one row with the worst of them.
puts $out "IO"
foreach base [lsort [dict keys $input_groups]] {
  set paths [find_timing_paths -path_delay max -corner WC -from [dict get $input_groups $base] \
               -to $outputs -group_path_count 100000 -endpoint_path_count 1]
  set worst [dict create]
  foreach path $paths {
    set end [port_base [get_full_name [get_property $path endpoint]]]
    set slack [get_property $path slack]
    if { ![dict exists $worst $end] || $slack < [dict get $worst $end] } {
      dict set worst $end $slack
    }
  }
  foreach end [lsort [dict keys $worst]] {
    puts $out [format "io %.1f %s %s" [dict get $worst $end] $base $end]
  }
}
puts $out "END"
close $out
