# The hold repair of a leaf whose macros take wide write data can need more
# buffers than the resizer's default cap of 20% of the instances, and reaching
# the cap stops the flow. The cap is raised to 40%.
rename repair_timing_helper repair_timing_helper_capped
proc repair_timing_helper { args } {
  repair_timing_helper_capped {*}$args -max_buffer_percent 40
}
