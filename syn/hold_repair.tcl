# Hold repair of a unit laid out alone can need more buffers than the flow's default share of its
# instances, because its ports stand for flops of other units whose clock latency is only
# estimated (syn/constraint.sdc), so the cap is lifted.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
