# Hold repair with a larger buffer cap

# Give each timing repair of this step the buffer cap of HOLD_BUFFER_PERCENT, in percent of the
# cells, in place of the default of 20.
if {[info commands flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
  }
}
