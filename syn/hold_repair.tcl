# Hold repair without a buffer limit

# Every unit input is timed against a 50 ps minimum delay and a 100 ps clock
# uncertainty, so hold buffers on input paths can outnumber the repair's default
# limit of a fifth of the cells. Lift the limit for the repair steps that follow.
if { [info procs repair_timing_helper_limited] eq "" } {
  rename repair_timing_helper repair_timing_helper_limited
  proc repair_timing_helper { args } {
    repair_timing_helper_limited {*}$args -max_buffer_percent 100 -warn_on_max_buffer_count
  }
}
