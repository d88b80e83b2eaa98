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
puts [format "result tns %.1f" [total_negative_slack -max]]
puts "result done"
