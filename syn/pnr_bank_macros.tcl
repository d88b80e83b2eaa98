# The four macros of each 39-bit column face one channel, copy 0 below and copy 1 above, with
# their clock pins turned towards the band between the rows where the flops are placed. Left to
# the flow's macro placer, the macros spread over the die and their clock arrived far later than
# that of the flops. The two hash tables of the dzh_book lookup block are placed the same way,
# table 0 as copy 0.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

# banks by copy, row and column
set macros {}
set columns 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]

  # the database keeps the brackets of the flat netlist escaped
  set plain [string map {\\ {}} $name]
  if {![regexp {g_(?:copy|table)\[(\d+)\].*g_r\[(\d+)\]\.g_c\[(\d+)\]} $plain -> copy row column]} {
    error "pnr_bank_macros.tcl: macro $name is not a bank copy or hash table macro"
  }
  if {$copy > 1 || $row > 1} {
    error "pnr_bank_macros.tcl: macro $name is outside two copies of two rows"
  }
  lappend macros [list $inst $copy $row $column]
  set columns [expr {max($columns, $column + 1)}]
}
if {[llength $macros] != 4 * $columns} {
  error "pnr_bank_macros.tcl: [llength $macros] macros for $columns columns"
}

set master [[lindex $macros 0 0] getMaster]
set macro_width [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]

# back-to-back macros keep a small gap, so snapping to the track grid cannot make them overlap
set gap 1.0
set slot [expr {$core_width / $columns}]
set channel [expr {$slot - 2 * $macro_width - $gap}]
set band [expr {$core_height - 2 * $macro_height}]
if {$channel < 8.0 || $band < 10.0} {
  error "pnr_bank_macros.tcl: core of $core_width x $core_height um leaves a channel of\
    $channel um and a band of $band um"
}
puts [format "bank macros: %d columns, channel %.2f um, band %.2f um" $columns $channel $band]

# R0 has its pins on the west edge and clk at the top
foreach entry $macros {
  lassign $entry inst copy row column
  set x [expr {$core_x + $gap / 2 + $column * $slot}]
  if {$row == 0} {
    set orient [expr {$copy == 0 ? "MY" : "R180"}]
  } else {
    set x [expr {$x + $macro_width + $channel}]
    set orient [expr {$copy == 0 ? "R0" : "MX"}]
  }
  set y [expr {$copy == 0 ? $core_y : $core_y + $core_height - $macro_height - $gap / 2}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
}
