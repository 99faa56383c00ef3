# Each data-store half is a bank of eight columns of four macros at one side
# of the core, with the register files beside its inner edge and the logic in
# the middle. A macro has its pins on one side, so the columns face each
# other in pairs across a channel whose rows hold the read multiplexers of
# that pair. Channels are wide enough for a power stripe in their rows.
set channel 7.344
set gap 4.05

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr { double([$core xMin]) / $dbu }]
set core_ly [expr { double([$core yMin]) / $dbu }]
set core_ux [expr { double([$core xMax]) / $dbu }]
set core_uy [expr { double([$core yMax]) / $dbu }]

# Macros sit on the site grid and take whole sites and rows, so the
# snapped neighbours of a column never overlap.
set site_w 0.054
set site_h 0.27

proc snap { value pitch } {
  return [expr { ceil($value / $pitch - 1e-6) * $pitch }]
}

proc macro_size { name } {
  set master [[ord::get_db] findMaster $name]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [snap [expr { double([$master getWidth]) / $dbu }] $::site_w] \
            [snap [expr { double([$master getHeight]) / $dbu }] $::site_h]]
}

# Instance names keep the escapes of their generate blocks, so macros are
# looked up by the name without them.
set macro_names [dict create]
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    dict set macro_names [string map {"\\" ""} [$inst getName]] [$inst getName]
  }
}

proc place_one { name x y orient } {
  place_macro -macro_name [dict get $::macro_names $name] -location [list $x $y] \
    -orientation $orient
}

# DATA BANKS
# R0 has the pins on the left edge and MY on the right. Column 0 is at the
# core edge, with its back to it.
lassign [macro_size fakeram7_256x34] ram_w ram_h
set rows 4
set cols 8
set bank_h [expr { $rows * $ram_h }]
set bank_w [expr { $cols * $ram_w + $cols / 2 * $channel }]
set bank_y [expr { $core_ly + [snap [expr { (($core_uy - $core_ly) - $bank_h) / 2 }] $site_h] }]
set pair_w [expr { 2 * $ram_w + $channel }]

for { set half 0 } { $half < 2 } { incr half } {
  for { set row 0 } { $row < $rows } { incr row } {
    for { set col 0 } { $col < $cols } { incr col } {
      set pair [expr { $col / 2 }]
      set inner [expr { $col % 2 }]
      set offset [expr { $pair * $pair_w + $inner * ($ram_w + $channel) }]
      if { $half == 0 } {
        set x [expr { $core_lx + $offset }]
        set orient [expr { $inner ? "R0" : "MY" }]
      } else {
        set x [expr { $core_ux - $offset - $ram_w }]
        set orient [expr { $inner ? "MY" : "R0" }]
      }
      set y [expr { $bank_y + $row * $ram_h }]
      place_one "u_unit.u_data.g_half\[$half\].u_ram.g_macros.u_tiles.g_row\[$row\].g_col\[$col\].u_macro.g_256x34.u_macro" \
        $x $y $orient
    }
  }
}

# REGISTER FILES
# The write-data buffer stands beside half 0 and the response queue beside
# half 1, each a column with its pins towards the middle.
proc place_column { pattern master count x orient core_ly core_uy } {
  lassign [macro_size $master] width height
  set y [expr { $core_ly + [snap [expr { (($core_uy - $core_ly) - $count * $height) / 2 }] $::site_h] }]
  for { set col 0 } { $col < $count } { incr col } {
    place_one [format $pattern $col] $x [expr { $y + $col * $height }] $orient
  }
}

place_column "u_unit.u_wdata_buf.u_ram.g_macros.u_tiles.g_row\[0\].g_col\[%d\].u_macro.g_32x46.u_macro" \
  fakeregfile_32x46 7 [expr { $core_lx + $bank_w + $gap }] MY $core_ly $core_uy
lassign [macro_size fakeregfile_64x64] rf_w rf_h
place_column "u_unit.u_rsp_queue.u_ram.g_macros.u_tiles.g_row\[0\].g_col\[%d\].u_macro.g_64x64.u_macro" \
  fakeregfile_64x64 5 [expr { $core_ux - $bank_w - $gap - $rf_w }] R0 $core_ly $core_uy
