foreach lib [concat $::env(SYN_CELL_LIBS) $::env(SYN_MACRO_LIBS)] {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

# reset nets are not buffered before placement, so only data paths are timed here
foreach name {core_rst rst rx_rst rx_rst*} {
  set ports [get_ports -quiet $name]
  if {[llength $ports] > 0} {
    set_false_path -from $ports
  }
}

report_checks -path_delay max -group_path_count 5 -format end > $::env(SYN_OUT)/timing.rpt
report_checks -path_delay max -group_path_count 10 -sort_by_slack -fields {fanout cap slew} \
  >> $::env(SYN_OUT)/timing.rpt

proc path_depth {path_end} {
  set cells {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port]} {
      continue
    }
    set cell [get_full_name [get_cells -of_objects $pin]]
    if {[lsearch -exact $cells $cell] < 0} {
      lappend cells $cell
    }
  }
  # launch and capture registers are not logic levels
  set levels [expr {[llength $cells] - 2}]
  set start_pin [get_property $path_end startpoint]
  if {[get_property $start_pin is_port]} {
    incr levels
  }
  set end_pin [get_property $path_end endpoint]
  if {[get_property $end_pin is_port]} {
    incr levels
  }
  return $levels
}

# a flop is named after the register it holds, because its cell name is a number
proc describe {pin} {
  if {[get_property $pin is_port]} {
    return [get_full_name $pin]
  }
  set cell [get_cells -of_objects $pin]
  set outputs [get_pins -of_objects $cell -filter "direction == output"]
  if {[string match fakeram* [get_property $cell ref_name]] || [llength $outputs] != 1} {
    return [get_full_name $pin]
  }
  set net [get_nets -of_objects $outputs]
  if {[llength $net] == 0} {
    return [get_full_name $pin]
  }
  return "[get_full_name $net] ([get_full_name $pin])"
}

proc report_worst {label path_ends} {
  if {[llength $path_ends] == 0} {
    puts "result $label none"
    return
  }
  set path_end [lindex $path_ends 0]
  puts [format "result %s slack %.1f" $label [get_property $path_end slack]]
  puts "result $label start [describe [get_property $path_end startpoint]]"
  puts "result $label end [describe [get_property $path_end endpoint]]"
  puts "result $label depth [path_depth $path_end]"
}

report_worst worst [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1]

# worst endpoints over every clock
set endpoint_count 10
set path_ends [find_timing_paths -path_delay max -sort_by_slack -group_path_count $endpoint_count \
  -endpoint_path_count 1]
for {set index 0} {$index < $endpoint_count && $index < [llength $path_ends]} {incr index} {
  report_worst "endpoint:$index" [list [lindex $path_ends $index]]
}
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  report_worst "clock:$name" \
    [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1 -to $clock]
}

# clock crossings, each way between the core clock and every receive clock, once over every path
# and once over the paths that do not end at a pointer synchronizer
set pointer_names {}
if {[llength $rx_clock_names] > 0} {
  foreach pin [concat $write_pointer_pins $read_pointer_pins] {
    lappend pointer_names [get_full_name $pin]
  }
}
foreach rx_clock $rx_clock_names {
  puts "result receive_clock $rx_clock"
  foreach {from to} [list $rx_clock core_clk core_clk $rx_clock] {
    set path_ends [find_timing_paths -path_delay max -sort_by_slack -group_path_count 16 \
      -endpoint_path_count 1 -from [get_clocks $from] -to [get_clocks $to]]
    report_worst "crossing:$from>$to" [lrange $path_ends 0 0]
    set data_ends {}
    foreach path_end $path_ends {
      if {[lsearch -exact $pointer_names [get_full_name [get_property $path_end endpoint]]] < 0} {
        set data_ends [list $path_end]
        break
      }
    }
    report_worst "crossing_data:$from>$to" $data_ends
  }
}

