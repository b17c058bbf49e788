# Timing repair limit for the unit layouts

# Allow hold buffers on up to half the instance count, because a unit that
# registers a wide token straight from its inputs needs one on nearly every
# token bit once its clock tree is built, and the platform limit of 20 %
# stops the clock tree step
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper { args } {
  repair_timing_helper_stock -max_buffer_percent 50 {*}$args
}
