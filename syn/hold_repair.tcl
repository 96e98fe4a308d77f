# A unit laid out alone takes every input at the block's 60 ps minimum input delay, while the
# propagated clock reaches its flops about 290 ps after the clock port. Hold repair of a small unit
# then needs more buffers than the flow's default share of its instances, so the cap is lifted.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
