set clock_period 3103
set io_max_delay [expr {0.2 * $clock_period}]
set io_min_delay 50
# FIFO_PW of dzh_pcs_rx_pkg
set pointer_width 4

# D pins of the first stage of each dzh_sync_bits instance with this name, bits 0 to width - 1
#
# A hierarchical net search stops at the first instance that matches, so in a design that links
# unit instances under the top, each instance is searched on its own.
proc dzh_sync_inputs {name width} {
  set scopes [list ""]
  foreach cell [get_cells -quiet *] {
    if {[get_property $cell is_hierarchical]} {
      lappend scopes "[string map {[ \\[ ] \\]} [get_full_name $cell]]/"
    }
  }
  set pins {}
  set seen {}
  for {set bit 0} {$bit < $width} {incr bit} {
    foreach scope $scopes {
      set pattern "${scope}*$name.stage\[$bit\]"
      if {$scope eq ""} {
        set nets [get_nets -quiet -hierarchical $pattern]
      } else {
        set nets [get_nets -quiet $pattern]
      }
      foreach net $nets {
        if {[dict exists $seen [get_full_name $net]]} {
          continue
        }
        dict set seen [get_full_name $net] 1
        foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
          set cell [get_cells -of_objects $driver]
          lappend pins [get_pins "[get_full_name $cell]/D"]
        }
      }
    }
  }
  return $pins
}

# clocks
if {[llength [get_ports -quiet core_clk]] > 0} {
  set core_clock_port [get_ports core_clk]
} else {
  set core_clock_port [get_ports clk]
}
create_clock -name core_clk -period $clock_period $core_clock_port
set clock_ports [list $core_clock_port]

set rx_clock_ports [get_ports -quiet rx_clk*]
set rx_clock_names {}
set rx_clock_count [llength $rx_clock_ports]
foreach port $rx_clock_ports {
  set name [get_full_name $port]
  create_clock -name $name -period $clock_period $port
  lappend clock_ports $port
  lappend rx_clock_names $name
}

# clock crossings
# Each receive clock is recovered from its own line and is only within 100 ppm of the core clock,
# so the two have no phase relation. The FIFO storage of dzh_pcs_rx is written on rx_clk and read on
# core_clk through the read multiplexer and merge logic without a synchronizer. An entry is safe to
# read because its data reaches the core registers within one core period, while the write pointer
# that shows it takes two synchronizer stages. Every path between the domains is therefore held to
# one core period of data path delay, without the clock latencies, which mean nothing between
# unrelated clocks.
if {$rx_clock_count > 0} {
  set rx_clocks [get_clocks $rx_clock_names]
  set_max_delay -ignore_clock_latency -from $rx_clocks -to [get_clocks core_clk] $clock_period
  set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to $rx_clocks $clock_period

  # Any phase of the two clocks occurs, so there is no hold relation between them. A minimum
  # delay of minus one period asks for nothing, and unlike a false path it keeps these paths in
  # the minimum delay search that measures the pointer skew.
  set_min_delay -ignore_clock_latency -from $rx_clocks -to [get_clocks core_clk] -$clock_period
  set_min_delay -ignore_clock_latency -from [get_clocks core_clk] -to $rx_clocks -$clock_period

  # A Gray pointer is read correctly only while its bits reach the synchronizer within one
  # destination period of each other. OpenSTA has no bus skew check, so the pointer paths are held
  # to half a core period, which leaves the other half for clock skew and the setup of the
  # synchronizer. The timing reports give the skew itself.
  set pointer_max_delay [expr {0.5 * $clock_period}]
  set write_pointer_pins [dzh_sync_inputs u_fifo.u_sync_write $pointer_width]
  set read_pointer_pins [dzh_sync_inputs u_fifo.u_sync_read $pointer_width]
  # a partial link can leave a dzh_pcs_rx out as a black box, but never part of one
  if {[llength $write_pointer_pins] % $pointer_width != 0
      || [llength $read_pointer_pins] != [llength $write_pointer_pins]} {
    error "found [llength $write_pointer_pins] write and [llength $read_pointer_pins] read\
      pointer synchronizer flops"
  }
  if {[llength $write_pointer_pins] > 0} {
    set_max_delay -ignore_clock_latency -from $rx_clocks -to $write_pointer_pins $pointer_max_delay
    set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to $read_pointer_pins \
      $pointer_max_delay
  }
}

# receive-side inputs, one SerDes word and reset per receive clock
set rx_inputs {}
if {$rx_clock_count > 0} {
  set word_bits [get_ports -quiet rx_word*]
  set word_width [expr {[llength $word_bits] / $rx_clock_count}]
  foreach clock_port $rx_clock_ports {
    set clock_name [get_full_name $clock_port]
    set port 0
    regexp {\[([0-9]+)\]$} $clock_name -> port
    set pins {}
    foreach bit $word_bits {
      regexp {\[([0-9]+)\]$} [get_full_name $bit] -> index
      if {$index / $word_width == $port} {
        lappend pins $bit
      }
    }
    if {$rx_clock_count > 1} {
      lappend pins [get_ports "rx_rst\[$port\]"]
    } else {
      lappend pins [get_ports rx_rst]
    }
    set_input_delay -max $io_max_delay -clock $clock_name $pins
    set_input_delay -min $io_min_delay -clock $clock_name $pins
    set rx_inputs [concat $rx_inputs $pins]
  }
}

# core inputs and outputs
set core_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports $port] < 0 && [lsearch -exact $rx_inputs $port] < 0} {
    lappend core_inputs $port
  }
}
set_input_delay -max $io_max_delay -clock core_clk $core_inputs
set_input_delay -min $io_min_delay -clock core_clk $core_inputs
set_output_delay -max $io_max_delay -clock core_clk [all_outputs]
set_output_delay -min $io_min_delay -clock core_clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 3.898 [all_outputs]
