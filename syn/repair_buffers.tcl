# =============================================================================
# repair_buffers.tcl : buffer allowance of the flow's timing repair
# =============================================================================

# Sourced before clock tree synthesis and global routing. Units whose inputs
# are registered almost directly need two or three hold buffers per input bit
# at the fast corner, more than the resizer's default allowance of 20 % of
# the instances, so repair stops with RSZ-0060. The allowance is raised for
# every unit.
set ::sbq_max_buffer_percent 50

if {[info procs repair_timing_helper_stock] == ""} {
  rename repair_timing_helper repair_timing_helper_stock
  proc repair_timing_helper {args} {
    repair_timing_helper_stock -max_buffer_percent $::sbq_max_buffer_percent {*}$args
  }
}
