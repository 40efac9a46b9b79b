# Port timing against the unit's own clock tree, then the repair that CTS skipped
#
# Clock tree synthesis marks every clock propagated, the virtual one included,
# which drops its ideal latency. Its latency is given here as a source latency,
# which survives propagation, set to the mean insertion delay of the unit's own
# flip-flops. A neighbor's flip-flops hang on the same block clock tree, so
# their clock is taken to arrive when ours does.
set latency_sum 0.0
set latency_count 0
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_min_rise]
  if {[string is double -strict $arrival]} {
    set latency_sum [expr {$latency_sum + $arrival}]
    incr latency_count
  }
}
if {$latency_count == 0} {
  error "no clock arrival at any register"
}
set io_latency [expr {round($latency_sum / $latency_count)}]
set_clock_latency -source $io_latency [get_clocks io_clock]
puts "PNR_IO_LATENCY $io_latency from $latency_count clock pins"

repair_timing_helper

set result [catch { detailed_placement } message]
if {$result != 0} {
  save_progress 4_1_error
  error "Detailed placement failed after the hold repair: $message"
}
check_placement -verbose
