# Hold repair without a buffer limit

# The 100 ps clock uncertainty holds for hold checks too, so short paths from
# inputs and between registers need hold buffers that can outnumber the cells
# of the unit. Lift the repair's cap, and let reaching it warn, since the next
# repair step goes on from there.
if { [info procs repair_timing_helper_limited] eq "" } {
  rename repair_timing_helper repair_timing_helper_limited
  proc repair_timing_helper { args } {
    repair_timing_helper_limited {*}$args -max_buffer_percent 100 -warn_on_max_buffer_count
  }
}
