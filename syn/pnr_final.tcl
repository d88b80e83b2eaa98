set report [open $::env(REPORTS_DIR)/6_dzh_final.rpt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# cells and area, without fill, tap and other physical-only cells
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE_SPACER* $type] || [string match CORE_WELLTAP* $type]
      || [string match ENDCAP* $type] || [$master isFiller]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report [format "cells %d" $cells]
puts $report [format "macros %d" $macros]
puts $report [format "area %.1f" $cell_area]
puts $report [format "core_area %.1f" $core_area]
puts $report [format "utilisation %.1f" [expr {100.0 * $cell_area / $core_area}]]

# nets with two or more pins must carry a routed wire
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch -exact {SIGNAL CLOCK RESET} [$net getSigType]] < 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $report [format "nets %d" $nets]
puts $report [format "routed %d" $routed]
puts $report [format "unrouted %d" [expr {$nets - $routed}]]

# violations left by the detailed router
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file]
  set violations [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
  puts $report [format "drc %d" $violations]
} else {
  puts $report "drc missing"
}

foreach clock [all_clocks] {
  puts $report [format "clock %s %.1f" [get_full_name $clock] [get_property $clock period]]
}

# worst path of each check at each corner, with routed parasitics
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
      -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $report "slack $corner $check none"
      continue
    }
    set path [lindex $paths 0]
    puts $report [format "slack %s %s %.1f %s %s" $corner $check [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}

puts $report "done"
close $report
