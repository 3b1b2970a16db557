# =============================================================================
# repair_limits.tcl : resizer buffer limit of a layout block
# =============================================================================

# A block whose inputs feed flops directly needs several hold buffers per
# input bit, which can pass the resizer's default limit of 20 % of the
# instances. A block row raises the limit with MAX_BUFFER_PERCENT.
if { [info exists ::env(MAX_BUFFER_PERCENT)] && [info procs repair_timing_helper_flow] == "" } {
  rename repair_timing_helper repair_timing_helper_flow
  proc repair_timing_helper { args } {
    repair_timing_helper_flow {*}$args -max_buffer_percent $::env(MAX_BUFFER_PERCENT)
  }
}
