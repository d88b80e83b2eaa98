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

# clock crossings and Gray pointer skew at each corner, as in syn/sta.tcl
proc sync_inputs {name width} {
  set pins {}
  for {set bit 0} {$bit < $width} {incr bit} {
    foreach net [get_nets -quiet -hierarchical "*$name.stage\[$bit\]"] {
      foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
        lappend pins [get_pins "[get_full_name [get_cells -of_objects $driver]]/D"]
      }
    }
  }
  return $pins
}

# latest minus earliest clock latency over the flops of a clock, which bounds the clock skew
# between the synchronizer flops of one pointer
proc clock_spread {clock corner} {
  sta::redirect_string_begin
  report_clock_latency -clocks $clock -scenes $corner
  set text [sta::redirect_string_end]
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $text -> early late]} {
    error "no clock latency of [get_full_name $clock] at $corner"
  }
  return [expr {$late - $early}]
}

set pointer_width 4
set core_clock [get_clocks core_clk]
set rx_clocks {}
foreach clock [all_clocks] {
  if {[get_full_name $clock] ne "core_clk"} {
    lappend rx_clocks $clock
  }
}
set pointers {}
if {[llength $rx_clocks] > 0} {
  set pointers [list [sync_inputs u_fifo.u_sync_write $pointer_width] $rx_clocks \
    [sync_inputs u_fifo.u_sync_read $pointer_width] [list $core_clock]]
}
set pointer_names {}
foreach {pins launch} $pointers {
  foreach pin $pins {
    lappend pointer_names [get_full_name $pin]
  }
}

foreach corner $::env(CORNERS) {
  foreach rx_clock $rx_clocks {
    foreach {from to} [list $rx_clock $core_clock $core_clock $rx_clock] {
      set paths [find_timing_paths -path_delay max -corner $corner -from $from -to $to \
        -sort_by_slack -group_path_count 16 -endpoint_path_count 1]
      set pair "[get_full_name $from] [get_full_name $to]"
      set kinds {crossing crossing_data}
      foreach path $paths {
        set end [get_full_name [get_property $path endpoint]]
        set line [format "%s %s %.1f %s %s" $corner $pair [get_property $path slack] \
          [get_full_name [get_property $path startpoint]] $end]
        if {[lsearch -exact $kinds crossing] >= 0} {
          puts $report "crossing $line"
          set kinds [lsearch -all -inline -not -exact $kinds crossing]
        }
        if {[lsearch -exact $pointer_names $end] < 0} {
          puts $report "crossing_data $line"
          set kinds {}
        }
        if {[llength $kinds] == 0} {
          break
        }
      }
    }
  }

  # latest minus earliest arrival at the first synchronizer stage over the bits of each pointer,
  # launch clock tree included, plus the latency spread of the capture clock; each path is read
  # before the next search because a search frees the paths of the one before
  foreach {pins launch} $pointers {
    set keys {}
    foreach pin $pins {
      set late [lindex [find_timing_paths -path_delay max -corner $corner -from $launch \
        -to $pin] 0]
      set key "[get_full_name [get_property $late startpoint_clock]]\
        [get_full_name [get_property $late endpoint_clock]]"
      set capture [get_property $late endpoint_clock]
      set late_arrival [get_property [lindex [get_property $late points] end] arrival]
      set early [lindex [find_timing_paths -path_delay min -corner $corner -from $launch \
        -to $pin] 0]
      set early_arrival [get_property [lindex [get_property $early points] end] arrival]
      if {[lsearch -exact $keys $key] < 0} {
        lappend keys $key
        set latest($key) $late_arrival
        set earliest($key) $early_arrival
        set bits($key) 0
        set limit($key) [expr {0.5 * [get_property $capture period]}]
        set spread($key) [clock_spread $capture $corner]
      }
      set latest($key) [expr {max($latest($key), $late_arrival)}]
      set earliest($key) [expr {min($earliest($key), $early_arrival)}]
      incr bits($key)
    }
    foreach key $keys {
      puts $report [format "pointer %s %s %.1f %.1f %d %.1f" $corner $key \
        [expr {$latest($key) - $earliest($key) + $spread($key)}] $limit($key) $bits($key) \
        $spread($key)]
    }
  }
}

puts $report "done"
close $report
