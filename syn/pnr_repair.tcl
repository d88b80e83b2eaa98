# Timing repair of the layout flow with a larger buffer budget (sourced before CTS and global route).
#
# A unit or block is laid out alone, so each input is launched at the ideal clock edge plus the
# minimum input delay, while its own flops sit behind the clock tree's insertion delay. A block
# whose inputs come straight from the flops of its neighbours, such as the dzh_feed walker, then
# needs a hold buffer chain on nearly every input-to-flop path, more than the default budget of
# repair_timing (20 % of the instances) allows. The constraints and the sign-off checks stay as
# they are: only the number of buffers the repair may insert is raised.
set ::dzh_repair_buffer_percent 40

# the flow must still have the helper, otherwise the budget would silently fall back to 20 %
if {[info procs dzh_repair_timing_flow] eq ""} {
  if {[info procs repair_timing_helper] eq ""} {
    error "pnr_repair.tcl: the flow has no repair_timing_helper to extend"
  }
  rename repair_timing_helper dzh_repair_timing_flow
  proc repair_timing_helper { args } {
    dzh_repair_timing_flow {*}$args -max_buffer_percent $::dzh_repair_buffer_percent
  }
}
