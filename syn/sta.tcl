foreach name {STA_LIBERTY STA_NETLIST STA_SDC STA_TOP STA_PATHS STA_MARGIN STA_REPORT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "$name is not set"
  }
}

proc unit_of {pin} {
  if {[$pin is_top_level_port]} {
    return "(port)"
  }
  set path [split [get_full_name [get_cells -of_objects $pin]] .]
  if {[llength $path] < 2} {
    return "(top)"
  }
  return [join [lrange $path 0 [expr {min([llength $path] - 2, 1)}]] .]
}

proc fanout_of {pin} {
  if {[$pin is_top_level_port]} {
    set net [get_nets -quiet [get_full_name $pin]]
  } else {
    set net [get_nets -quiet -of_objects $pin]
  }
  llength [get_pins -quiet -of_objects $net -filter "direction == input"]
}

# one row per driving pin from the startpoint on: arrival, increment, fanout, cell type, instance
proc path_rows {path_end} {
  set rows {}
  set previous 0.0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    if {$first} {
      set first 0
      if {[$pin is_top_level_port]} {
        set name "(port) [get_full_name $pin]"
      } else {
        set cell [get_cells -of_objects $pin]
        set name "[get_property $cell ref_name] [get_full_name $cell]"
      }
    } elseif {[$pin is_top_level_port] || [get_property $pin direction] ne "output"} {
      continue
    } else {
      set cell [get_cells -of_objects $pin]
      set name "[get_property $cell ref_name] [get_full_name $cell]"
    }
    lappend rows [list $arrival [expr {$arrival - $previous}] [fanout_of $pin] {*}$name]
    set previous $arrival
  }
  return $rows
}

foreach library $::env(STA_LIBERTY) {
  read_liberty $library
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# The reset input reaches every flop without a buffer tree until placement, so its paths are
# left out here. Clocks stay ideal.
set_false_path -from [get_ports rst_n]

set report [open $::env(STA_REPORT) w]
set margin $::env(STA_MARGIN)

# summary
set worst [worst_slack -max]
set total [total_negative_slack -max]
set failing [sta::endpoint_violation_count max]
puts $report "== summary"
puts $report "clocks ideal, no wire parasitics, paths from rst_n not timed"
puts $report [format "endpoints         %d" [sta::endpoint_count]]
puts $report [format "worst slack       %.1f ps" $worst]
puts $report [format "total negative    %.1f ps" $total]
puts $report [format "failing endpoints %d" $failing]
puts $report [format "max slew          %d pins over the limit" [sta::max_slew_violation_count]]
puts $report [format "max capacitance   %d pins over the limit" [sta::max_capacitance_violation_count]]
foreach problem [sta::check_timing_cmd 0 0 1 1 1 1 1] {
  puts $report "check: [lindex $problem 0]"
  foreach object [lrange $problem 1 10] {
    puts $report "  $object"
  }
}

# endpoints below the margin, by unit pair
set groups [dict create]
set ends [find_timing_paths -path_delay max -sort_by_slack -slack_max $margin \
  -group_path_count [sta::endpoint_count] -endpoint_path_count 1]
if {[llength $ends] < $failing} {
  error "found [llength $ends] failing paths for $failing failing endpoints"
}
foreach path_end $ends {
  set start [unit_of [get_property $path_end startpoint]]
  set key "$start -> [unit_of [get_property $path_end endpoint]]"
  set slack [get_property $path_end slack]
  if {[dict exists $groups $key]} {
    lassign [dict get $groups $key] count group_worst
    set slack [expr {min($slack, $group_worst)}]
    dict set groups $key [list [incr count] $slack]
  } else {
    dict set groups $key [list 1 $slack]
  }
}
puts $report "\n== units"
puts $report "endpoints with slack below $margin ps, by start unit -> end unit"
puts $report [format "%-64s %8s %10s" "units" "ends" "worst ps"]
foreach {key value} [lsort -stride 2 -index {1 1} -real $groups] {
  puts $report [format "%-64s %8d %10.1f" $key {*}$value]
}

# worst paths with the cells on them
puts $report "\n== paths"
set shown 0
foreach path_end [find_timing_paths -path_delay max -sort_by_slack \
    -group_path_count $::env(STA_PATHS) -endpoint_path_count 1 -unique_paths_to_endpoint] {
  set rows [path_rows $path_end]
  set arrival [get_property [lindex [get_property $path_end points] end] arrival]
  puts $report [format "\nslack %.1f ps, depth %d, arrival %.1f ps" \
    [get_property $path_end slack] [expr {[llength $rows] - 1}] $arrival]
  puts $report "  from [get_full_name [get_property $path_end startpoint]]"
  puts $report "  to   [get_full_name [get_property $path_end endpoint]]"
  puts $report [format "    %8s %7s %6s  %-24s %s" arrival incr fanout cell instance]
  foreach row $rows {
    puts $report [format "    %8.1f %7.1f %6d  %-24s %s" {*}$row]
  }
  incr shown
}
if {$shown == 0} {
  error "no timed path found"
}
close $report

# design rule violators
set report [open $::env(STA_REPORT) a]
puts $report "\n== rules"
close $report
report_check_types -max_slew -max_capacitance -violators >> $::env(STA_REPORT)

set report [open $::env(STA_REPORT) a]
puts $report "\n== end"
close $report
