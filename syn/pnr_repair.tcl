# Timing repair limits of the crosspoint

# Raise the resizer's buffer limit from 20% to 40% of the instances. Every
# macro input has a 50 ps hold time, and at the fast corner each of the
# crosspoint's several hundred write data and address pins needs hold buffers,
# which is more than the default limit allows.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent 40
}
