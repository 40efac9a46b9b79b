# Port timing against the unit's own clock tree, then the repair that CTS skipped
#
# Clock tree synthesis marks every clock propagated, the virtual one included,
# which drops its ideal latency. Its latency is given here as a source latency,
# which survives propagation. A neighbor's flip-flops hang on the same block
# clock tree, so their clock is taken to arrive when ours does on average: the
# mean of the earliest arrival at the unit's own clock pins (the fast corner's)
# as the early latency, the mean of the latest (the slow corner's) as the late
# one. One constraint set serves both corners here, so the repair sees each
# port against the less favorable of the two; pnr_signoff.tcl times each
# corner against its own mean on the routed tree.
proc mean_clock_arrival {property} {
  set sum 0.0
  set count 0
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin $property]
    if {[string is double -strict $arrival]} {
      set sum [expr {$sum + $arrival}]
      incr count
    }
  }
  if {$count == 0} {
    error "no clock arrival at any register"
  }
  return [expr {round($sum / $count)}]
}
set io_early [mean_clock_arrival arrival_min_rise]
set io_late [mean_clock_arrival arrival_max_rise]
set_clock_latency -source -min $io_early [get_clocks io_clock]
set_clock_latency -source -max $io_late [get_clocks io_clock]
puts "PNR_IO_LATENCY $io_early $io_late"

repair_timing_helper

set result [catch { detailed_placement } message]
if {$result != 0} {
  save_progress 4_1_error
  error "Detailed placement failed after the hold repair: $message"
}
check_placement -verbose
