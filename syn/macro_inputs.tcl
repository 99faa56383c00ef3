source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set out [open $::env(MXL_REPORT) w]
set block [ord::get_db_block]

# CELL KINDS
# Buffers and inverters are passed through, so a register may reach its
# macros through a buffer tree. Any other cell between them is reported, and
# so is a latch. A clock pin may also come from the clock port or a clock gate.
proc cell_kind { master } {
  set name [$master getName]
  if { [regexp {^(BUF|INV|HB[0-9])} $name] } { return pass }
  if { [regexp {^(DFF|SDF|ASYNC_DFF)} $name] } { return register }
  if { [regexp {^TIE(HI|LO)} $name] } { return constant }
  if { [regexp {^ICG} $name] } { return clock_gate }
  return logic
}

proc pin_base { name } {
  regsub {\[.*$} $name {} base
  return $base
}

# DRIVER OF A NET
# Returns the driving instance terminal, the block port, or nothing.
proc net_driver { net } {
  foreach iterm [$net getITerms] {
    if { [$iterm isOutputSignal] } { return [list iterm $iterm] }
  }
  foreach bterm [$net getBTerms] {
    if { [$bterm getIoType] eq "INPUT" } { return [list port $bterm] }
  }
  return [list none {}]
}

# Walks back from a macro pin through buffers and inverters and returns the
# kind and name of the first other driver.
proc source_of { iterm } {
  set net [$iterm getNet]
  for { set depth 0 } { $depth < 64 } { incr depth } {
    if { $net eq "NULL" } { return [list unconnected -] }
    lassign [net_driver $net] type driver
    if { $type eq "port" } { return [list port [$driver getName]] }
    if { $type eq "none" } { return [list undriven [$net getName]] }
    set inst [$driver getInst]
    set kind [cell_kind [$inst getMaster]]
    if { $kind ne "pass" } {
      return [list $kind "[$inst getName] ([[$inst getMaster] getName])"]
    }
    set net "NULL"
    foreach input [$inst getITerms] {
      if { [$input isInputSignal] && [$input getNet] ne "NULL" } {
        set net [$input getNet]
        break
      }
    }
  }
  return [list too_deep -]
}

set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}

# MACRO PINS
# The macros of one RAM share their drivers, so one row is kept per RAM, pin
# bus and kind of driver, with the macro and bit counts and one driver.
proc ram_name { inst } {
  regsub {\.g_macros\..*$} [$inst getName] {} name
  return $name
}

set macros 0
set errors 0
set rows [dict create]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } { continue }
  incr macros
  set inputs 0
  set seen [dict create]
  foreach iterm [$inst getITerms] {
    if { ![$iterm isInputSignal] } { continue }
    incr inputs
    lassign [source_of $iterm] kind driver
    set pin [[$iterm getMTerm] getName]
    set clock_pin [regexp {clk} $pin]
    set is_clock [expr { $kind eq "port" && [lsearch -exact $clock_ports $driver] >= 0 }]
    if { $kind in {register constant} || ($clock_pin && ($is_clock || $kind eq "clock_gate")) } {
      continue
    }
    set key [list [ram_name $inst] [pin_base $pin] $kind]
    if { ![dict exists $rows $key] } {
      dict set rows $key [list 0 0 $driver]
    }
    lassign [dict get $rows $key] count bits example
    if { ![dict exists $seen $key] } {
      incr count
      dict set seen $key 1
    }
    dict set rows $key [list $count [expr { $bits + 1 }] $example]
  }
  if { $inputs == 0 } {
    puts $out "error [$inst getName] ([[$inst getMaster] getName]) has no input pin"
    incr errors
  }
}
dict for { key value } $rows {
  lassign $key ram pin kind
  lassign $value count bits driver
  puts $out "ram $ram $pin $count $bits $kind $driver"
}
puts $out "macros $macros"
puts $out "violations [expr { [dict size $rows] + $errors }]"
puts $out "END"
close $out