# Gray pointer skew, the latest arrival at the first synchronizer stage less the earliest, over
# the bits of one pointer
proc report_pointer_skew {pins launch_clocks limit} {
  set keys {}
  foreach pin $pins {
    # a search frees the paths of the one before, so each path is read before the next search
    set late [find_timing_paths -path_delay max -from $launch_clocks -to $pin]
    if {[llength $late] == 0} {
      error "no pointer path to [get_full_name $pin]"
    }
    set late [lindex $late 0]
    set key "[get_full_name [get_property $late startpoint_clock]]>[get_full_name \
      [get_property $late endpoint_clock]]"
    set late_arrival [get_property [lindex [get_property $late points] end] arrival]
    set early [find_timing_paths -path_delay min -from $launch_clocks -to $pin]
    if {[llength $early] == 0} {
      error "no pointer path to [get_full_name $pin]"
    }
    set early_arrival [get_property [lindex [get_property [lindex $early 0] points] end] arrival]
    if {[lsearch -exact $keys $key] < 0} {
      lappend keys $key
      set latest($key) $late_arrival
      set earliest($key) $early_arrival
      set bits($key) 0
    }
    set latest($key) [expr {max($latest($key), $late_arrival)}]
    set earliest($key) [expr {min($earliest($key), $early_arrival)}]
    incr bits($key)
  }
  foreach key $keys {
    puts [format "result pointer:%s skew %.1f limit %.1f bits %d" $key \
      [expr {$latest($key) - $earliest($key)}] $limit $bits($key)]
  }
}

if {[llength $rx_clock_names] > 0} {
  report_pointer_skew $write_pointer_pins [get_clocks $rx_clock_names] $pointer_max_delay
  report_pointer_skew $read_pointer_pins [get_clocks core_clk] $pointer_max_delay
}

# paths between linked instances, one search per ordered pair and per round trip
if {[info exists ::env(SYN_CROSS)]} {
  set instances $::env(SYN_CROSS)
  foreach name $instances {
    set cell [get_cells -quiet [string map {[ \\[ ] \\]} $name]]
    if {[llength $cell] != 1} {
      error "no linked instance $name"
    }
    set inputs($name) [get_pins -of_objects $cell -filter "direction == input"]
    # every unit has output pins on the whole of each shared bus, so a net counts only where
    # a cell inside the instance drives it
    set driven($name) {}
    foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
      foreach net [get_nets -quiet -of_objects $pin] {
        foreach driver [sta::net_driver_pins $net] {
          if {[string first "$name/" [get_full_name $driver]] == 0} {
            dict set driven($name) [get_full_name $net] 1
            break
          }
        }
      }
    }
  }

  # a wire edge that leaves one instance and enters another crosses both boundary pins at
  # once, and a -through list matches one edge only, so each crossing is named by the input
  # pins of the receiving instance whose nets the sending instance drives
  foreach from $instances {
    foreach to $instances {
      set entry($from,$to) {}
      if {$from eq $to} {
        continue
      }
      foreach pin $inputs($to) {
        foreach net [get_nets -quiet -of_objects $pin] {
          if {[dict exists $driven($from) [get_full_name $net]]} {
            lappend entry($from,$to) $pin
          }
        }
      }
    }
  }

  close [open $::env(SYN_OUT)/crossings.rpt w]
  proc report_crossing {label path_ends} {
    set file [open $::env(SYN_OUT)/crossings.rpt a]
    puts $file "\n$label"
    close $file
    if {[llength $path_ends] > 0} {
      sta::redirect_file_append_begin $::env(SYN_OUT)/crossings.rpt
      sta::report_path_end [lindex $path_ends 0]
      sta::redirect_file_end
    }
  }

  foreach from $instances {
    foreach to $instances {
      if {$from eq $to} {
        continue
      }
      set label "cross:$from>$to"
      set path_ends {}
      if {[llength $entry($from,$to)] > 0} {
        set path_ends [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1 \
          -through $entry($from,$to)]
      }
      report_worst $label $path_ends
      report_crossing $label $path_ends
      if {[llength $entry($to,$from)] == 0 || [llength $path_ends] == 0} {
        continue
      }
      set label "cross:$from>$to>$from"
      set path_ends [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1 \
        -through $entry($from,$to) -through $entry($to,$from)]
      report_worst $label $path_ends
      report_crossing $label $path_ends
    }
  }
}

puts [format "result tns %.1f" [total_negative_slack -max]]
puts "result done"
