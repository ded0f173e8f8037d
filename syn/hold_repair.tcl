# Hold repair without a buffer limit

# Short paths from inputs with 50 ps minimum delays can need more hold buffers
# than the flow's default cap allows. Lift the cap, and let reaching it warn,
# since the next repair step goes on from there.
if { [info procs repair_timing_helper_limited] eq "" } {
  rename repair_timing_helper repair_timing_helper_limited
  proc repair_timing_helper { args } {
    repair_timing_helper_limited {*}$args -max_buffer_percent 100 -warn_on_max_buffer_count
  }
}
