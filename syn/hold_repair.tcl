# Hold repair of a unit laid out alone can need more buffers than the flow's default share of its
# instances, because its ports stand for flops of other units whose clock latency is only
# estimated (syn/constraint.sdc), so the cap is lifted.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}

# A unit that names a displacement in syn/config.mk lets detailed placement move a cell that far
# (in microns), because its hold buffers can land beside a macro out of the default reach.
if {[info exists ::env(PTG_PLACE_DISPLACEMENT)] && $::env(PTG_PLACE_DISPLACEMENT) ne ""
    && [info procs flow_detailed_placement] eq ""} {
  rename detailed_placement flow_detailed_placement
  proc detailed_placement { args } {
    flow_detailed_placement -max_displacement $::env(PTG_PLACE_DISPLACEMENT) {*}$args
  }
}
