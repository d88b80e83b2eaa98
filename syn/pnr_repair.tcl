# Timing repair of the layout flow with a larger buffer budget (sourced before CTS and global route).
#
# A unit or block is laid out alone, so each input is launched at the ideal clock edge plus the
# minimum input delay, while its own flops sit behind the clock tree's insertion delay. A block
# whose inputs come straight from the flops of its neighbours, such as the dzh_feed walker, then
# needs a hold buffer chain on nearly every input-to-flop path, more than the default budget of
# repair_timing (20 % of the instances) allows. The constraints and the sign-off checks stay as
# they are: only the number of buffers the repair may insert is raised.
set ::dzh_repair_buffer_percent 40

# The platform marks the library's hold buffers (HB*xp67) as dont_use together with every other
# xp cell. Blocks given them by DZH_HOLD_BUFFERS_UNIT may use them during the repair only, because
# one of them gives about three times the delay of a BUFx2 for one instance of the budget.
set ::dzh_hold_buffers {}
if {[info exists ::env(DZH_HOLD_BUFFERS_UNIT)]} {
  set ::dzh_hold_buffers $::env(DZH_HOLD_BUFFERS_UNIT)
}
foreach cell $::dzh_hold_buffers {
  if {[llength [get_lib_cells -quiet $cell]] == 0} {
    error "pnr_repair.tcl: hold buffer $cell is in no library"
  }
}

# the flow must still have the helper, otherwise the budget would silently fall back to 20 %
if {[info procs dzh_repair_timing_flow] eq ""} {
  if {[info procs repair_timing_helper] eq ""} {
    error "pnr_repair.tcl: the flow has no repair_timing_helper to extend"
  }
  rename repair_timing_helper dzh_repair_timing_flow
  proc repair_timing_helper { args } {
    if {[llength $::dzh_hold_buffers] > 0} {
      unset_dont_use $::dzh_hold_buffers
    }
    catch {
      dzh_repair_timing_flow {*}$args -max_buffer_percent $::dzh_repair_buffer_percent
    } message options
    if {[llength $::dzh_hold_buffers] > 0} {
      set_dont_use $::dzh_hold_buffers
    }
    return -options $options $message
  }
}
